// Base writer through the write arbiter, checked against the octave base rule in memory.
module tb_skr_base_writer;

  import skr_pkg::*;
  import skr_unit_pkg::*;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors = 0;
  int unsigned seed;
  int now = 0;

  always @(posedge clk) now++;

  // DUT
  logic                         enable;
  addr_t                        base_addr;
  logic        [          23:0] base_pitch;
  logic                         stop;
  logic                         freeze;
  logic                         g_valid;
  gauss_pair_t                  g;
  logic                         freeze_req;
  logic                         base_idle;
  logic                         wr_error;

  logic                         base_aw_valid;
  logic                         base_aw_ready;
  addr_t                        base_aw_addr;
  logic        [ AXI_LEN_W-1:0] base_aw_len;
  logic                         base_w_valid;
  logic                         base_w_ready;
  logic        [AXI_DATA_W-1:0] base_w_data;
  logic        [AXI_STRB_W-1:0] base_w_strb;
  logic                         base_w_last;
  logic                         base_b_valid;
  logic                         base_b_error;
  logic                         ring_aw_ready;
  logic                         ring_w_ready;
  logic                         ring_b_valid;
  logic                         ring_b_error;

  logic                         awvalid;
  logic                         awready;
  addr_t                        awaddr;
  logic        [ AXI_LEN_W-1:0] awlen;
  logic                         wvalid;
  logic                         wready;
  logic        [AXI_DATA_W-1:0] wdata;
  logic        [AXI_STRB_W-1:0] wstrb;
  logic                         wlast;
  logic                         bvalid;
  logic                         bready;
  logic        [  AXI_ID_W-1:0] bid;
  logic        [           1:0] bresp;

  skr_base_writer u_base (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_base_addr (base_addr),
      .i_base_pitch(base_pitch),
      .i_stop      (stop),
      .i_freeze    (freeze),
      .i_g_valid   (g_valid),
      .i_g         (g),
      .o_freeze_req(freeze_req),
      .o_idle      (base_idle),
      .o_wr_error  (wr_error),
      .o_aw_valid  (base_aw_valid),
      .i_aw_ready  (base_aw_ready),
      .o_aw_addr   (base_aw_addr),
      .o_aw_len    (base_aw_len),
      .o_w_valid   (base_w_valid),
      .i_w_ready   (base_w_ready),
      .o_w_data    (base_w_data),
      .o_w_strb    (base_w_strb),
      .o_w_last    (base_w_last),
      .i_b_valid   (base_b_valid),
      .i_b_error   (base_b_error)
  );

  skr_axi_wr_arb u_arb (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_base_aw_valid(base_aw_valid),
      .o_base_aw_ready(base_aw_ready),
      .i_base_aw_addr (base_aw_addr),
      .i_base_aw_len  (base_aw_len),
      .i_base_w_valid (base_w_valid),
      .o_base_w_ready (base_w_ready),
      .i_base_w_data  (base_w_data),
      .i_base_w_strb  (base_w_strb),
      .i_base_w_last  (base_w_last),
      .o_base_b_valid (base_b_valid),
      .o_base_b_error (base_b_error),
      .i_ring_aw_valid(1'b0),
      .o_ring_aw_ready(ring_aw_ready),
      .i_ring_aw_addr ('0),
      .i_ring_aw_len  ('0),
      .i_ring_w_valid (1'b0),
      .o_ring_w_ready (ring_w_ready),
      .i_ring_w_data  ('0),
      .i_ring_w_strb  ('0),
      .i_ring_w_last  (1'b0),
      .o_ring_b_valid (ring_b_valid),
      .o_ring_b_error (ring_b_error),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (awready),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (wready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .i_axi_bvalid   (bvalid),
      .o_axi_bready   (bready),
      .i_axi_bid      (bid),
      .i_axi_bresp    (bresp)
  );

  // WRITE SUBORDINATE
  typedef struct {
    addr_t addr;
    int    beats;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  logic [7:0] mem[addr_t];
  burst_t aw_queue[$];
  beat_t w_queue[$];
  int b_due[$];
  int w_beat_index = 0;
  int ready_pct = 100;
  int bursts = 0;
  int responses = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      if (bvalid && bready) begin
        void'(b_due.pop_front());
        responses++;
      end
      if (awvalid && awready) begin
        burst_t burst;
        burst.addr  = awaddr;
        burst.beats = awlen + 1;
        if (!axi_burst_legal(awaddr, int'(awlen))) begin
          errors++;
          $error("bad write burst %h len %0d", awaddr, awlen);
        end
        aw_queue.push_back(burst);
        bursts++;
      end
      if (wvalid && wready) begin
        beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_queue.push_back(beat);
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        addr_t beat_addr;
        beat_addr = aw_queue[0].addr + 16 * w_beat_index;
        for (int b = 0; b < 16; b++) begin
          if (w_queue[0].strb[b]) begin
            if (mem.exists(beat_addr + b)) begin
              errors++;
              $error("byte %h written twice", beat_addr + b);
            end
            mem[beat_addr+b] = w_queue[0].data[8*b+:8];
          end
        end
        w_beat_index++;
        if (w_queue[0].last !== (w_beat_index == aw_queue[0].beats)) begin
          errors++;
          $error("WLAST %b at beat %0d of %0d", w_queue[0].last, w_beat_index, aw_queue[0].beats);
        end
        void'(w_queue.pop_front());
        if (w_beat_index == aw_queue[0].beats) begin
          b_due.push_back(now + $urandom_range(10, 1));
          void'(aw_queue.pop_front());
          w_beat_index = 0;
        end
      end
      awready <= ($urandom_range(99) < ready_pct);
      wready  <= ($urandom_range(99) < ready_pct);
      bvalid  <= (b_due.size() != 0) && (b_due[0] <= now);
      bresp   <= AXI_RESP_OKAY;
      bid     <= '0;
    end
  end

  // FREEZE
  // The request reaches the stream two clocks later, as in the front pipeline.
  logic freeze_stage_r;
  int   freeze_pct = 0;

  always @(posedge clk) begin
    freeze_stage_r <= rst_n && freeze_req;
    freeze <= freeze_stage_r || ($urandom_range(99) < freeze_pct);
  end

  // GAUSS STREAM
  function automatic pix_t g3(input int x, input int y);
    logic [31:0] hash;
    hash = (32'(x) * 32'h9E37_79B1) ^ (32'(y) * 32'h85EB_CA77);
    return hash[23:8];
  endfunction

  int   stream_pct = 100;

  // Inputs change at the falling edge, and a flag set at the rising edge tells
  // whether the pair was taken there.
  logic g_taken;
  always @(posedge clk) g_taken <= g_valid && !freeze;

  task automatic send_pass(input int width, input int height, input int stripe_w);
    int xe;
    int margin;
    gauss_pair_t p;
    margin = GAUSS_MARGIN;
    @(negedge clk);
    for (int x0 = 0; x0 < width; x0 += stripe_w) begin
      xe = (x0 + stripe_w < width) ? x0 + stripe_w : width;
      for (int y = 0; y < height; y++) begin
        for (int c = x0 - margin; c < xe + margin; c += 2) begin
          p = '0;
          p.sos = (y == 0) && (c == x0 - margin);
          p.eos = (y == height - 1) && (c == xe + margin - 2);
          p.sol = (c == x0 - margin);
          p.eol = (c == xe + margin - 2);
          p.x0 = dim_t'(x0);
          p.xe = dim_t'(xe);
          p.row = row_t'(y);
          p.col = col_t'(c);
          for (int s = 0; s < NUM_SCALES; s++) begin
            p.g[s][0] = (s == 3) ? g3(c, y) : pix_t'($urandom);
            p.g[s][1] = pix_t'($urandom);
          end
          // each pair is offered until a clock without freeze takes it
          g_valid = 1'b1;
          g = p;
          do @(negedge clk); while (!g_taken);
          while ($urandom_range(
              99
          ) >= stream_pct) begin
            g_valid = 1'b0;
            g = 'x;
            @(negedge clk);
          end
        end
      end
    end
    g_valid = 1'b0;
    g = 'x;
  endtask

  task automatic wait_idle();
    int count;
    count = 0;
    repeat (3) @(posedge clk);
    while (!base_idle && count < 50000) begin
      @(posedge clk);
      count++;
    end
    if (count >= 50000) begin
      errors++;
      $error("base writer not idle");
    end
  endtask

  task automatic check_base(input int width, input int height);
    int out_w;
    int out_h;
    int missing;
    int wrong;
    out_w   = width / 2;
    out_h   = height / 2;
    missing = 0;
    wrong   = 0;
    for (int y = 0; y < out_h; y++) begin
      for (int x = 0; x < out_w; x++) begin
        addr_t addr;
        pix_t  value;
        addr = base_addr + addr_t'(y) * base_pitch + 2 * x;
        if (!mem.exists(addr) || !mem.exists(addr + 1)) missing++;
        else begin
          value = {mem[addr+1], mem[addr]};
          if (value != g3(2 * x, 2 * y)) wrong++;
        end
      end
    end
    if (missing != 0 || wrong != 0 || mem.size() != 2 * out_w * out_h) begin
      errors++;
      $error("base %0dx%0d: %0d missing, %0d wrong, %0d bytes written, expected %0d", out_w, out_h,
             missing, wrong, mem.size(), 2 * out_w * out_h);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    enable = 1'b1;
    stop = 1'b0;
    g_valid = 1'b0;
    g = '0;
    base_addr = 40'h00_4000_0F00;
    base_pitch = 24'd400;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // a full-rate pass, last stripe narrower than a beat
    send_pass(324, 20, 64);
    wait_idle();
    check_base(324, 20);

    // stalled bus so the buffer fills and the freeze is requested
    mem.delete();
    base_addr  = 40'h00_4001_0000;
    base_pitch = 24'd1040;
    ready_pct  = 5;
    freeze_pct = 10;
    stream_pct = 90;
    send_pass(1024, 12, 512);
    wait_idle();
    check_base(1024, 12);

    // a pass that writes no base
    mem.delete();
    enable = 1'b0;
    send_pass(128, 8, 64);
    wait_idle();
    if (mem.size() != 0) begin
      errors++;
      $error("%0d bytes written by a disabled base writer", mem.size());
    end

    $display("bursts %0d, responses %0d", bursts, responses);
    if (responses != bursts || bursts == 0) begin
      errors++;
      $error("%0d responses for %0d bursts", responses, bursts);
    end
    if (errors == 0) $display("PASS tb_skr_base_writer");
    else $fatal(1, "FAIL tb_skr_base_writer: %0d errors", errors);
    $finish;
  end

  // A freeze request must be met before the buffer overflows, which the DUT asserts.
  int freeze_requests = 0;
  always @(posedge clk) if (rst_n && freeze_req) freeze_requests++;

  final $display("clocks with a freeze request: %0d", freeze_requests);

  // WATCHDOG
  initial begin
    #(50_000_000);
    $fatal(1, "FAIL tb_skr_base_writer: time limit");
  end

endmodule
