// First-word-fall-through FIFO, in flops or, past 4,096 bits, in RAM.
module skr_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,  // empties the FIFO, over push and pop
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  // OCCUPANCY
  always_comb begin
    count_nxt = count_r;
    if (i_push && !i_pop) count_nxt = count_r + 1'b1;
    if (!i_push && i_pop) count_nxt = count_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) count_r <= '0;
    else count_r <= count_nxt;
  end

  assign o_count = count_r;
  assign o_full  = (count_r == COUNT_W'(DEPTH));

  if (DEPTH * WIDTH <= skr_ram_pkg::FLOP_BITS) begin : g_flops

    // FLOP STORE
    logic [WIDTH-1:0] mem      [DEPTH];
    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] rd_ptr_r;

    always_ff @(posedge i_clk) begin
      if (i_push) mem[wr_ptr_r] <= i_data;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (i_push) wr_ptr_r <= (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
        if (i_pop) rd_ptr_r <= (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      end
    end

    // The pointer wraps at DEPTH - 1, and the guard keeps a read past the end out of the netlist.
    assign o_data  = (32'(rd_ptr_r) < DEPTH) ? mem[rd_ptr_r] : '0;
    assign o_empty = (count_r == '0);

  end else begin : g_ram

    // RAM STORE
    // Entries wait in the RAM and then in a two-entry head queue, which is refilled a
    // clock ahead because of the read latency. A push skips the RAM while the RAM is
    // empty and the head queue has room for it.
    localparam int unsigned HEAD_DEPTH = 2;

    // A large store is two one-port halves by pointer parity, with an even number of
    // slots so that the parity alternates across the wrap.
    localparam bit BANKED = (DEPTH >= 4) && ((DEPTH / 2) * WIDTH > skr_ram_pkg::FLOP_BITS);
    localparam int unsigned SLOTS = BANKED ? DEPTH + DEPTH % 2 : DEPTH;
    localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(SLOTS - 1);

    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [COUNT_W-1:0] ram_count_r;
    logic [COUNT_W-1:0] ram_count_nxt;
    logic ram_rd_en;
    logic ram_wr_en;
    logic [WIDTH-1:0] ram_rd_data;
    logic rd_pending_r;

    logic [WIDTH-1:0] head_r[HEAD_DEPTH];
    logic [1:0] head_count_r;
    logic [1:0] head_count_nxt;
    logic [1:0] head_kept;
    logic [1:0] head_push_slot;
    logic bypass;

    // A read is issued while the head queue has room for it after this pop.
    assign ram_rd_en = (ram_count_r != '0) &&
        ({1'b0, head_count_r} + {2'b0, rd_pending_r} - {2'b0, i_pop} < 3'(HEAD_DEPTH));
    assign bypass = i_push && (ram_count_r == '0) &&
        ({1'b0, head_count_r} + {2'b0, rd_pending_r} - {2'b0, i_pop} < 3'(HEAD_DEPTH));
    assign ram_wr_en = i_push && !bypass;

    always_comb begin
      ram_count_nxt = ram_count_r;
      if (ram_wr_en && !ram_rd_en) ram_count_nxt = ram_count_r + 1'b1;
      if (!ram_wr_en && ram_rd_en) ram_count_nxt = ram_count_r - 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        wr_ptr_r     <= '0;
        rd_ptr_r     <= '0;
        ram_count_r  <= '0;
        rd_pending_r <= 1'b0;
      end else begin
        if (ram_wr_en) wr_ptr_r <= (wr_ptr_r == LAST_SLOT) ? '0 : wr_ptr_r + 1'b1;
        if (ram_rd_en) rd_ptr_r <= (rd_ptr_r == LAST_SLOT) ? '0 : rd_ptr_r + 1'b1;
        ram_count_r  <= ram_count_nxt;
        rd_pending_r <= ram_rd_en;
      end
    end

    if (BANKED) begin : g_halves

      localparam int unsigned NUM_HALVES = 2;
      localparam int unsigned HALF_DEPTH = SLOTS / 2;
      localparam int unsigned HALF_ADDR_W = $clog2(HALF_DEPTH);

      // A write into the half being read waits one clock in the side register. Reads
      // and writes both step through the halves in turn, so the next clock leaves
      // that half free and the side register is written back then.
      logic                  to_side;
      logic                  side_valid_r;
      logic [     PTR_W-1:0] side_ptr_r;
      logic [     WIDTH-1:0] side_data_r;
      logic                  rd_half_r;
      logic [     WIDTH-1:0] half_rd_data [NUM_HALVES];
      logic [NUM_HALVES-1:0] half_side_wr;
      logic [NUM_HALVES-1:0] half_push_wr;
      logic [NUM_HALVES-1:0] half_rd;

      assign to_side = ram_wr_en && ram_rd_en && (wr_ptr_r[0] == rd_ptr_r[0]);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_flush) side_valid_r <= 1'b0;
        else side_valid_r <= to_side;
      end

      always_ff @(posedge i_clk) begin
        if (to_side) begin
          side_ptr_r  <= wr_ptr_r;
          side_data_r <= i_data;
        end
        if (ram_rd_en) rd_half_r <= rd_ptr_r[0];
      end

      for (genvar half = 0; half < NUM_HALVES; half++) begin : g_half
        logic [HALF_ADDR_W-1:0] half_addr;

        assign half_side_wr[half] = side_valid_r && (side_ptr_r[0] == 1'(half));
        assign half_push_wr[half] = ram_wr_en && !to_side && (wr_ptr_r[0] == 1'(half));
        assign half_rd[half] = ram_rd_en && (rd_ptr_r[0] == 1'(half));

        always_comb begin
          half_addr = HALF_ADDR_W'(rd_ptr_r >> 1);
          if (half_push_wr[half]) half_addr = HALF_ADDR_W'(wr_ptr_r >> 1);
          if (half_side_wr[half]) half_addr = HALF_ADDR_W'(side_ptr_r >> 1);
        end

        skr_ram_sp #(
            .DEPTH(HALF_DEPTH),
            .WIDTH(WIDTH)
        ) u_ram (
            .i_clk  (i_clk),
            .i_rst_n(i_rst_n),
            .i_en   (half_side_wr[half] || half_push_wr[half] || half_rd[half]),
            .i_we   (half_side_wr[half] || half_push_wr[half]),
            .i_addr (half_addr),
            .i_wdata(half_side_wr[half] ? side_data_r : i_data),
            .o_rdata(half_rd_data[half])
        );
      end

      assign ram_rd_data = half_rd_data[rd_half_r];

`ifndef SYNTHESIS
      a_side_half_free :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (half_side_wr & (half_push_wr | half_rd)) == '0)
      else $error("skr_fifo: side register meets a busy half");
`endif

    end else begin : g_two_port

      skr_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_rd_en  (ram_rd_en),
          .i_rd_addr(rd_ptr_r),
          .o_rd_data(ram_rd_data),
          .i_wr_en  (ram_wr_en),
          .i_wr_addr(wr_ptr_r),
          .i_wr_data(i_data)
      );

    end

    // HEAD QUEUE
    // Read data lands first and a bypassed push behind it, since the read is older.
    assign head_kept = head_count_r - {1'b0, i_pop};
    assign head_push_slot = head_kept + {1'b0, rd_pending_r};

    always_comb begin
      head_count_nxt = head_push_slot;
      if (bypass) head_count_nxt = head_push_slot + 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) head_count_r <= '0;
      else head_count_r <= head_count_nxt;
    end

    always_ff @(posedge i_clk) begin
      if (i_pop) head_r[0] <= head_r[1];
      if (rd_pending_r) head_r[head_kept[0]] <= ram_rd_data;
      if (bypass) head_r[head_push_slot[0]] <= i_data;
    end

    assign o_data  = head_r[0];
    assign o_empty = (head_count_r == '0);

`ifndef SYNTHESIS
    a_head_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_count_r <= 2'(HEAD_DEPTH))
    else $error("skr_fifo: head queue overflow");

    a_count_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r == ram_count_r + COUNT_W'(rd_pending_r) + COUNT_W'(head_count_r))
    else $error("skr_fifo: occupancy mismatch");
`endif

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && o_full))
  else $error("skr_fifo: push when full");

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && o_empty))
  else $error("skr_fifo: pop when empty");
`endif

endmodule
