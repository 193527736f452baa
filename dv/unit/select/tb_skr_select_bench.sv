// One build of the keypoint selector against a reference of the selection rule, with random streams and stalls.
module tb_skr_select_bench #(
    parameter bit    BUDGET_EN = 1'b1,
    parameter string NAME      = "budget1"
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_passed,
    output int   o_failed
);

  import skr_pkg::*;
  import skr_select_pkg::*;

  localparam int WATCHDOG_CLOCKS = 200000;
  localparam int MAX_REPORTS = 20;
  localparam int ROUNDS = 4;
  localparam int TRAFFIC_MODES = 5;

  // SIGNALS
  logic      [3:0] budget;
  logic            acc_valid;
  logic            acc_ready;
  keypoint_t       acc;
  row_t            rows_done;
  logic            stripe_end;
  logic            flush;
  logic            kept_valid;
  logic            kept_ready;
  keypoint_t       kept;
  logic            drop_tile_cap;
  logic            drop_budget;
  tile_row_t       oldest_row;
  logic            idle;

  skr_select_core #(
      .BUDGET_EN(BUDGET_EN)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_budget       (budget),
      .i_acc_valid    (acc_valid),
      .o_acc_ready    (acc_ready),
      .i_acc          (acc),
      .i_rows_done    (rows_done),
      .i_stripe_end   (stripe_end),
      .o_kept_valid   (kept_valid),
      .i_kept_ready   (kept_ready),
      .o_kept         (kept),
      .o_drop_tile_cap(drop_tile_cap),
      .o_drop_budget  (drop_budget),
      .o_oldest_row   (oldest_row),
      .o_idle         (idle)
  );

  // TYPES
  // The stream of a case: keypoints in detection order, each stripe closed by a stripe end.
  typedef struct {
    bit        is_kp;
    keypoint_t kp;
    int        last_row;  // of the stripe, on a stripe end
  } item_t;

  typedef struct {
    int y;
    int x;
  } pos_t;

  // STATE
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  item_t items[$];
  keypoint_t expected[$];
  int expected_tile_cap = 0;
  int expected_budget = 0;
  int seen_tile_cap = 0;
  int seen_budget = 0;
  int seen_kept = 0;
  int case_id = 0;
  longint taken_at[int];  // clock of each keypoint's input handshake, by id
  longint latency_min = 0;
  longint latency_max = 0;
  int last_out_row = -1;  // tile row of the last kept keypoint since the selector was idle
  int oldest_checks = 0;
  int cuts = 0;
  int busy_cuts = 0;

  // Traffic of the running case, in percent
  int gap_percent = 20;
  int ready_percent = 100;
  int rows_percent = 100;  // chance per clock that i_rows_done catches up
  int same_clock_end_percent = 50;
  bit stripe_wait = 0;  // a new stripe waits for an idle selector, as in the engine
  bit stripe_done = 0;
  bit check_enable = 0;
  bit counts_clear = 0;

  function automatic void fail(string message);
    failed++;
    if (failed <= MAX_REPORTS) $error("tb_skr_select %s: %s", NAME, message);
  endfunction

  function automatic int strength(keypoint_t kp);
    int value;
    value = int'(signed'(kp.response));
    return (value < 0) ? -value : value;
  endfunction

  // REFERENCE
  // Keypoint i of a tile is kept when fewer than N keypoints of its tile beat
  // it. With the budget off the first TILE_CAP of each tile are kept.
  function automatic void select_stripe(input keypoint_t stripe[$], input int budget_value);
    bit kept_flag[];
    int tile_of  [];
    int n;
    n = stripe.size();
    kept_flag = new[n];
    tile_of = new[n];
    for (int i = 0; i < n; i++)
    tile_of[i] = (int'(stripe[i].y_det) / 32) * 4096 + int'(stripe[i].x_det) / 64;
    for (int i = 0; i < n; i++) begin
      int ahead;
      ahead = 0;
      for (int j = 0; j < n; j++) begin
        if (j == i || tile_of[j] != tile_of[i]) continue;
        if (budget_value == 0) begin
          if (j < i) ahead++;
        end else if ((strength(
                stripe[j]
            ) > strength(
                stripe[i]
            )) || ((strength(
                stripe[j]
            ) == strength(
                stripe[i]
            )) && (j < i))) begin
          ahead++;
        end
      end
      kept_flag[i] = (ahead < ((budget_value == 0) ? int'(TILE_CAP) : budget_value));
    end
    for (int i = 0; i < n; i++) begin
      if (kept_flag[i]) expected.push_back(stripe[i]);
      else if (budget_value == 0) expected_tile_cap++;
      else expected_budget++;
    end
  endfunction

  // STREAM GENERATION
  // A pass is cut into stripes. Most tiles are sparse, a few are dense, and
  // responses come from a narrow set (ties), from the full range, or rise
  // along a tile so that its strongest keypoints come last.
  function automatic keypoint_t random_kp(int octave, int x, int y, int id);
    keypoint_t kp;
    kp = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    kp.octave = 2'(octave);
    kp.x_det = dim_t'(x);
    kp.y_det = dim_t'(y);
    kp.x = 24'(id);
    return kp;
  endfunction

  function automatic int random_response(int mode);
    int magnitude;
    case (mode)
      0: magnitude = 100 * (1 + $urandom_range(0, 3));
      1: magnitude = $urandom_range(1, (1 << 23) - 1);
      default: magnitude = $urandom_range(64, 2000);
    endcase
    if ($urandom_range(0, 99) < 2) return -(1 << 23);
    return ($urandom_range(0, 1) != 0) ? -magnitude : magnitude;
  endfunction

  function automatic void build_pass(int octave, int budget_value);
    int width;
    int height;
    int stripe_w;
    int num_stripes;
    width = 64 * $urandom_range(1, 10) +
        (($urandom_range(0, 1) != 0) ? 16 * $urandom_range(0, 3) : 0);
    height = $urandom_range(8, 180);
    stripe_w = 64 * $urandom_range(1, 8);
    num_stripes = (width + stripe_w - 1) / stripe_w;
    for (int stripe = 0; stripe < num_stripes; stripe++) begin
      keypoint_t stripe_kps[$];
      pos_t positions[$];
      int x0;
      int x1;
      int response_mode;
      x0 = stripe * stripe_w;
      x1 = (x0 + stripe_w < width) ? x0 + stripe_w : width;
      response_mode = $urandom_range(0, 2);
      for (int tile_y = 0; tile_y < height; tile_y += 32) begin
        for (int tile_x = x0; tile_x < x1; tile_x += 64) begin
          int count;
          int kind;
          int first;
          kind  = $urandom_range(0, 99);
          count = (kind < 15) ? $urandom_range(30, 48) : (kind < 50) ? 0 : $urandom_range(1, 6);
          for (int k = 0; k < count; k++) begin
            pos_t pos;
            pos.y = tile_y + $urandom_range(0, 31);
            pos.x = tile_x + $urandom_range(0, 63);
            if (pos.y >= height) pos.y = height - 1;
            if (pos.x >= x1) pos.x = x1 - 1;
            positions.push_back(pos);
            if ($urandom_range(0, 9) == 0) positions.push_back(pos);  // another level
          end
        end
      end
      positions.sort() with (item.y * 8192 + item.x);
      foreach (positions[i]) begin
        keypoint_t kp;
        kp = random_kp(octave, positions[i].x, positions[i].y, (case_id << 16) + items.size() + i);
        kp.response = 24'(random_response(response_mode));
        stripe_kps.push_back(kp);
      end
      // strongest last in one dense tile of the stripe
      if (stripe_kps.size() > 0 && $urandom_range(0, 1) != 0) begin
        int pick;
        int tile;
        int rank;
        pick = $urandom_range(0, stripe_kps.size() - 1);
        tile = (int'(stripe_kps[pick].y_det) / 32) * 4096 + int'(stripe_kps[pick].x_det) / 64;
        rank = 0;
        foreach (stripe_kps[i]) begin
          if ((int'(stripe_kps[i].y_det) / 32) * 4096 + int'(stripe_kps[i].x_det) / 64 == tile) begin
            rank++;
            stripe_kps[i].response = 24'(((rank % 2) != 0) ? 1000 + 10 * rank : -(1000 + 10 * rank));
          end
        end
      end
      foreach (stripe_kps[i]) begin
        item_t item;
        item.is_kp = 1'b1;
        item.kp = stripe_kps[i];
        item.last_row = height - 1;
        items.push_back(item);
      end
      begin
        item_t item;
        item.is_kp = 1'b0;
        item.kp = '0;
        item.last_row = height - 1;
        items.push_back(item);
      end
      select_stripe(stripe_kps, budget_value);
    end
  endfunction

  // DRIVER
  // i_rows_done follows the rows whose keypoints have all been taken, with a
  // random lag, and refers to the next stripe from the clock of its stripe end.
  int truth;
  int index;

  function automatic int truth_from(int position);
    if (position >= items.size()) return -1;
    if (items[position].is_kp) return int'(items[position].kp.y_det) - 1;
    return items[position].last_row;
  endfunction

  task automatic drive_rows(bit end_now);
    if (end_now) rows_done = '1;
    else if ($urandom_range(0, 99) < rows_percent) rows_done = row_t'(truth);
  endtask

  task automatic drive_stream(input int stop_at);
    index = 0;
    truth = truth_from(0);
    stripe_done = 0;
    while (index < items.size() && index < stop_at) begin
      if (items[index].is_kp) begin
        bit taken;
        if (stripe_wait && stripe_done) begin
          acc_valid = 1'b0;
          while (!idle) begin
            drive_rows(1'b0);
            @(negedge i_clk);
          end
        end
        stripe_done = 0;
        while ($urandom_range(
            0, 99
        ) < gap_percent) begin
          acc_valid = 1'b0;
          drive_rows(1'b0);
          @(negedge i_clk);
        end
        acc_valid = 1'b1;
        acc = items[index].kp;
        do begin
          bit end_with;
          taken = acc_ready;
          end_with = taken && (index + 1 < items.size()) && !items[index+1].is_kp
              && ($urandom_range(0, 99) < same_clock_end_percent);
          if (taken) begin
            index++;
            truth = truth_from(index);
          end
          if (end_with) begin
            index++;
            truth = truth_from(index);
            stripe_done = 1;
          end
          stripe_end = end_with;
          drive_rows(end_with);
          @(negedge i_clk);
          stripe_end = 1'b0;
          if (taken) acc_valid = 1'b0;
        end while (!taken);
      end else begin
        acc_valid = 1'b0;
        while ($urandom_range(
            0, 99
        ) < gap_percent) begin
          drive_rows(1'b0);
          @(negedge i_clk);
        end
        index++;
        truth = truth_from(index);
        stripe_done = 1;
        stripe_end = 1'b1;
        drive_rows(1'b1);
        @(negedge i_clk);
        stripe_end = 1'b0;
      end
    end
    acc_valid = 1'b0;
  endtask

  // MONITOR
  always @(negedge i_clk) begin
    kept_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;

    // Oldest row: never past a kept keypoint still inside, never before one already out
    if (i_rst_n && check_enable && !counts_clear && stripe_wait && !idle) begin
      if (expected.size() != 0 && taken_at.exists(int'(expected[0].x))) begin
        oldest_checks++;
        if (int'(oldest_row) > int'(expected[0].y_det) / 32) begin
          fail($sformatf(
               "case %0d: oldest row %0d past keypoint id %0h of row %0d",
               case_id,
               oldest_row,
               expected[0].x,
               int'(expected[0].y_det) / 32
               ));
        end
      end
      if (last_out_row >= 0 && int'(oldest_row) < last_out_row) begin
        fail($sformatf(
             "case %0d: oldest row %0d before row %0d already handed out",
             case_id,
             oldest_row,
             last_out_row
             ));
      end
    end
    if (idle) last_out_row = -1;
    else if (kept_valid && kept_ready) last_out_row = int'(kept.y_det) / 32;

    if (acc_valid && acc_ready) taken_at[int'(acc.x)] = cycle;
    if (counts_clear) begin
      seen_tile_cap <= 0;
      seen_budget <= 0;
      seen_kept <= 0;
      latency_min = 0;
      latency_max = 0;
    end else if (i_rst_n && check_enable) begin
      if (drop_tile_cap) seen_tile_cap <= seen_tile_cap + 1;
      if (drop_budget) seen_budget <= seen_budget + 1;
      if (kept_valid && kept_ready) begin
        seen_kept <= seen_kept + 1;
        if (expected.size() == 0) begin
          fail($sformatf("case %0d: unexpected keypoint id %0h", case_id, kept.x));
        end else begin
          if (kept !== expected[0]) begin
            fail($sformatf(
                 "case %0d: kept keypoint id %0h (y %0d x %0d), expected id %0h (y %0d x %0d)",
                 case_id,
                 kept.x,
                 kept.y_det,
                 kept.x_det,
                 expected[0].x,
                 expected[0].y_det,
                 expected[0].x_det
                 ));
          end else begin
            passed++;
          end
          if (taken_at.exists(int'(kept.x))) begin
            longint latency;
            latency = cycle - taken_at[int'(kept.x)];
            if (latency_min == 0 || latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
          end
          void'(expected.pop_front());
        end
      end
    end
  end

  // CASES
  task automatic start_case(input int budget_value, input int traffic, output int num_kps);
    int octaves;
    case_id++;
    items.delete();
    expected.delete();
    taken_at.delete();
    expected_tile_cap = 0;
    expected_budget   = 0;
    case (traffic)
      0: begin
        gap_percent   = 0;
        ready_percent = 100;
        rows_percent  = 100;
      end
      1: begin
        gap_percent   = 30;
        ready_percent = 60;
        rows_percent  = 20;
      end
      2: begin
        gap_percent   = 5;
        ready_percent = 15;
        rows_percent  = 3;
      end
      3: begin
        gap_percent   = 60;
        ready_percent = 90;
        rows_percent  = 50;
      end
      default: begin
        gap_percent   = 0;
        ready_percent = 50;
        rows_percent  = 1;
      end
    endcase
    same_clock_end_percent = (traffic == 4) ? 100 : $urandom_range(0, 100);
    stripe_wait = ($urandom_range(0, 1) != 0);
    octaves = $urandom_range(1, 4);
    for (int octave = 0; octave < octaves; octave++) begin
      build_pass(octave, (BUDGET_EN != 0) ? budget_value : 0);
    end

    num_kps = 0;
    foreach (items[i]) num_kps += int'(items[i].is_kp);

    // The budget changes only while the selector is idle.
    @(negedge i_clk);
    budget = 4'(budget_value);
    repeat (2) @(negedge i_clk);
    counts_clear = 1'b1;
    @(negedge i_clk);
    counts_clear = 1'b0;
  endtask

  task automatic run_case(int budget_value, int traffic);
    longint start;
    int num_kps;
    start_case(budget_value, traffic, num_kps);
    start = cycle;
    fork
      drive_stream(items.size());
      begin
        while (expected.size() != 0 || !idle || index < items.size()) begin
          @(negedge i_clk);
          if (cycle - start > WATCHDOG_CLOCKS) begin
            fail($sformatf(
                 "case %0d: timeout with %0d keypoints expected and %0d items left",
                 case_id,
                 expected.size(),
                 items.size() - index
                 ));
            break;
          end
        end
      end
    join
    repeat (4) @(negedge i_clk);
    if (expected.size() != 0) begin
      fail($sformatf("case %0d: %0d kept keypoints missing", case_id, expected.size()));
      expected.delete();
    end
    if (seen_tile_cap != expected_tile_cap) begin
      fail($sformatf(
           "case %0d: %0d tile-cap drops, expected %0d", case_id, seen_tile_cap, expected_tile_cap
           ));
    end else begin
      passed++;
    end
    if (seen_budget != expected_budget) begin
      fail($sformatf(
           "case %0d: %0d budget drops, expected %0d", case_id, seen_budget, expected_budget));
    end else begin
      passed++;
    end
    if (!idle) fail($sformatf("case %0d: not idle at the end", case_id));
    $display(
        "tb_skr_select %s: case %0d budget %0d traffic %0d%s: %0d in, %0d kept, %0d cap drops, %0d budget drops, %0d clocks, latency %0d to %0d",
        NAME, case_id, budget_value, traffic, stripe_wait ? " one stripe at a time" : "", num_kps,
        seen_kept, seen_tile_cap, seen_budget, cycle - start, latency_min, latency_max);
  endtask

  // FLUSH IN MID-STREAM
  // A case is cut by a flush, with the next keypoint at the input. Kept keypoints
  // that leave before it must match the reference, and the selector must be idle
  // in the clock after it. The row control is flushed as well, so no row is done
  // after it. The next case then checks a whole stream again.
  task automatic cut_case(int budget_value, int traffic);
    int num_kps;
    bit busy;
    start_case(budget_value, traffic, num_kps);
    drive_stream($urandom_range(items.size() / 4, items.size() * 3 / 4));
    busy  = !idle;
    flush = 1'b1;
    if (index < items.size() && items[index].is_kp) begin
      acc_valid = 1'b1;
      acc = items[index].kp;
    end
    @(negedge i_clk);
    flush = 1'b0;
    acc_valid = 1'b0;
    rows_done = '1;
    if (!idle || kept_valid) fail($sformatf("case %0d: not idle after the flush", case_id));
    cuts++;
    if (busy) busy_cuts++;
    expected.delete();
  endtask

  initial begin
    int budgets[5] = '{4, 1, 0, 8, 15};  // a budget first, so that held rows need their reset
    int seed;
    o_done = 1'b0;
    budget = '0;
    acc_valid = 1'b0;
    acc = '0;
    rows_done = '1;
    stripe_end = 1'b0;
    flush = 1'b0;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed + (BUDGET_EN ? 0 : 7919)));
    wait (i_rst_n === 1'b1);
    @(negedge i_clk);
    check_enable = 1'b1;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int traffic = 0; traffic < TRAFFIC_MODES; traffic++) begin
        cut_case(budgets[(round+traffic)%5], traffic);
        foreach (budgets[b]) run_case(budgets[b], traffic);
      end
    end
    if (oldest_checks == 0) fail("the oldest row was never checked");
    $display("tb_skr_select %s: oldest row checked in %0d clocks", NAME, oldest_checks);
    $display("tb_skr_select %s: %0d flushes, %0d with keypoints inside", NAME, cuts, busy_cuts);
    if (busy_cuts == 0) fail("no flush met keypoints inside");
    o_done = 1'b1;
  end

  assign o_passed = passed;
  assign o_failed = failed;

endmodule
