// Unit testbench of skr_rsqrt against the C model.
module tb_skr_rsqrt;
  import skr_arith_pkg::*;
  import skr_unit_pkg::*;

  localparam int unsigned TAG_W = 8;
  localparam int unsigned M_LSB = 22;
  localparam int unsigned SEGMENTS = 48;
  localparam int unsigned SEGMENT_LSB = 18;
  localparam longint IN_MAX = (longint'(1) <<< RSQRT_IN_W) - 1;
  localparam longint M_FIRST = longint'(1) <<< M_LSB;

  typedef struct {
    rsqrt_y_t         y;
    rsqrt_q_t         q;
    rsqrt_in_t        a;
    logic [TAG_W-1:0] tag;
    longint           cycle;
  } expect_t;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  flush;
  logic                  in_valid;
  rsqrt_in_t             in_a;
  logic      [TAG_W-1:0] in_tag;
  logic                  out_valid;
  rsqrt_y_t              out_y;
  rsqrt_q_t              out_q;
  logic      [TAG_W-1:0] out_tag;

  longint                cases       [$];
  expect_t               expected    [$];
  longint                cycle = 0;
  int                    passed = 0;
  int                    failed = 0;
  int                    dropped = 0;
  int                    flushed = 0;
  int                    gap_percent;

  always #5 clk = ~clk;

  skr_rsqrt #(
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_valid(in_valid),
      .i_a    (in_a),
      .i_tag  (in_tag),
      .o_valid(out_valid),
      .o_y    (out_y),
      .o_q    (out_q),
      .o_tag  (out_tag)
  );

  // DIRECTED CASES
  // m of a segment edge placed at exponent q, floored where q is below 11.
  function automatic longint at_exponent(longint m, int q);
    if (2 * q >= M_LSB) return m <<< (2 * q - M_LSB);
    return m >>> (M_LSB - 2 * q);
  endfunction

  function automatic void add_directed();
    int exponents[] = '{0, 1, 5, 10, 11, 12, 15, 19};
    cases.push_back(0);
    for (int bit_index = 0; bit_index < RSQRT_IN_W; bit_index++) begin
      automatic longint power = longint'(1) <<< bit_index;
      cases.push_back(power);
      cases.push_back(power - 1);
      cases.push_back(power + 1);
      cases.push_back(3 * power);
    end
    cases.push_back(IN_MAX);
    cases.push_back(IN_MAX - 1);
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      automatic longint first = longint'(segment + 16) <<< SEGMENT_LSB;
      automatic longint last = (longint'(segment + 17) <<< SEGMENT_LSB) - 1;
      foreach (exponents[index]) begin
        automatic longint low = at_exponent(first, exponents[index]);
        automatic longint high = at_exponent(last, exponents[index]);
        if (low != 0) cases.push_back(low);
        if (high != 0) cases.push_back(high);
        cases.push_back(at_exponent(first + (last - first) / 2, exponents[index]) & IN_MAX);
      end
    end
  endfunction

  function automatic longint random_input();
    int bits = $urandom_range(RSQRT_IN_W, 1);
    longint value = {$urandom(), $urandom()};
    return value & ((longint'(1) <<< bits) - 1);
  endfunction

  // STIMULUS
  task automatic drive();
    int total = cases.size();
    int next = 0;
    bit reset_done = 1'b0;
    bit flush_done = 1'b0;
    while (next < total) begin
      @(posedge clk);
      // A reset halfway drops the operations in flight.
      if (!reset_done && next >= total / 2) begin
        reset_done = 1'b1;
        rst_n    <= 1'b0;
        in_valid <= 1'b1;
        repeat (3) @(posedge clk);
        rst_n    <= 1'b1;
        in_valid <= 1'b0;
        @(posedge clk);
      end
      // A flush at three quarters drops them too, and the input beside it.
      if (!flush_done && next >= total * 3 / 4) begin
        flush_done = 1'b1;
        flush    <= 1'b1;
        in_valid <= 1'b1;
        @(posedge clk);
        flush    <= 1'b0;
        in_valid <= 1'b0;
        @(posedge clk);
      end
      if ($urandom_range(99, 0) < gap_percent) begin
        in_valid <= 1'b0;
        in_a     <= rsqrt_in_t'({$urandom(), $urandom()});
      end else begin
        in_valid <= 1'b1;
        in_a     <= rsqrt_in_t'(cases[next]);
        next++;
      end
      in_tag <= TAG_W'($urandom());
      if ($urandom_range(63, 0) == 0) gap_percent = $urandom_range(3, 0) * 25;
    end
    @(posedge clk);
    in_valid <= 1'b0;
  endtask

  // CHECKS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      dropped += expected.size();
      expected.delete();
    end
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        failed++;
        $display("tb_skr_rsqrt: output without input at cycle %0d", cycle);
      end else begin
        automatic expect_t entry = expected.pop_front();
        if (cycle - entry.cycle != longint'(RSQRT_LATENCY) || out_tag != entry.tag) begin
          failed++;
          $display("tb_skr_rsqrt: latency %0d or tag %0h, expected %0d and %0h",
                   cycle - entry.cycle, out_tag, RSQRT_LATENCY, entry.tag);
        end else if (out_y === entry.y && out_q === entry.q) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 20) begin
            $display("tb_skr_rsqrt: a %0d gave (%0d, %0d), model (%0d, %0d)", entry.a, out_y,
                     out_q, entry.y, entry.q);
          end
        end
      end
    end
    if (flush) begin
      dropped += expected.size();
      flushed += expected.size();
      expected.delete();
    end
    if (rst_n && !flush && in_valid) begin
      automatic expect_t entry;
      int y;
      int q;
      skr_model_rsqrt(longint'(in_a), y, q);
      if (y < 0 || y >= (1 << RSQRT_Y_W) || q < 0 || q >= (1 << RSQRT_Q_W)) begin
        failed++;
        $display("tb_skr_rsqrt: model result (%0d, %0d) outside the output widths", y, q);
      end
      entry.y     = rsqrt_y_t'(y);
      entry.q     = rsqrt_q_t'(q);
      entry.a     = in_a;
      entry.tag   = in_tag;
      entry.cycle = cycle;
      expected.push_back(entry);
    end
  end

  // A sweep of every mantissa, a = m at q = 11, covers every value that the
  // Newton steps can see, so it proves the internal widths. The step sets
  // how many mantissas it skips.
  initial begin
    int seed;
    int random_ops;
    int sweep_step;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", random_ops)) random_ops = 200000;
    if (!$value$plusargs("sweep_step=%d", sweep_step)) sweep_step = 97;
    void'($urandom(seed));
    add_directed();
    for (int index = 0; index < random_ops; index++) cases.push_back(random_input());
    if (sweep_step > 0) begin
      for (longint m = M_FIRST; m < 4 * M_FIRST; m += sweep_step) cases.push_back(m);
    end

    rst_n       = 1'b0;
    flush       = 1'b0;
    in_valid    = 1'b0;
    in_a        = '0;
    in_tag      = '0;
    gap_percent = 25;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    drive();
    repeat (RSQRT_LATENCY + 8) @(posedge clk);

    if (expected.size() != 0) begin
      failed += expected.size();
      $display("tb_skr_rsqrt: %0d operations never left the pipeline", expected.size());
    end
    $display("tb_skr_rsqrt: %0d cases, %0d dropped by the reset and the flush", cases.size(),
             dropped);
    $display("tb_skr_rsqrt: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed + dropped != cases.size() || dropped == flushed || flushed == 0)
      $fatal(1, "tb_skr_rsqrt: FAIL");
    $display("tb_skr_rsqrt: PASS");
    $finish;
  end

endmodule
