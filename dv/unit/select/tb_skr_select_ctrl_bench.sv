// Selector control against a reference of its row, stripe and reserve rules, with flushes in mid-traffic.
module tb_skr_select_ctrl_bench (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_passed,
    output int   o_failed
);

  import skr_pkg::*;

  localparam string BENCH = "tb_skr_select_ctrl";

  `include "tb_skr_bench.svh"

  localparam int DETECT_LAG = 8;
  localparam int TILE_ROW_W = DIM_W - $clog2(TILE_H);
  localparam int CASES = 24;
  localparam int CASE_CLOCKS = 3000;

  // SIGNALS
  logic                        flush;
  dim_t                        frame_h;
  row_count_t                  newest_row;
  logic                        acc_valid;
  row_count_t                  acc_first_row;
  dim_t                        acc_y;
  logic                        acc_allow;
  logic                        acc_take;
  logic                        oldest_valid;
  row_count_t                  oldest_first_row;
  logic                        oldest_y_valid;
  dim_t                        oldest_y;
  logic                        select_idle;
  logic       [TILE_ROW_W-1:0] oldest_row;
  row_t                        rows_done;
  logic                        stripe_end;
  row_count_t                  first_row;
  logic                        reserve_valid;
  row_count_t                  reserve;

  skr_select_ctrl #(
      .ROW_COUNT_W(ROW_COUNT_W),
      .REACH      (REACH),
      .DETECT_LAG (DETECT_LAG)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (flush),
      .i_frame_h         (frame_h),
      .i_newest_row      (newest_row),
      .i_acc_valid       (acc_valid),
      .i_acc_first_row   (acc_first_row),
      .i_acc_y           (acc_y),
      .o_acc_allow       (acc_allow),
      .i_acc_take        (acc_take),
      .i_oldest_valid    (oldest_valid),
      .i_oldest_first_row(oldest_first_row),
      .i_oldest_y_valid  (oldest_y_valid),
      .i_oldest_y        (oldest_y),
      .i_select_idle     (select_idle),
      .i_oldest_row      (oldest_row),
      .o_rows_done       (rows_done),
      .o_stripe_end      (stripe_end),
      .o_first_row       (first_row),
      .o_reserve_valid   (reserve_valid),
      .o_reserve         (reserve)
  );

  // STATE
  row_count_t ref_base = '0;  // stripe of the keypoints inside
  bit ref_open = 0;  // a keypoint of that stripe was taken and its stripe end not given
  row_count_t reset_first_row;
  row_count_t newest_seen;  // the stored row that the unit took at the last edge
  dim_t frame_h_seen;
  row_count_t next_base;  // stripe after the one inside
  int takes = 0;
  int stripe_ends = 0;
  int flushes = 0;
  int open_flushes = 0;
  bit running = 0;

  // REFERENCE
  // Rows are counted from the stripe base B of the keypoints inside. Every row up
  // to the stored rows less DETECT_LAG has been through the detector, and the
  // whole stripe once its last row is stored. A row is done when it has been
  // detected and lies above the oldest unresolved candidate of the stripe.
  function automatic int stored_rows();
    return int'(signed'(row_count_t'(newest_seen - ref_base)));
  endfunction

  function automatic bit oldest_here();
    return oldest_valid && (oldest_first_row == ref_base);
  endfunction

  function automatic int want_rows_done();
    int last;
    int detected;
    int resolved;
    last = int'(frame_h_seen) - 1;
    detected = (stored_rows() >= last) ? last : stored_rows() - DETECT_LAG;
    if (detected < -1) detected = -1;
    resolved = (oldest_here() && oldest_y_valid) ? int'(oldest_y) - 1 : last;
    if (acc_valid && (acc_first_row == ref_base)) resolved = int'(acc_y) - 1;
    return (resolved < detected) ? resolved : detected;
  endfunction

  function automatic bit want_stripe_end();
    return ref_open && (stored_rows() >= int'(frame_h_seen) - 1) && !oldest_here()
        && !(acc_valid && (acc_first_row == ref_base));
  endfunction

  function automatic bit want_allow();
    return ref_open ? (acc_first_row == ref_base) : select_idle;
  endfunction

  function automatic row_count_t want_reserve();
    int low;
    low = int'(oldest_row) * int'(TILE_H) - REACH;
    if (low < 0) low = 0;
    return ref_base + row_count_t'(low);
  endfunction

  // DRIVER
  // Inputs are drawn at the falling edge from the stripe inside and the next
  // one. A keypoint is taken only where the selector could take it: allowed,
  // no stripe end in the clock, and below every row already done.
  function automatic row_count_t pick_base();
    return ($urandom_range(0, 3) == 0) ? next_base : ref_base;
  endfunction

  function automatic void drive_inputs();
    next_base = ref_base + row_count_t'((int'(frame_h) + 31) / 32 * 32);
    if ($urandom_range(0, 99) < 40) newest_row = newest_row + row_count_t'($urandom_range(0, 3));
    oldest_valid = ($urandom_range(0, 99) < 60);
    oldest_first_row = pick_base();
    oldest_y_valid = ($urandom_range(0, 99) < 70);
    oldest_y = dim_t'($urandom_range(0, int'(frame_h) - 1));
    select_idle = ($urandom_range(0, 99) < 30);
    oldest_row = TILE_ROW_W'($urandom_range(0, (int'(frame_h) - 1) / int'(TILE_H)));
    acc_valid = ($urandom_range(0, 99) < 50);
    acc_first_row = pick_base();
    acc_y = dim_t'($urandom_range(0, int'(frame_h) - 1));
    acc_take = acc_valid && want_allow() && !want_stripe_end()
        && (select_idle || ((int'(acc_y) > want_rows_done())
        && (int'(oldest_row) <= int'(acc_y) / int'(TILE_H))))
        && ($urandom_range(0, 99) < 80);
  endfunction

  // MONITOR
  always @(posedge i_clk) begin
    if (i_rst_n && running) begin
      check_flushed(first_row !== reset_first_row || stripe_end || acc_allow !== select_idle);

      if (acc_allow !== want_allow()) begin
        fail($sformatf("case %0d: allow %b, expected %b", case_id, acc_allow, want_allow()));
      end else if (int'(rows_done) != want_rows_done()) begin
        fail($sformatf("case %0d: rows done %0d, expected %0d", case_id, rows_done, want_rows_done()
             ));
      end else if (stripe_end !== want_stripe_end()) begin
        fail($sformatf(
             "case %0d: stripe end %b, expected %b", case_id, stripe_end, want_stripe_end()));
      end else if (first_row !== ref_base) begin
        fail($sformatf("case %0d: stripe base %0d, expected %0d", case_id, first_row, ref_base));
      end else if (reserve_valid !== !select_idle) begin
        fail($sformatf(
             "case %0d: reserve valid %b with the selector idle %b",
             case_id,
             reserve_valid,
             select_idle
             ));
      end else if (reserve_valid && reserve !== want_reserve()) begin
        fail($sformatf("case %0d: reserve %0d, expected %0d", case_id, reserve, want_reserve()));
      end else begin
        passed++;
      end

      if (stripe_end) stripe_ends++;
      if (acc_take) takes++;
      if (flush) begin
        ref_base = reset_first_row;
        ref_open = 0;
        check_after_flush = 1;
      end else if (acc_take) begin
        ref_base = acc_first_row;
        ref_open = 1;
      end else if (want_stripe_end()) begin
        ref_open = 0;
      end
      newest_seen  = newest_row;
      frame_h_seen = frame_h;
    end
  end

  // CASES
  // A case runs on a stripe base and moves to the next one at each stripe end.
  // Every other case ends with a flush in a random clock, after which the
  // engine restarts from stored row 0.
  task automatic run_case(bit cut);
    int flush_at;
    case_id++;
    @(negedge i_clk);
    frame_h  = dim_t'(8 * $urandom_range(8, 60));
    flush_at = cut ? $urandom_range(CASE_CLOCKS / 4, CASE_CLOCKS - 1) : CASE_CLOCKS;
    for (int clock = 0; clock < CASE_CLOCKS; clock++) begin
      drive_inputs();
      flush = (clock == flush_at);
      if (flush) begin
        flushes++;
        if (ref_open) open_flushes++;
      end
      @(negedge i_clk);
      flush = 1'b0;
      if (clock == flush_at) newest_row = '1;
    end

    // The next case starts a clock later, and a take held over into that
    // clock would meet a stripe end that the driver never checked.
    acc_valid = 1'b0;
    acc_take  = 1'b0;
  endtask

  initial begin
    o_done = 1'b0;
    flush = 1'b0;
    frame_h = dim_t'(64);
    newest_row = '1;
    acc_valid = 1'b0;
    acc_first_row = '0;
    acc_y = '0;
    acc_take = 1'b0;
    oldest_valid = 1'b0;
    oldest_first_row = '0;
    oldest_y_valid = 1'b0;
    oldest_y = '0;
    select_idle = 1'b1;
    oldest_row = '0;
    next_base = '0;
    wait_reset();
    reset_first_row = first_row;
    newest_seen = newest_row;
    frame_h_seen = frame_h;
    ref_base = reset_first_row;
    running = 1;
    for (int index = 0; index < CASES; index++) run_case(index % 2 == 1);
    running = 0;
    $display(
        "tb_skr_select_ctrl: %0d keypoints taken, %0d stripe ends, %0d flushes, %0d with a stripe open",
        takes, stripe_ends, flushes, open_flushes);
    if (open_flushes == 0) fail("no flush met an open stripe");
    if (stripe_ends == 0) fail("no stripe end");
    o_done = 1'b1;
  end

endmodule
