// Stripe fetcher against pixels computed from the interface rules, with a random AXI subordinate.
module tb_skr_fetch;

  import skr_pkg::*;

  localparam int unsigned MAX_LATENCY = 40;
  localparam real MIN_PIXELS_PER_CLOCK = 1.98;

  logic                         clk;
  logic                         rst_n;

  logic                         cmd_valid;
  logic                         cmd_ready;
  stripe_cmd_t                  cmd;
  logic                         stop;
  logic                         idle;
  logic                         rd_error;
  logic                         arvalid;
  logic                         arready;
  addr_t                        araddr;
  logic        [ AXI_LEN_W-1:0] arlen;
  logic                         rvalid;
  logic                         rready;
  logic        [  AXI_ID_W-1:0] rid;
  logic        [AXI_DATA_W-1:0] rdata;
  logic        [           1:0] rresp;
  logic                         rlast;
  logic                         freeze;
  logic                         pix_valid;
  pix_pair_t                    pix;

  skr_fetch u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cmd_valid  (cmd_valid),
      .o_cmd_ready  (cmd_ready),
      .i_cmd        (cmd),
      .i_stop       (stop),
      .o_idle       (idle),
      .o_rd_error   (rd_error),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast),
      .i_freeze     (freeze),
      .o_pix_valid  (pix_valid),
      .o_pix        (pix)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors = 0;
  int unsigned seed;

  // MEMORY
  function automatic logic [7:0] mem_byte(input addr_t addr);
    logic [63:0] hash;
    hash = 64'(addr) * 64'h9E37_79B9_7F4A_7C15;
    return hash[47:40];
  endfunction

  // SUBORDINATE SETTINGS
  int ready_pct = 100;  // chance of ARREADY in a clock
  int beat_pct = 100;  // chance of a beat in a clock
  int min_latency = 4;
  int max_latency = 8;
  int error_burst = -1;  // burst number answered with an error
  logic [1:0] error_resp = AXI_RESP_SLVERR;
  logic [AXI_ID_W-1:0] error_id = '0;
  int freeze_pct = 0;

  // READ SUBORDINATE
  typedef struct {
    addr_t addr;
    int    beats;
    int    due;
    int    number;
  } burst_t;

  burst_t pending             [$];
  int     now = 0;
  int     bursts_accepted = 0;
  int     outstanding = 0;
  int     beat_index = 0;
  int     errors_sent = 0;
  int     errors_seen = 0;
  logic   error_due;

  always @(posedge clk) now++;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      arready <= 1'b0;
      rvalid  <= 1'b0;
      outstanding = 0;
      beat_index  = 0;
      error_due   = 1'b0;
    end else begin
      // error pulse follows the beat by one clock
      if (rd_error !== error_due) begin
        errors++;
        $error("rd_error %b, expected %b", rd_error, error_due);
      end
      if (rd_error) errors_seen++;
      error_due = 1'b0;

      // read data
      if (rvalid && rready) begin
        error_due = (rresp != AXI_RESP_OKAY && rresp != AXI_RESP_EXOKAY) || (rid != '0);
        if (error_due) errors_sent++;
        beat_index++;
        if (rlast) begin
          void'(pending.pop_front());
          beat_index = 0;
          outstanding--;
        end
      end

      // read address
      if (arvalid && arready) begin
        burst_t burst;
        if (araddr[3:0] != 0) begin
          errors++;
          $error("unaligned read %h", araddr);
        end
        if (arlen >= AXI_MAX_BEATS) begin
          errors++;
          $error("read burst of %0d beats", arlen + 1);
        end
        if ((araddr >> 12) != ((araddr + 16 * (arlen + 1) - 1) >> 12)) begin
          errors++;
          $error("read burst at %h crosses 4 KB", araddr);
        end
        burst.addr = araddr;
        burst.beats = arlen + 1;
        burst.due = now + $urandom_range(max_latency, min_latency);
        burst.number = bursts_accepted++;
        pending.push_back(burst);
        outstanding++;
        if (outstanding > AXI_MAX_READS) begin
          errors++;
          $error("%0d reads outstanding", outstanding);
        end
      end
      arready <= ($urandom_range(99) < ready_pct);

      if (pending.size() != 0 && pending[0].due <= now && ($urandom_range(99) < beat_pct)) begin
        addr_t beat_addr;
        beat_addr = pending[0].addr + 16 * beat_index;
        for (int b = 0; b < 16; b++) rdata[8*b+:8] <= mem_byte(beat_addr + b);
        rvalid <= 1'b1;
        rlast  <= (beat_index == pending[0].beats - 1);
        rresp  <= (pending[0].number == error_burst) ? error_resp : AXI_RESP_OKAY;
        rid    <= (pending[0].number == error_burst) ? error_id : '0;
      end else begin
        rvalid <= 1'b0;
        rdata  <= 'x;
        rlast  <= 1'bx;
      end
    end
  end

  // The subordinate may not present a second beat before the first is taken.
  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> rready)
  else $error("RREADY low out of reset");

  // EXPECTED PAIRS
  pix_pair_t expected[$];
  int taken = 0;
  int first_take = -1;
  int last_take = -1;

  function automatic pix_t pixel(input stripe_cmd_t c, input int x, input int y);
    int xs;
    int ys;
    addr_t addr;
    xs = (x < 0) ? 0 : (x >= c.frame_w) ? c.frame_w - 1 : x;
    ys = (y < 0) ? 0 : (y >= c.frame_h) ? c.frame_h - 1 : y;
    if (c.fmt == FMT_8BIT) begin
      addr = c.src_addr + addr_t'(ys) * c.src_pitch + xs;
      return {mem_byte(addr), 8'h00};
    end
    addr = c.src_addr + addr_t'(ys) * c.src_pitch + 2 * xs;
    if (c.fmt == FMT_10BIT) return {mem_byte(addr + 1) & 8'h03, mem_byte(addr), 6'h00};
    return {mem_byte(addr + 1), mem_byte(addr)};
  endfunction

  task automatic expect_stripe(input stripe_cmd_t c);
    pix_pair_t p;
    int first_col;
    int last_col;
    int last_row;
    first_col = int'(c.x0) - HALO;
    last_col  = int'(c.x0) + int'(c.width) + HALO - 2;
    last_row  = int'(c.frame_h) + FILTER_REACH - 1;
    for (int y = -FILTER_REACH; y <= last_row; y++) begin
      for (int x = first_col; x <= last_col; x += 2) begin
        p.sos = (y == -FILTER_REACH) && (x == first_col);
        p.eos = (y == last_row) && (x == last_col);
        p.sol = (x == first_col);
        p.eol = (x == last_col);
        p.x0 = c.x0;
        p.xe = c.x0 + c.width;
        p.row = row_t'(y);
        p.col = col_t'(x);
        p.pix[0] = pixel(c, x, y);
        p.pix[1] = pixel(c, x + 1, y);
        expected.push_back(p);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !freeze && pix_valid && !stop) begin
      if (expected.size() == 0) begin
        errors++;
        $error("unexpected pair row %0d col %0d", pix.row, pix.col);
      end else begin
        if (pix !== expected[0]) begin
          errors++;
          if (errors < 10)
            $error(
                "pair %0d: row %0d col %0d pix %h %h sos%b eos%b sol%b eol%b x0 %0d xe %0d, expected row %0d col %0d pix %h %h sos%b eos%b sol%b eol%b",
                taken,
                pix.row,
                pix.col,
                pix.pix[0],
                pix.pix[1],
                pix.sos,
                pix.eos,
                pix.sol,
                pix.eol,
                pix.x0,
                pix.xe,
                expected[0].row,
                expected[0].col,
                expected[0].pix[0],
                expected[0].pix[1],
                expected[0].sos,
                expected[0].eos,
                expected[0].sol,
                expected[0].eol
            );
        end
        void'(expected.pop_front());
      end
      taken++;
      if (first_take < 0) first_take = now;
      last_take = now;
    end
  end

  always @(posedge clk) freeze <= rst_n && ($urandom_range(99) < freeze_pct);

  // STIMULUS
  // Inputs change at the falling edge, and a flag set at the rising edge tells
  // whether the command was taken there.
  logic cmd_taken;
  always @(posedge clk) cmd_taken <= cmd_valid && cmd_ready;

  task automatic send_pass(input addr_t src, input int pitch, input fmt_e fmt, input int width,
                           input int height, input int stripe_w);
    stripe_cmd_t c;
    for (int x0 = 0; x0 < width; x0 += stripe_w) begin
      c.src_addr = src;
      c.src_pitch = 24'(pitch);
      c.fmt = fmt;
      c.frame_w = dim_t'(width);
      c.frame_h = dim_t'(height);
      c.x0 = dim_t'(x0);
      c.width = dim_t'((width - x0 < stripe_w) ? width - x0 : stripe_w);
      c.last = (x0 + stripe_w >= width);
      expect_stripe(c);
      @(negedge clk);
      cmd = c;
      cmd_valid = 1'b1;
      do @(negedge clk); while (!cmd_taken);
      cmd_valid = 1'b0;
    end
  endtask

  task automatic wait_idle(input int limit);
    int count;
    count = 0;
    @(posedge clk);
    while (!(idle && expected.size() == 0) && count < limit) begin
      @(posedge clk);
      count++;
    end
    if (count >= limit) begin
      errors++;
      $error("not idle after %0d clocks, %0d pairs missing", limit, expected.size());
    end
  endtask

  task automatic check_rate(input string name);
    real rate;
    rate = 2.0 * real'(taken) / real'(last_take - first_take + 1);
    $display("%s: %0d pairs, %0.4f pixels per clock", name, taken, rate);
    if (rate < MIN_PIXELS_PER_CLOCK) begin
      errors++;
      $error("%s: %0.4f pixels per clock, below %0.2f", name, rate, MIN_PIXELS_PER_CLOCK);
    end
  endtask

  task automatic clear_rate();
    taken = 0;
    first_take = -1;
    last_take = -1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    stop = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // full rate, 8-bit, three stripes, row starts off 4 KB pages
    clear_rate();
    min_latency = 20;
    max_latency = MAX_LATENCY;
    send_pass(40'h12_0000_0FD0, 240, FMT_8BIT, 192, 64, 64);
    wait_idle(100000);
    check_rate("8-bit 192x64");

    // full rate, 10-bit, last stripe narrower
    clear_rate();
    send_pass(40'h00_8000_0F00, 544, FMT_10BIT, 256, 40, 192);
    wait_idle(100000);
    check_rate("10-bit 256x40");

    // full rate, 16-bit base, one stripe wider than the frame needs
    clear_rate();
    send_pass(40'hFF_FFFE_0000, 256, FMT_BASE, 96, 36, 512);
    wait_idle(100000);
    check_rate("base 96x36");

    // slow memory, freezes and a stalled address channel
    ready_pct = 30;
    beat_pct = 40;
    freeze_pct = 30;
    min_latency = 1;
    max_latency = 60;
    send_pass(40'h00_0001_0010, 1024, FMT_BASE, 320, 24, 128);
    send_pass(40'h00_0002_0000, 336, FMT_8BIT, 320, 24, 64);
    wait_idle(400000);

    // memory slower than the stream, so the buffer runs dry inside a stripe
    ready_pct = 100;
    beat_pct = 10;
    freeze_pct = 0;
    min_latency = 20;
    max_latency = MAX_LATENCY;
    send_pass(40'h00_0003_0000, 336, FMT_8BIT, 320, 8, 64);
    wait_idle(400000);

    // widest stripes, whose rows outgrow half the fetch buffer
    clear_rate();
    ready_pct = 100;
    beat_pct = 100;
    freeze_pct = 0;
    min_latency = 20;
    max_latency = MAX_LATENCY;
    send_pass(40'h00_0006_0FF0, 2064, FMT_BASE, 1024, 8, 512);
    wait_idle(100000);
    check_rate("base 1024x8");
    freeze_pct = 20;
    beat_pct   = 70;
    send_pass(40'h00_0007_0000, 1040, FMT_8BIT, 1040, 8, 512);
    wait_idle(200000);

    // read errors flagged on the response and on the ID
    ready_pct = 100;
    beat_pct = 100;
    freeze_pct = 10;
    error_burst = bursts_accepted + 3;
    error_resp = AXI_RESP_DECERR;
    send_pass(40'h00_0003_0000, 128, FMT_8BIT, 64, 16, 64);
    wait_idle(100000);
    error_burst = bursts_accepted + 5;
    error_resp = AXI_RESP_OKAY;
    error_id = 4'd3;
    send_pass(40'h00_0003_0000, 128, FMT_8BIT, 64, 16, 64);
    wait_idle(100000);
    error_burst = -1;
    if (errors_seen != errors_sent || errors_sent == 0) begin
      errors++;
      $error("%0d read errors flagged, %0d sent", errors_seen, errors_sent);
    end

    // stop in mid-stripe, then a clean pass
    beat_pct = 50;
    fork
      send_pass(40'h00_0004_0000, 640, FMT_10BIT, 256, 64, 128);
      begin
        repeat (3000) @(posedge clk);
        stop <= 1'b1;
      end
    join_any
    wait (stop === 1'b1);
    cmd_valid <= 1'b0;
    @(posedge clk);
    // the stopped frame's pairs are never delivered
    expected.delete();
    wait_idle(10000);
    if (outstanding != 0) begin
      errors++;
      $error("%0d reads outstanding at idle", outstanding);
    end
    repeat (5) @(posedge clk);
    if (arvalid) begin
      errors++;
      $error("read issued during a stop");
    end
    disable fork;
    stop <= 1'b0;
    @(posedge clk);
    beat_pct   = 100;
    freeze_pct = 0;
    clear_rate();
    send_pass(40'h00_0005_0000, 192, FMT_8BIT, 128, 32, 64);
    wait_idle(100000);
    check_rate("8-bit after stop");

    repeat (10) @(posedge clk);
    if (errors == 0) $display("PASS tb_skr_fetch");
    else $fatal(1, "FAIL tb_skr_fetch: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(50_000_000);
    $fatal(1, "FAIL tb_skr_fetch: time limit");
  end

  // The pairs of a stopped frame are dropped unchecked.
  always @(posedge clk) if (stop) expected.delete();

endmodule
