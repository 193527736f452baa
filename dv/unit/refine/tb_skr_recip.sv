// Reciprocal unit against the C model: directed and random inputs with gaps.
module tb_skr_recip;

  import skr_refine_pkg::*;
  import skr_unit_pkg::*;

  localparam int unsigned RANDOM_COUNT = 40000;
  localparam int unsigned DRAIN_LIMIT = 100;
  localparam longint unsigned IN_MASK = (64'd1 << RECIP_IN_W) - 1;

  typedef struct {
    longint unsigned a;
    int y;
    int p;
    longint unsigned issued;
  } expect_t;

  logic clk;
  logic rst_n;
  logic flush;
  logic in_valid;
  recip_in_t in_a;
  logic out_valid;
  recip_y_t out_y;
  recip_p_t out_p;

  longint unsigned stimulus[$];
  expect_t expected[$];
  longint unsigned cycle;
  int passed;
  int failed;
  int flushed;
  int seed;
  int gap_percent;

  skr_recip u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_valid(in_valid),
      .i_a    (in_a),
      .o_valid(out_valid),
      .o_y    (out_y),
      .o_p    (out_p)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // STIMULUS
  function automatic longint unsigned random_bits(int width);
    longint unsigned value;
    value = {$urandom(), $urandom()};
    if (width >= 64) return value;
    return value & ((64'd1 << width) - 1);
  endfunction

  // a with bitlen p + 1 and mantissa m, the low bits below m filled with fill
  function automatic longint unsigned with_mantissa(int p, longint unsigned m,
                                                    longint unsigned fill);
    if (p >= 23) return (m << (p - 23)) | (fill & ((64'd1 << (p - 23)) - 1));
    return m >> (23 - p);
  endfunction

  task automatic build_stimulus();
    longint unsigned m;
    stimulus.push_back(0);
    stimulus.push_back(1);
    stimulus.push_back(IN_MASK);
    for (int p = 0; p < RECIP_IN_W; p++) begin
      stimulus.push_back(64'd1 << p);
      stimulus.push_back((64'd1 << (p + 1)) - 1);
      stimulus.push_back((64'd1 << p) + 1);
      if (p > 0) stimulus.push_back((64'd1 << p) - 1);
    end

    // Each table segment at its first, middle and last mantissa, over every exponent.
    for (int segment = 0; segment < 64; segment++) begin
      for (int p = 0; p < RECIP_IN_W; p++) begin
        m = (64'd1 << 23) + (longint'(segment) << 17);
        stimulus.push_back(with_mantissa(p, m, 0));
        stimulus.push_back(with_mantissa(p, m + (64'd1 << 16), random_bits(48)));
        stimulus.push_back(with_mantissa(p, m + (64'd1 << 17) - 1, IN_MASK));
      end
    end

    for (int index = 0; index < RANDOM_COUNT; index++) begin
      case ($urandom_range(
          3
      ))
        0: stimulus.push_back(random_bits(RECIP_IN_W));
        1: stimulus.push_back(random_bits($urandom_range(RECIP_IN_W, 1)));
        2:
        stimulus.push_back(
            with_mantissa(
            $urandom_range(RECIP_IN_W - 1), (64'd1 << 23) | random_bits(23), random_bits(48)));
        default: stimulus.push_back(random_bits($urandom_range(24, 1)));
      endcase
    end
  endtask

  // DRIVER
  task automatic drive();
    int y;
    int p;
    expect_t item;
    while (stimulus.size() != 0) begin
      @(negedge clk);
      if ($urandom_range(99) < gap_percent) begin
        in_valid = 1'b0;
        in_a = recip_in_t'(random_bits(RECIP_IN_W));
      end else begin
        item.a = stimulus.pop_front();
        skr_model_recip(longint'(item.a), y, p);
        item.y = y;
        item.p = p;
        item.issued = cycle;
        expected.push_back(item);
        in_valid = 1'b1;
        in_a = recip_in_t'(item.a);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  // FLUSH
  // A burst every clock, then a flush with one more input beside it. Nothing
  // in flight may come out afterwards.
  task automatic flush_burst();
    for (int index = 0; index < RECIP_LATENCY / 2; index++)
      stimulus.push_back(random_bits(RECIP_IN_W));
    gap_percent = 0;
    drive();
    flush = 1'b1;
    in_valid = 1'b1;
    in_a = recip_in_t'(random_bits(RECIP_IN_W));
    @(negedge clk);
    flush = 1'b0;
    in_valid = 1'b0;
    repeat (RECIP_LATENCY + 2) @(posedge clk);
  endtask

  // MONITOR
  always @(posedge clk) begin
    expect_t item;
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        failed++;
        $display("FAIL output without an input: y %0d p %0d", out_y, out_p);
      end else begin
        item = expected.pop_front();
        if (out_y === recip_y_t'(item.y) && out_p === recip_p_t'(item.p) &&
            cycle - item.issued == RECIP_LATENCY) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 20) begin
            $display("FAIL a %0d: y %0d p %0d after %0d clocks, expected y %0d p %0d after %0d",
                     item.a, out_y, out_p, cycle - item.issued, item.y, item.p, RECIP_LATENCY);
          end
        end
      end
    end
    if (flush) begin
      flushed += expected.size();
      expected.delete();
    end
  end

  initial begin
    int drain;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    flushed = 0;
    cycle = 0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_a = '0;
    rst_n = 1'b0;
    build_stimulus();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    gap_percent = 0;
    drive();
    gap_percent = 40;
    build_stimulus();
    drive();
    flush_burst();
    gap_percent = 20;
    build_stimulus();
    drive();

    drain = 0;
    while (expected.size() != 0 && drain < DRAIN_LIMIT) begin
      @(posedge clk);
      drain++;
    end
    repeat (RECIP_LATENCY + 2) @(posedge clk);
    if (expected.size() != 0) begin
      failed += expected.size();
      $display("FAIL %0d inputs without an output", expected.size());
    end
    $display("tb_skr_recip: %0d passed, %0d failed, %0d dropped by the flush", passed, failed,
             flushed);
    if (failed != 0 || passed == 0 || flushed == 0) $error("tb_skr_recip: FAILED");
    $finish;
  end

endmodule
