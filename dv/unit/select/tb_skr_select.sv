// Keypoint selector with and without the budget, its control, the keypoint queue and the candidate rows, each against its own reference.
module tb_skr_select;

  localparam longint TIMEOUT_CLOCKS = 20_000_000;

  logic clk;
  logic rst_n;
  logic done_on;
  logic done_off;
  logic done_ctrl;
  logic done_queue;
  logic done_rows;
  int   passed_on;
  int   failed_on;
  int   passed_off;
  int   failed_off;
  int   passed_ctrl;
  int   failed_ctrl;
  int   passed_queue;
  int   failed_queue;
  int   passed_rows;
  int   failed_rows;
  logic done;
  int   passed;
  int   failed;

  tb_skr_select_bench #(
      .BUDGET_EN(1'b1),
      .NAME     ("budget build")
  ) u_budget (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done_on),
      .o_passed(passed_on),
      .o_failed(failed_on)
  );

  tb_skr_select_bench #(
      .BUDGET_EN(1'b0),
      .NAME     ("cap-only build")
  ) u_cap (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done_off),
      .o_passed(passed_off),
      .o_failed(failed_off)
  );

  tb_skr_select_ctrl_bench u_ctrl (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done_ctrl),
      .o_passed(passed_ctrl),
      .o_failed(failed_ctrl)
  );

  tb_skr_kp_queue_bench u_queue (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done_queue),
      .o_passed(passed_queue),
      .o_failed(failed_queue)
  );

  tb_skr_cand_rows_bench u_rows (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done_rows),
      .o_passed(passed_rows),
      .o_failed(failed_rows)
  );

  assign done   = done_on && done_off && done_ctrl && done_queue && done_rows;
  assign passed = passed_on + passed_off + passed_ctrl + passed_queue + passed_rows;
  assign failed = failed_on + failed_off + failed_ctrl + failed_queue + failed_rows;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    longint clocks;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    clocks = 0;
    while (!done && clocks < TIMEOUT_CLOCKS) begin
      @(posedge clk);
      clocks++;
    end
    if (!done) begin
      $display("tb_skr_select: timeout after %0d clocks", clocks);
      $display("tb_skr_select: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_skr_select: timeout");
    end
    $display("tb_skr_select: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_skr_select: failures");
    $finish;
  end

endmodule
