// Unit testbench of skr_cordic_vector against the C model.
module tb_skr_cordic_vector;
  import skr_arith_pkg::*;
  import skr_unit_pkg::*;

  localparam int unsigned LANES = 4;
  localparam int unsigned TAG_W = 8;
  localparam int GRAD_MAX = (1 <<< (GRAD_W - 1)) - 1;
  localparam int GRAD_MIN = -(1 <<< (GRAD_W - 1));

  typedef struct {
    int du;
    int dv;
  } grad_case_t;

  typedef struct {
    mag_t [LANES-1:0]   mag;
    angle_t [LANES-1:0] angle;
    grad_t [LANES-1:0]  du;
    grad_t [LANES-1:0]  dv;
    logic [TAG_W-1:0]   tag;
    longint             cycle;
  } expect_t;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   flush;
  logic                   in_valid;
  grad_t      [LANES-1:0] in_du;
  grad_t      [LANES-1:0] in_dv;
  logic       [TAG_W-1:0] in_tag;
  logic                   out_valid;
  mag_t       [LANES-1:0] out_mag;
  angle_t     [LANES-1:0] out_angle;
  logic       [TAG_W-1:0] out_tag;

  grad_case_t             cases       [$];
  expect_t                expected    [$];
  longint                 cycle = 0;
  int                     passed = 0;
  int                     failed = 0;
  int                     dropped = 0;
  int                     flushed = 0;
  int                     gap_percent;

  always #5 clk = ~clk;

  skr_cordic_vector #(
      .LANES(LANES),
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_valid(in_valid),
      .i_du   (in_du),
      .i_dv   (in_dv),
      .i_tag  (in_tag),
      .o_valid(out_valid),
      .o_mag  (out_mag),
      .o_angle(out_angle),
      .o_tag  (out_tag)
  );

  // DIRECTED CASES
  function automatic void add_case(int du, int dv);
    grad_case_t entry;
    entry.du = du;
    entry.dv = dv;
    cases.push_back(entry);
  endfunction

  function automatic void add_directed();
    int sizes[] = '{1, 2, 3, 7, 8, 255, 1000, 65535, 262143, 262144, GRAD_MAX - 1, GRAD_MAX};
    for (int du = -4; du <= 4; du++) begin
      for (int dv = -4; dv <= 4; dv++) add_case(du, dv);
    end
    foreach (sizes[index]) begin
      automatic int size = sizes[index];
      // axes, diagonals and their neighbours
      add_case(size, 0);
      add_case(-size, 0);
      add_case(0, size);
      add_case(0, -size);
      for (int sign_u = -1; sign_u <= 1; sign_u += 2) begin
        for (int sign_v = -1; sign_v <= 1; sign_v += 2) begin
          add_case(sign_u * size, sign_v * size);
          add_case(sign_u * size, sign_v * (size - 1));
          add_case(sign_u * (size - 1), sign_v * size);
        end
      end
      // near the wrap at 0 and at pi
      add_case(size, -1);
      add_case(size, 1);
      add_case(-size, -1);
      add_case(-size, 1);
      add_case(1, size);
      add_case(-1, size);
      add_case(1, -size);
      add_case(-1, -size);
    end
    // largest magnitudes
    add_case(GRAD_MIN, 0);
    add_case(0, GRAD_MIN);
    add_case(GRAD_MIN, GRAD_MIN);
    add_case(GRAD_MIN, GRAD_MAX);
    add_case(GRAD_MAX, GRAD_MIN);
    add_case(GRAD_MAX, GRAD_MAX);
    add_case(GRAD_MIN, -1);
    add_case(GRAD_MIN, 1);
  endfunction

  function automatic int random_grad();
    int bits = $urandom_range(GRAD_W, 1);
    int value = int'($urandom_range((1 << (bits - 1)) - 1, 0));
    if ($urandom_range(1, 0) == 1) value = -value - int'($urandom_range(1, 0));
    return value;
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
        for (int lane = 0; lane < LANES; lane++) begin
          in_du[lane] <= grad_t'($urandom());
          in_dv[lane] <= grad_t'($urandom());
        end
      end else begin
        in_valid <= 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          automatic grad_case_t entry = cases[(next+lane)%total];
          in_du[lane] <= grad_t'(entry.du);
          in_dv[lane] <= grad_t'(entry.dv);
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
        $display("tb_skr_cordic_vector: output without input at cycle %0d", cycle);
      end else begin
        automatic expect_t entry = expected.pop_front();
        if (cycle - entry.cycle != longint'(CORDIC_LATENCY) || out_tag != entry.tag) begin
          failed++;
          $display("tb_skr_cordic_vector: latency %0d or tag %0h, expected %0d and %0h",
                   cycle - entry.cycle, out_tag, CORDIC_LATENCY, entry.tag);
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_mag[lane] === entry.mag[lane] && out_angle[lane] === entry.angle[lane]) begin
            passed++;
          end else begin
            failed++;
            if (failed <= 20) begin
              $display(
                  "tb_skr_cordic_vector: (%0d, %0d) gave M %0d angle %0d, model M %0d angle %0d",
                  entry.du[lane], entry.dv[lane], out_mag[lane], out_angle[lane], entry.mag[lane],
                  entry.angle[lane]);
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
        int magnitude;
        int angle;
        skr_model_cordic_vector(int'(in_du[lane]), int'(in_dv[lane]), magnitude, angle);
        entry.mag[lane]   = mag_t'(magnitude);
        entry.angle[lane] = angle_t'(angle);
        if (magnitude < 0 || magnitude >= (1 << MAG_W)
            || angle < 0 || angle >= (1 << ANGLE_W)) begin
          failed++;
          $display("tb_skr_cordic_vector: model result (%0d, %0d) outside the output widths",
                   magnitude, angle);
        end
      end
      entry.du    = in_du;
      entry.dv    = in_dv;
      entry.tag   = in_tag;
      entry.cycle = cycle;
      expected.push_back(entry);
    end
  end

  initial begin
    int seed;
    int random_ops;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", random_ops)) random_ops = 200000;
    void'($urandom(seed));
    add_directed();
    for (int index = 0; index < random_ops; index++) begin
      if (index % 2 == 0) add_case(int'(grad_t'($urandom())), int'(grad_t'($urandom())));
      else add_case(random_grad(), random_grad());
    end

    rst_n       = 1'b0;
    flush       = 1'b0;
    in_valid    = 1'b0;
    in_du       = '0;
    in_dv       = '0;
    in_tag      = '0;
    gap_percent = 25;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    drive();
    repeat (CORDIC_LATENCY + 8) @(posedge clk);

    if (expected.size() != 0) begin
      failed += expected.size() * LANES;
      $display("tb_skr_cordic_vector: %0d operations never left the pipeline", expected.size());
    end
    $display("tb_skr_cordic_vector: %0d cases, %0d dropped by the reset and the flush",
             cases.size(), dropped);
    $display("tb_skr_cordic_vector: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed + dropped < cases.size() || dropped == flushed || flushed == 0)
      $fatal(1, "tb_skr_cordic_vector: FAIL");
    $display("tb_skr_cordic_vector: PASS");
    $finish;
  end

endmodule
