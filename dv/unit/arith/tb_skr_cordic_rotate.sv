// Unit testbench of skr_cordic_rotate against the C model.
module tb_skr_cordic_rotate;
  import skr_arith_pkg::*;
  import skr_unit_pkg::*;

  localparam int unsigned LANES = 4;
  localparam int unsigned TAG_W = 8;
  localparam int TRIG_MAX = (1 <<< (TRIG_W - 1)) - 1;
  localparam int TRIG_MIN = -(1 <<< (TRIG_W - 1));

  typedef struct {
    trig_t [LANES-1:0]  cs;
    trig_t [LANES-1:0]  sn;
    angle_t [LANES-1:0] angle;
    logic [TAG_W-1:0]   tag;
    longint             cycle;
  } expect_t;

  logic                clk = 1'b0;
  logic                rst_n;
  logic                flush;
  logic                in_valid;
  angle_t  [LANES-1:0] in_angle;
  logic    [TAG_W-1:0] in_tag;
  logic                out_valid;
  trig_t   [LANES-1:0] out_cs;
  trig_t   [LANES-1:0] out_sn;
  logic    [TAG_W-1:0] out_tag;

  int                  cases       [$];
  expect_t             expected    [$];
  longint              cycle = 0;
  int                  passed = 0;
  int                  failed = 0;
  int                  dropped = 0;
  int                  flushed = 0;
  int                  gap_percent;

  always #5 clk = ~clk;

  skr_cordic_rotate #(
      .LANES(LANES),
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_valid(in_valid),
      .i_angle(in_angle),
      .i_tag  (in_tag),
      .o_valid(out_valid),
      .o_cs   (out_cs),
      .o_sn   (out_sn),
      .o_tag  (out_tag)
  );

  // DIRECTED CASES
  // Quadrant and octant boundaries with their neighbours, then every angle.
  function automatic void add_directed();
    for (int octant = 0; octant < 8; octant++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        cases.push_back((octant * 8192 + offset) & 16'hFFFF);
      end
    end
    for (int angle = 0; angle < (1 << ANGLE_W); angle++) cases.push_back(angle);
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
        for (int lane = 0; lane < LANES; lane++) in_angle[lane] <= angle_t'($urandom());
      end else begin
        in_valid <= 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          in_angle[lane] <= angle_t'(cases[(next+lane)%total]);
        end
        next += LANES;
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
      dropped += expected.size() * LANES;
      expected.delete();
    end
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        failed++;
        $display("tb_skr_cordic_rotate: output without input at cycle %0d", cycle);
      end else begin
        automatic expect_t entry = expected.pop_front();
        if (cycle - entry.cycle != longint'(CORDIC_LATENCY) || out_tag != entry.tag) begin
          failed++;
          $display("tb_skr_cordic_rotate: latency %0d or tag %0h, expected %0d and %0h",
                   cycle - entry.cycle, out_tag, CORDIC_LATENCY, entry.tag);
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_cs[lane] === entry.cs[lane] && out_sn[lane] === entry.sn[lane]) begin
            passed++;
          end else begin
            failed++;
            if (failed <= 20) begin
              $display("tb_skr_cordic_rotate: angle %0d gave (%0d, %0d), model (%0d, %0d)",
                       entry.angle[lane], out_cs[lane], out_sn[lane], entry.cs[lane],
                       entry.sn[lane]);
            end
          end
        end
      end
    end
    if (flush) begin
      dropped += expected.size() * LANES;
      flushed += expected.size() * LANES;
      expected.delete();
    end
    if (rst_n && !flush && in_valid) begin
      automatic expect_t entry;
      for (int lane = 0; lane < LANES; lane++) begin
        int cs;
        int sn;
        skr_model_cordic_rotate(int'(in_angle[lane]), cs, sn);
        entry.cs[lane] = trig_t'(cs);
        entry.sn[lane] = trig_t'(sn);
        if (cs < TRIG_MIN || cs > TRIG_MAX || sn < TRIG_MIN || sn > TRIG_MAX) begin
          failed++;
          $display("tb_skr_cordic_rotate: model result (%0d, %0d) outside %0d bits", cs, sn,
                   TRIG_W);
        end
      end
      entry.angle = in_angle;
      entry.tag   = in_tag;
      entry.cycle = cycle;
      expected.push_back(entry);
    end
  end

  initial begin
    int seed;
    int random_ops;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", random_ops)) random_ops = 20000;
    void'($urandom(seed));
    add_directed();
    for (int index = 0; index < random_ops; index++)
    cases.push_back(int'($urandom_range(65535, 0)));

    rst_n       = 1'b0;
    flush       = 1'b0;
    in_valid    = 1'b0;
    in_angle    = '0;
    in_tag      = '0;
    gap_percent = 25;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    drive();
    repeat (CORDIC_LATENCY + 8) @(posedge clk);

    if (expected.size() != 0) begin
      failed += expected.size() * LANES;
      $display("tb_skr_cordic_rotate: %0d operations never left the pipeline", expected.size());
    end
    $display("tb_skr_cordic_rotate: %0d cases, %0d dropped by the reset and the flush",
             cases.size(), dropped);
    $display("tb_skr_cordic_rotate: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed + dropped < cases.size() || dropped == flushed || flushed == 0)
      $fatal(1, "tb_skr_cordic_rotate: FAIL");
    $display("tb_skr_cordic_rotate: PASS");
    $finish;
  end

endmodule
