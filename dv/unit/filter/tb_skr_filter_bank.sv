// Filter bank stream test: fetcher-order pairs from a file, every output pair to a dump.
module tb_skr_filter_bank;

  import skr_pkg::*;

  localparam int unsigned IDLE_TIMEOUT = 2000;
  localparam int unsigned BUBBLE_PERCENT = 8;
  localparam int unsigned FREEZE_PERCENT = 3;
  localparam int unsigned FREEZE_MAX = 7;
  localparam int unsigned CUT_MIN = 2700;  // pairs before the flush, past the first outputs
  localparam int unsigned CUT_SPREAD = 1000;

  logic            clk;
  logic            rst_n;
  logic            flush;
  logic            freeze;
  logic            pix_valid;
  pix_pair_t       pix;
  kernel_bank_t    kernels;
  logic            g_valid;
  gauss_pair_t     g;
  logic            idle;

  int unsigned     seed;
  string           stim_path;
  string           dump_path;
  int              stim_fd;
  int              dump_fd;
  int              errors;
  int              monitor_errors;
  longint unsigned pairs_in;
  longint unsigned pairs_out;
  longint unsigned bubbles;
  longint unsigned frozen_with_data;
  longint unsigned kernel_loads;
  longint unsigned cut_outputs;
  int unsigned     cut_left;
  pix_pair_t       held             [$];
  bit              dumping;
  int unsigned     freeze_left;
  logic            freeze_last;
  logic            g_valid_last;
  gauss_pair_t     g_last;

  skr_filter_bank u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_freeze   (freeze),
      .i_kernels  (kernels),
      .i_pix_valid(pix_valid),
      .i_pix      (pix),
      .o_g_valid  (g_valid),
      .o_g        (g),
      .o_idle     (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // RANDOM FREEZE
  // Bursts of one to seven clocks, as the freeze register would give them.
  always @(posedge clk) begin
    if (!rst_n) begin
      freeze      <= 1'b0;
      freeze_left <= 0;
    end else if (freeze_left != 0) begin
      freeze      <= 1'b1;
      freeze_left <= freeze_left - 1;
    end else if ($urandom_range(99) < FREEZE_PERCENT) begin
      freeze      <= 1'b1;
      freeze_left <= $urandom_range(FREEZE_MAX - 1);
    end else begin
      freeze <= 1'b0;
    end
  end

  // STREAM DRIVER
  // A payload changes only after a clock in which the freeze was low.
  task automatic present(input logic valid, input pix_pair_t payload);
    pix_valid <= valid;
    pix       <= payload;
    do @(posedge clk); while (freeze);
  endtask

  function automatic bit bubble_now();
    return $urandom_range(99) < BUBBLE_PERCENT;
  endfunction

  task automatic wait_idle();
    int unsigned clocks;
    clocks = 0;
    pix_valid <= 1'b0;
    do begin
      @(posedge clk);
      clocks++;
      if (clocks > IDLE_TIMEOUT) $fatal(1, "FAIL tb_skr_filter_bank: idle never rose");
    end while (!idle);
  endtask

  task automatic send(input pix_pair_t payload);
    while (bubble_now()) begin
      present(1'b0, payload);
      bubbles++;
    end
    present(1'b1, payload);
    pairs_in++;
  endtask

  // FLUSH IN MID-TRAFFIC
  // The first frame is cut by a flush, with a pair on the input and outputs on
  // the way, and then given again from its start. Outputs before the flush are
  // not dumped.
  task automatic flush_and_replay(input pix_pair_t payload);
    if (idle) begin
      $error("FAIL tb_skr_filter_bank: idle before the flush");
      errors++;
    end
    flush     <= 1'b1;
    pix_valid <= 1'b1;
    pix       <= payload;
    @(posedge clk);
    flush     <= 1'b0;
    pix_valid <= 1'b0;
    @(posedge clk);
    if (!idle || g_valid) begin
      $error("FAIL tb_skr_filter_bank: not idle in the clock after the flush");
      errors++;
    end
    dumping = 1'b1;
    while (held.size() != 0) send(held.pop_front());
  endtask

  task automatic read_kernels();
    int value;
    for (int scale = 0; scale < NUM_SCALES; scale++) begin
      for (int tap = 0; tap < TAPS_HALF; tap++) begin
        if ($fscanf(stim_fd, "%d", value) != 1) $fatal(1, "FAIL tb_skr_filter_bank: short kernel");
        if (value < 0 || value > int'(KERNEL_SUM))
          $fatal(1, "FAIL tb_skr_filter_bank: coefficient %0d out of range", value);
        kernels[scale][tap] <= coef_t'(value);
      end
    end
  endtask

  task automatic read_pair(output pix_pair_t payload);
    int field[10];
    for (int index = 0; index < 10; index++) begin
      if ($fscanf(stim_fd, "%d", field[index]) != 1)
        $fatal(1, "FAIL tb_skr_filter_bank: short pair record");
    end
    payload.sos    = field[0][0];
    payload.eos    = field[1][0];
    payload.sol    = field[2][0];
    payload.eol    = field[3][0];
    payload.x0     = dim_t'(field[4]);
    payload.xe     = dim_t'(field[5]);
    payload.row    = row_t'(field[6]);
    payload.col    = col_t'(field[7]);
    payload.pix[0] = pix_t'(field[8]);
    payload.pix[1] = pix_t'(field[9]);
  endtask

  initial begin
    string kind;
    pix_pair_t payload;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "FAIL tb_skr_filter_bank: no +stim");
    if (!$value$plusargs("dump=%s", dump_path)) $fatal(1, "FAIL tb_skr_filter_bank: no +dump");
    void'($urandom(seed));
    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "FAIL tb_skr_filter_bank: cannot open %s", stim_path);
    dump_fd = $fopen(dump_path, "w");
    if (dump_fd == 0) $fatal(1, "FAIL tb_skr_filter_bank: cannot open %s", dump_path);

    errors = 0;
    pairs_in = 0;
    bubbles = 0;
    kernel_loads = 0;
    cut_left = CUT_MIN + $urandom_range(CUT_SPREAD);
    dumping = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    pix_valid = 1'b0;
    pix = '0;
    kernels = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    forever begin
      if ($fscanf(stim_fd, "%s", kind) != 1)
        $fatal(1, "FAIL tb_skr_filter_bank: stimulus ends early");
      if (kind == "E") break;
      if (kind == "K") begin
        if (held.size() != 0)
          $fatal(1, "FAIL tb_skr_filter_bank: first frame shorter than the cut");
        // New kernels only once every sample of the old ones has left.
        wait_idle();
        read_kernels();
        kernel_loads++;
        @(posedge clk);
      end else if (kind == "P") begin
        read_pair(payload);
        send(payload);
        if (cut_left != 0) begin
          held.push_back(payload);
          cut_left--;
          if (cut_left == 0) flush_and_replay(payload);
        end
      end else begin
        $fatal(1, "FAIL tb_skr_filter_bank: unknown record %s", kind);
      end
    end

    wait_idle();
    repeat (20) @(posedge clk);
    $fclose(dump_fd);
    $display("tb_skr_filter_bank: %0d pairs in, %0d pairs out, %0d kernel loads", pairs_in,
             pairs_out, kernel_loads);
    $display("tb_skr_filter_bank: %0d bubbles, %0d frozen clocks with an output waiting", bubbles,
             frozen_with_data);
    $display("tb_skr_filter_bank: %0d pairs out before the flush", cut_outputs);
    // A run without bubbles, freezes or outputs would check nothing of the stream rules.
    if (bubbles == 0 || frozen_with_data == 0 || pairs_out == 0 || cut_outputs == 0) errors++;
    errors += monitor_errors;
    if (errors != 0) $fatal(1, "FAIL tb_skr_filter_bank: %0d errors", errors);
    $display("DONE tb_skr_filter_bank");
    $finish;
  end

  // OUTPUT MONITOR
  // Row and column go out as unsigned bits, and the check converts them back. Verilator
  // prints $signed() of a member of this wide packed struct wrongly.
  logic [ROW_W-1:0] out_row;
  logic [COL_W-1:0] out_col;

  assign out_row = g.row;
  assign out_col = g.col;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_outputs      <= 0;
      pairs_out        <= 0;
      frozen_with_data <= 0;
      monitor_errors   <= 0;
      freeze_last      <= 1'b0;
    end else begin
      if (g_valid && !freeze && !dumping) cut_outputs <= cut_outputs + 1;
      if (g_valid && !freeze && dumping) begin
        $fwrite(dump_fd, "%0d %0d %0d %0d %0d %0d %0d %0d", g.sos, g.eos, g.sol, g.eol, g.x0, g.xe,
                out_row, out_col);
        for (int scale = 0; scale < NUM_SCALES; scale++) begin
          for (int lane = 0; lane < NUM_LANES; lane++) $fwrite(dump_fd, " %0d", g.g[scale][lane]);
        end
        $fwrite(dump_fd, "\n");
        pairs_out <= pairs_out + 1;
      end
      if (g_valid && freeze) frozen_with_data <= frozen_with_data + 1;
      if (freeze_last && ((g_valid !== g_valid_last) || (g !== g_last))) begin
        $error("FAIL tb_skr_filter_bank: output changed while frozen");
        monitor_errors <= monitor_errors + 1;
      end
      if (idle && g_valid) begin
        $error("FAIL tb_skr_filter_bank: idle with an output waiting");
        monitor_errors <= monitor_errors + 1;
      end
      freeze_last <= freeze;
    end
    g_valid_last <= g_valid;
    g_last       <= g;
  end

endmodule
