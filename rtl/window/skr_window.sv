// Window memory: G1 to G3 of the running octave over 80 rows, read four lattice samples a clock.
module skr_window
  import skr_pkg::*;
  import skr_window_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  dim_t        i_frame_w,
    input  dim_t        i_frame_h,
    input  logic        i_freeze,
    input  logic        i_g_valid,
    input  gauss_pair_t i_g,
    input  row_count_t  i_oldest_row,
    output logic        o_freeze_req,
    output row_count_t  o_newest_row,
    output row_count_t  o_first_row,
    output logic        o_desc_ready,
    input  logic        i_desc_valid,
    input  win_req_t    i_desc_req,
    output logic        o_desc_rsp_valid,
    output win_rsp_t    o_desc_rsp,
    output logic        o_ori_ready,
    input  logic        i_ori_valid,
    input  win_req_t    i_ori_req,
    output logic        o_ori_rsp_valid,
    output win_rsp_t    o_ori_rsp,
    output logic        o_idle
);

  localparam logic PORT_DESC = 1'b0;
  localparam logic PORT_ORI = 1'b1;

  // RETENTION ROW
  // The oldest needed row is registered at the port, which keeps rows a clock longer and
  // leaves the freeze compare a whole clock. Taken straight to the compare, the input
  // could not be padded for hold without failing setup.
  row_count_t oldest_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) oldest_row_r <= '0;
    else oldest_row_r <= i_oldest_row;
  end

  // INTAKE
  logic        quad_valid;
  bank_t       quad_bank;
  quad_write_t quad;
  logic        drain_pending;
  logic        drain_odd;
  logic        drained;
  pair_count_t newest_pair;
  slot_t       newest_slot;
  slot_t       x0_slot;
  dim_t        x0;
  logic        write_busy;

  skr_window_write u_write (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_freeze       (i_freeze),
      .i_frame_h      (i_frame_h),
      .i_g_valid      (i_g_valid),
      .i_g            (i_g),
      .i_oldest_row   (oldest_row_r),
      .i_drained      (drained),
      .o_quad_valid   (quad_valid),
      .o_quad_bank    (quad_bank),
      .o_quad         (quad),
      .o_drain_pending(drain_pending),
      .o_drain_odd    (drain_odd),
      .o_newest_pair  (newest_pair),
      .o_newest_slot  (newest_slot),
      .i_x0_slot      (x0_slot),
      .o_x0           (x0),
      .o_newest_row   (o_newest_row),
      .o_first_row    (o_first_row),
      .o_freeze_req   (o_freeze_req),
      .o_busy         (write_busy)
  );

  // REQUEST QUEUES
  // Each port's ready comes from a flop. A request that cannot go on in the clock it
  // arrives, because the bank stage waits or the other port goes first, waits in a
  // two-entry queue of its port, and an empty queue passes a request straight on.
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);

  logic                                      hold;
  logic                                      req_valid;
  logic                                      req_port;
  win_req_t                                  req;
  logic     [NUM_PORTS-1:0]                  port_valid;
  win_req_t [NUM_PORTS-1:0]                  port_req;
  logic     [NUM_PORTS-1:0]                  port_ready_r;
  logic     [NUM_PORTS-1:0]                  port_take;
  logic     [NUM_PORTS-1:0]                  head_valid;
  win_req_t [NUM_PORTS-1:0]                  port_head;
  logic     [NUM_PORTS-1:0]                  served;
  logic     [NUM_PORTS-1:0]                  pending_empty;
  logic     [NUM_PORTS-1:0]                  pending_push;
  logic     [NUM_PORTS-1:0]                  pending_pop;
  logic     [NUM_PORTS-1:0][REQ_COUNT_W-1:0] pending_count;
  logic     [NUM_PORTS-1:0][REQ_COUNT_W-1:0] pending_next;

  assign port_valid[PORT_DESC] = i_desc_valid;
  assign port_valid[PORT_ORI]  = i_ori_valid;
  assign port_req[PORT_DESC]   = i_desc_req;
  assign port_req[PORT_ORI]    = i_ori_req;
  assign o_desc_ready          = port_ready_r[PORT_DESC];
  assign o_ori_ready           = port_ready_r[PORT_ORI];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    win_req_t pending_head;

    assign port_take[port] = port_valid[port] && port_ready_r[port];
    assign head_valid[port] = !pending_empty[port] || port_take[port];
    assign port_head[port] = pending_empty[port] ? port_req[port] : pending_head;
    assign pending_push[port] = port_take[port] && !(pending_empty[port] && served[port]);
    assign pending_pop[port] = served[port] && !pending_empty[port];
    assign pending_next[port] = pending_count[port] + REQ_COUNT_W'(pending_push[port]) -
        REQ_COUNT_W'(pending_pop[port]);

    /* verilator lint_off PINCONNECTEMPTY */
    skr_fifo #(
        .DEPTH(REQ_DEPTH),
        .WIDTH($bits(win_req_t))
    ) u_pending (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_push (pending_push[port]),
        .i_data (port_req[port]),
        .o_full (),
        .i_pop  (pending_pop[port]),
        .o_data (pending_head),
        .o_empty(pending_empty[port]),
        .o_count(pending_count[port])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) port_ready_r[port] <= 1'b1;
      else port_ready_r[port] <= pending_next[port] < REQ_COUNT_W'(REQ_DEPTH);
    end
  end

  // PORT ARBITRATION
  // The descriptor port goes first. Both wait while the bank stage waits.
  assign req_valid = !hold && (|head_valid);
  assign req_port = head_valid[PORT_DESC] ? PORT_DESC : PORT_ORI;
  assign req = head_valid[PORT_DESC] ? port_head[PORT_DESC] : port_head[PORT_ORI];
  assign served[PORT_DESC] = req_valid && (req_port == PORT_DESC);
  assign served[PORT_ORI] = req_valid && (req_port == PORT_ORI);

  // READ ADDRESSING
  logic                                bank_valid;
  logic                                bank_port;
  logic       [      LEVEL_W-1:0]      bank_level;
  logic       [NUM_WIN_BANKS-1:0]      bank_mask;
  bank_addr_t [NUM_WIN_BANKS-1:0]      bank_addr;
  bank_t      [     READ_PIX-1:0]      pix_bank;
  logic       [     READ_PIX-1:0][1:0] pix_sub;
  frac_t      [   WIN_POINTS-1:0]      frac_x;
  frac_t      [   WIN_POINTS-1:0]      frac_y;
  logic                                read_busy;

  skr_window_read u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_hold       (hold),
      .i_frame_w    (i_frame_w),
      .i_frame_h    (i_frame_h),
      .i_req_valid  (req_valid),
      .i_req_port   (req_port),
      .i_req        (req),
      .i_newest_pair(newest_pair),
      .i_newest_slot(newest_slot),
      .o_x0_slot    (x0_slot),
      .i_x0         (x0),
      .o_busy       (read_busy),
      .o_bank_valid (bank_valid),
      .o_bank_port  (bank_port),
      .o_bank_level (bank_level),
      .o_bank_mask  (bank_mask),
      .o_bank_addr  (bank_addr),
      .o_pix_bank   (pix_bank),
      .o_pix_sub    (pix_sub),
      .o_frac_x     (frac_x),
      .o_frac_y     (frac_y)
  );

  // WRITE QUEUES AND BANKS
  // A queue that is nearly full, or that still holds quads of a finished pair,
  // takes its bank even when the read needs it, and the read then waits a clock.
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic       [NUM_WIN_BANKS-1:0] queue_empty;
  logic       [NUM_WIN_BANKS-1:0] queue_full;
  logic       [NUM_WIN_BANKS-1:0] queue_push;
  logic       [NUM_WIN_BANKS-1:0] urgent;
  logic       [NUM_WIN_BANKS-1:0] read_en;
  logic       [NUM_WIN_BANKS-1:0] read_wanted;
  logic       [NUM_WIN_BANKS-1:0] write_en;
  logic       [NUM_WIN_BANKS-1:0] head_done;
  bank_word_t [NUM_WIN_BANKS-1:0] bank_data;
  logic                           read_go;

  assign hold = bank_valid && |(bank_mask & urgent);
  assign read_go = bank_valid && !hold;

  for (genvar bank = 0; bank < NUM_WIN_BANKS; bank++) begin : g_bank
    quad_write_t               head;
    logic        [COUNT_W-1:0] count;
    bank_addr_t                addr;

    assign queue_push[bank] = quad_valid && (quad_bank == bank_t'(bank));

    skr_fifo #(
        .DEPTH(QUEUE_DEPTH),
        .WIDTH($bits(quad_write_t))
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_push (queue_push[bank]),
        .i_data (quad),
        .o_full (queue_full[bank]),
        .i_pop  (write_en[bank]),
        .o_data (head),
        .o_empty(queue_empty[bank]),
        .o_count(count)
    );

    assign head_done[bank] = !queue_empty[bank] && drain_pending && (head.pair_odd == drain_odd);
    assign urgent[bank] = !queue_empty[bank] && (count >= COUNT_W'(QUEUE_URGENT) || head_done[bank]);

    // A bank decides between read and write without waiting for the hold, so a
    // bank that the held read wanted reads anyway and its data is dropped. No
    // access is made in reset, where the queue and pipeline flops are not yet valid.
    assign read_wanted[bank] = bank_valid && bank_mask[bank];
    assign read_en[bank] = read_go && bank_mask[bank];
    assign write_en[bank] = i_rst_n && !queue_empty[bank] && (!read_wanted[bank] || urgent[bank]);
    assign addr = (read_wanted[bank] && !urgent[bank]) ? bank_addr[bank] : head.addr;

    skr_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(bank_word_t))
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_rst_n && (read_wanted[bank] || write_en[bank])),
        .i_we   (write_en[bank]),
        .i_addr (addr),
        .i_wdata(head.data),
        .o_rdata(bank_data[bank])
    );

  end

  assign drained = !(|head_done);

  // READ DATA
  logic                           data_valid_r;
  logic                           data_port_r;
  logic     [   LEVEL_W-1:0]      data_level_r;
  bank_t    [  READ_PIX-1:0]      data_pix_bank_r;
  logic     [  READ_PIX-1:0][1:0] data_pix_sub_r;
  frac_t    [WIN_POINTS-1:0]      data_frac_x_r;
  frac_t    [WIN_POINTS-1:0]      data_frac_y_r;
  logic                           rsp_valid;
  logic                           rsp_port;
  win_rsp_t                       rsp;
  logic                           interp_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) data_valid_r <= 1'b0;
    else data_valid_r <= read_go;
  end

  always_ff @(posedge i_clk) begin
    if (read_go) begin
      data_port_r     <= bank_port;
      data_level_r    <= bank_level;
      data_pix_bank_r <= pix_bank;
      data_pix_sub_r  <= pix_sub;
      data_frac_x_r   <= frac_x;
      data_frac_y_r   <= frac_y;
    end
  end

  skr_window_interp u_interp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_valid    (data_valid_r),
      .i_port     (data_port_r),
      .i_level    (data_level_r),
      .i_bank_data(bank_data),
      .i_pix_bank (data_pix_bank_r),
      .i_pix_sub  (data_pix_sub_r),
      .i_frac_x   (data_frac_x_r),
      .i_frac_y   (data_frac_y_r),
      .o_busy     (interp_busy),
      .o_rsp_valid(rsp_valid),
      .o_rsp_port (rsp_port),
      .o_rsp      (rsp)
  );

  assign o_desc_rsp_valid = rsp_valid && (rsp_port == PORT_DESC);
  assign o_ori_rsp_valid = rsp_valid && (rsp_port == PORT_ORI);
  assign o_desc_rsp = rsp;
  assign o_ori_rsp = rsp;

  // IDLE
  // The flag is registered, so it rises a clock after the last work leaves. Nothing starts
  // inside without a taken request or pair, so it falls in the same clock as before.
  logic idle_now;
  logic intake;
  logic idle_r;

  assign idle_now = (&queue_empty) && (&pending_empty) && !write_busy && !read_busy &&
      !data_valid_r && !interp_busy;
  assign intake = (|port_take) || (i_g_valid && !i_freeze);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) idle_r <= 1'b1;
    else idle_r <= idle_now && !intake;
  end

  assign o_idle = idle_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned INFLIGHT_W = 5;

  logic [1:0][INFLIGHT_W-1:0] inflight_r;  // reads inside, per port

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) inflight_r <= '0;
    else begin
      for (int port = 0; port < 2; port++) begin
        inflight_r[port] <= inflight_r[port] +
            INFLIGHT_W'(req_valid && req_port == 1'(port)) -
            INFLIGHT_W'(rsp_valid && rsp_port == 1'(port));
      end
    end
  end

  for (genvar bank = 0; bank < NUM_WIN_BANKS; bank++) begin : g_bank_checks
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        !(read_en[bank] && write_en[bank]))
    else $error("skr_window: bank %0d read and written in one clock", bank);

    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        !(queue_push[bank] && queue_full[bank]))
    else $error("skr_window: write queue %0d overflow", bank);

    // write_en is off in a clock of reset, and disable iff reads only the current i_rst_n,
    // which is already high again at the last edge of a reset.
    a_urgent_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        i_rst_n && urgent[bank] |-> write_en[bank])
    else $error("skr_window: urgent write of bank %0d held", bank);
  end

  a_no_extra_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      rsp_valid |-> inflight_r[rsp_port] != '0)
  else $error("skr_window: response without a request");

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_idle |-> inflight_r == '0)
  else $error("skr_window: idle with reads inside");

  a_idle_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_idle |-> idle_now)
  else $error("skr_window: idle flag set while work is inside");
`endif

endmodule
