// Keypoint queue against a reference of its tile cap and release rule, with flushes in mid-traffic.
module tb_skr_kp_queue_bench (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_passed,
    output int   o_failed
);

  import skr_pkg::*;

  localparam string BENCH = "tb_skr_kp_queue";

  `include "tb_skr_bench.svh"

  localparam int DEPTH = 512;
  localparam int DETECT_LAG = 8;  // stored rows between a keypoint's row and its arrival
  localparam int HOLD_SLACK = 11;  // the window stores at most this far past the head's need
  localparam int ROUNDS = 3;
  localparam int TRAFFIC_MODES = 4;
  localparam int WATCHDOG_CLOCKS = 100000;

  // SIGNALS
  logic       flush;
  dim_t       frame_h;
  logic       cap_en;
  logic       push_valid;
  logic       push_ready;
  keypoint_t  push_kp;
  row_count_t push_first_row;
  logic       drop_tile_cap;
  row_count_t newest_row;
  logic       ori_idle;
  logic       kp_valid;
  logic       kp_ready;
  keypoint_t  kp;
  row_count_t ori_first_row;
  logic       reserve_valid;
  row_count_t reserve;
  logic       idle;

  skr_kp_queue #(
      .ROW_COUNT_W(ROW_COUNT_W),
      .DEPTH      (DEPTH),
      .REACH      (REACH)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .i_frame_h       (frame_h),
      .i_cap_en        (cap_en),
      .i_push_valid    (push_valid),
      .o_push_ready    (push_ready),
      .i_push_kp       (push_kp),
      .i_push_first_row(push_first_row),
      .o_drop_tile_cap (drop_tile_cap),
      .i_newest_row    (newest_row),
      .i_ori_idle      (ori_idle),
      .o_kp_valid      (kp_valid),
      .i_kp_ready      (kp_ready),
      .o_kp            (kp),
      .o_ori_first_row (ori_first_row),
      .o_reserve_valid (reserve_valid),
      .o_reserve       (reserve),
      .o_idle          (idle)
  );

  // TYPES
  typedef struct {
    keypoint_t  kp;
    row_count_t first_row;
  } entry_t;

  // STATE
  longint cycle = 0;
  entry_t stream[$];  // keypoints of the case in arrival order
  int next_push = 0;
  entry_t queued[$];  // reference queue
  entry_t pend;  // the push register
  bit pend_valid = 0;
  entry_t out_entry;  // the output register
  bit out_valid = 0;
  row_count_t ori_base = '0;  // stripe base of the last keypoint released
  bit drop_due = 0;  // the drop pulse of the last clock's push
  int tile_count[string];  // kept keypoints of each tile, by stripe base and tile
  longint held_until[$];  // orientation unit model, one entry a keypoint inside
  row_count_t held_base = '0;
  row_count_t reset_ori_first_row;
  int expected_drops = 0;
  int seen_drops = 0;
  int expected_pops = 0;
  int seen_pops = 0;
  int flushes = 0;
  int busy_flushes = 0;
  int cap_restarts = 0;

  // Traffic of the running case and of the four modes, in percent (push, ready, advance)
  localparam int TRAFFIC[4][3] = '{'{100, 100, 100}, '{60, 30, 50}, '{90, 5, 90}, '{30, 80, 10}};
  int push_percent = 100;
  int ready_percent = 100;
  int advance_percent = 100;

  // REFERENCE
  // A keypoint detected at row y of a stripe with base B may leave once the
  // window holds row B + min(y + 34, H - 1), and a keypoint of another stripe
  // waits until the orientation unit is empty.
  function automatic row_count_t ready_row(entry_t entry);
    int need;
    need = int'(entry.kp.y_det) + REACH;
    if (need > int'(frame_h) - 1) need = int'(frame_h) - 1;
    return entry.first_row + row_count_t'(need);
  endfunction

  function automatic bit row_reached(row_count_t row);
    row_count_t gap;
    gap = newest_row - row;
    return !gap[ROW_COUNT_W-1];
  endfunction

  // The head moves into the output register while the register is empty or taken,
  // and a keypoint of another stripe only into an empty register.
  function automatic bit head_loads(bit pop);
    if (queued.size() == 0) return 0;
    if (!row_reached(ready_row(queued[0]))) return 0;
    if (out_valid) return pop && (out_entry.first_row == queued[0].first_row);
    return ori_idle || (ori_base == queued[0].first_row);
  endfunction

  function automatic entry_t oldest_entry();
    return out_valid ? out_entry : (queued.size() != 0) ? queued[0] : pend;
  endfunction

  function automatic bit holds_any();
    return out_valid || (queued.size() != 0) || pend_valid;
  endfunction

  function automatic string tile_key(entry_t entry);
    return $sformatf(
        "%0d/%0d/%0d",
        entry.first_row,
        int'(entry.kp.y_det) / int'(TILE_H),
        int'(entry.kp.x_det) / int'(TILE_W)
    );
  endfunction

  function automatic bit keeps(entry_t entry);
    if (!cap_en) return 1;
    if (!tile_count.exists(tile_key(entry))) return 1;
    return tile_count[tile_key(entry)] < int'(TILE_CAP);
  endfunction

  // STREAM GENERATION
  // Stripes of random width in detection order, with bases on multiples of 32
  // from the first free stored row. With the cap off the selector has already
  // kept at most 15 keypoints a tile. A dense first tile row lets a flush show
  // whether the tile counts survive it.
  function automatic void build_case(row_count_t first_base, bit dense_first_row);
    int num_stripes;
    row_count_t base;
    stream.delete();
    base = first_base;
    num_stripes = $urandom_range(1, 3);
    for (int stripe = 0; stripe < num_stripes; stripe++) begin
      int x0;
      int x1;
      entry_t stripe_kps[$];
      x0 = 64 * $urandom_range(0, 50);
      x1 = x0 + 64 * $urandom_range(1, 8);
      for (int tile_y = 0; tile_y < int'(frame_h); tile_y += 32) begin
        for (int tile_x = x0; tile_x < x1; tile_x += 64) begin
          int count;
          int kind;
          kind = $urandom_range(0, 99);
          if (dense_first_row && stripe == 0 && tile_y == 0) kind = 0;
          count = (kind < 20) ? $urandom_range(14, 24) : (kind < 50) ? 0 : $urandom_range(1, 5);
          if (!cap_en && count > 15) count = 15;
          for (int k = 0; k < count; k++) begin
            entry_t entry;
            int y;
            y = tile_y + $urandom_range(0, 31);
            if (y > int'(frame_h) - 6) y = int'(frame_h) - 6;
            if (y < 5) y = 5;
            entry.kp = {
              $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
            };
            entry.kp.x_det = dim_t'(tile_x + $urandom_range(0, 63));
            entry.kp.y_det = dim_t'(y);
            entry.kp.x = 24'((case_id << 12) + stream.size() + stripe_kps.size());
            entry.first_row = base;
            stripe_kps.push_back(entry);
          end
        end
      end
      stripe_kps.sort() with (int'(item.kp.y_det) * 8192 + int'(item.kp.x_det));
      foreach (stripe_kps[i]) stream.push_back(stripe_kps[i]);
      base = base + row_count_t'((int'(frame_h) + 31) / 32 * 32);
    end
  endfunction

  // DRIVER
  // Inputs change at the falling edge. A keypoint is offered once the window
  // holds DETECT_LAG rows past it, and the window moves on only while it would
  // not overwrite rows the queue head still needs, as the retention freeze ensures.
  function automatic void drive_inputs();
    bit may_advance;
    may_advance = !holds_any() ||
        (signed'(row_count_t'(newest_row - ready_row(oldest_entry()))) < HOLD_SLACK);
    if (may_advance && ($urandom_range(0, 99) < advance_percent)) begin
      newest_row = newest_row + row_count_t'($urandom_range(1, 2));
    end
    push_valid = 1'b0;
    if (next_push < stream.size()) begin
      entry_t entry;
      entry = stream[next_push];
      if (row_reached(
              entry.first_row + row_count_t'(int'(entry.kp.y_det) + DETECT_LAG)
          ) && ($urandom_range(
              0, 99
          ) < push_percent)) begin
        push_valid = 1'b1;
        push_kp = entry.kp;
        push_first_row = entry.first_row;
      end
    end
    kp_ready = ($urandom_range(0, 99) < ready_percent);
    ori_idle = (held_until.size() == 0);
  endfunction

  // MONITOR
  // Outputs are compared with the reference before each edge, and the
  // reference then takes the edge's push, pop and flush.
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (i_rst_n && o_done === 1'b0 && push_valid !== 1'bx) begin
      bit pop;
      bit load;
      entry_t entry;

      check_flushed(!idle || kp_valid || reserve_valid || ori_first_row !== reset_ori_first_row);

      if (kp_valid !== out_valid) begin
        fail($sformatf(
             "case %0d: o_kp_valid %b, expected %b with %0d queued, newest row %0d",
             case_id,
             kp_valid,
             out_valid,
             queued.size(),
             newest_row
             ));
      end
      if (idle !== !holds_any()) begin
        fail($sformatf("case %0d: o_idle %b with %0d queued", case_id, idle, queued.size()));
      end
      if (reserve_valid !== holds_any()) begin
        fail($sformatf(
             "case %0d: o_reserve_valid %b with %0d queued", case_id, reserve_valid, queued.size()
             ));
      end else if (holds_any()) begin
        int low;
        low = int'(oldest_entry().kp.y_det) - REACH;
        if (low < 0) low = 0;
        if (reserve !== oldest_entry().first_row + row_count_t'(low)) begin
          fail($sformatf(
               "case %0d: reserve %0d, expected %0d",
               case_id,
               reserve,
               oldest_entry().first_row + row_count_t'(low)
               ));
        end
      end
      if (drop_tile_cap !== drop_due) begin
        fail($sformatf("case %0d: drop pulse %b, expected %b", case_id, drop_tile_cap, drop_due));
      end
      if (held_until.size() != 0 && ori_first_row !== held_base) begin
        fail($sformatf(
             "case %0d: stripe base %0d in the orientation unit, expected %0d",
             case_id,
             ori_first_row,
             held_base
             ));
      end
      if (push_valid && !push_ready) fail($sformatf("case %0d: push refused", case_id));

      // pop, or a load of the output register
      pop  = kp_valid && kp_ready && out_valid;
      load = head_loads(pop);
      if (pop) begin
        if (kp !== out_entry.kp) begin
          fail($sformatf(
               "case %0d: keypoint id %0h released, expected id %0h", case_id, kp.x, out_entry.kp.x
               ));
        end else begin
          passed++;
        end
        held_base = out_entry.first_row;
        ori_base  = out_entry.first_row;
        out_valid = 0;
        held_until.push_back(cycle + longint'($urandom_range(1, 40)));
        seen_pops++;
      end
      if (load) begin
        out_entry = queued.pop_front();
        out_valid = 1;
      end
      if (pend_valid) queued.push_back(pend);
      pend_valid = 0;

      // push, whose drop pulse leaves a clock later
      drop_due   = 0;
      if (push_valid) begin
        entry.kp = push_kp;
        entry.first_row = push_first_row;
        if (!keeps(entry)) begin
          expected_drops++;
          drop_due = 1;
        end else begin
          if (!tile_count.exists(tile_key(entry))) tile_count[tile_key(entry)] = 0;
          tile_count[tile_key(entry)]++;
          pend = entry;
          pend_valid = 1;
          expected_pops++;
        end
        next_push++;
      end
      if (drop_tile_cap) seen_drops++;

      while (held_until.size() != 0 && held_until[0] <= cycle) void'(held_until.pop_front());

      // A flush empties the queue and the orientation unit in the same clock,
      // so a keypoint pushed or released in it is lost, and so is the drop pulse
      // of a keypoint pushed in it.
      if (flush) begin
        expected_pops -= queued.size() + int'(out_valid) + int'(pend_valid);
        pend_valid = 0;
        if (drop_due) expected_drops--;
        drop_due  = 0;
        out_valid = 0;
        ori_base  = reset_ori_first_row;
        queued.delete();
        tile_count.delete();
        held_until.delete();
        check_after_flush = 1;
      end
    end
  end

  // CASES
  task automatic set_traffic(int traffic);
    push_percent = TRAFFIC[traffic][0];
    ready_percent = TRAFFIC[traffic][1];
    advance_percent = TRAFFIC[traffic][2];
  endtask

  task automatic start_case(int traffic, bit cap, row_count_t first_base, bit dense_first_row);
    case_id++;
    set_traffic(traffic);
    @(negedge i_clk);
    frame_h = dim_t'(8 * $urandom_range(8, 40));
    cap_en  = cap;
    build_case(first_base, dense_first_row);
    next_push = 0;
    expected_drops = 0;
    seen_drops = 0;
    expected_pops = 0;
    seen_pops = 0;
  endtask

  task automatic finish_case(string kind);
    if (seen_drops != expected_drops) begin
      fail($sformatf(
           "case %0d: %0d tile-cap drops, expected %0d", case_id, seen_drops, expected_drops));
    end else begin
      passed++;
    end
    if (seen_pops != expected_pops) begin
      fail($sformatf(
           "case %0d: %0d keypoints released, expected %0d", case_id, seen_pops, expected_pops));
    end
    $display("tb_skr_kp_queue: case %0d%s cap %0d: %0d keypoints, %0d released, %0d drops",
             case_id, kind, cap_en, stream.size(), seen_pops, seen_drops);
  endtask

  // A case starts on the first multiple of 32 past the newest stored row.
  function automatic row_count_t free_base();
    return row_count_t'((int'(newest_row) + 1 + 31) / 32 * 32);
  endfunction

  // A whole case, driven until the queue and the orientation unit are empty.
  task automatic run_case(int traffic, bit cap, bit dense_first_row);
    longint start;
    start_case(traffic, cap, free_base(), dense_first_row);
    start = cycle;
    while (next_push < stream.size() || holds_any() || held_until.size() != 0) begin
      drive_inputs();
      @(negedge i_clk);
      if (cycle - start > WATCHDOG_CLOCKS) begin
        fail($sformatf(
             "case %0d: timeout with %0d keypoints queued and %0d not pushed",
             case_id,
             queued.size(),
             stream.size() - next_push
             ));
        break;
      end
    end
    push_valid = 1'b0;
    kp_ready   = 1'b0;
    @(negedge i_clk);
    finish_case("");
  endtask

  // A case cut by a flush, half of the time within its first tile row, so that
  // the tile counts of that row are in use. The window memory is flushed in the
  // same clock, so the next case starts again from stored row 0. A cut case
  // that itself starts from row 0 leaves counts that the next case would meet.
  task automatic cut_case(int traffic);
    int cut;
    int first_row_kps;
    bit busy;
    bit from_zero;
    from_zero = (free_base() == '0);
    start_case(traffic, 1'b1, free_base(), 1'b1);
    first_row_kps = 0;
    foreach (stream[i])
      if (stream[i].first_row == stream[0].first_row && stream[i].kp.y_det < dim_t'(TILE_H))
        first_row_kps++;
    cut = ($urandom_range(0, 1) != 0) ? $urandom_range(1, first_row_kps) :
        $urandom_range(1, stream.size());
    while (next_push < cut) begin
      drive_inputs();
      @(negedge i_clk);
    end
    drive_inputs();
    flush = 1'b1;
    busy  = holds_any() || push_valid;
    @(negedge i_clk);
    flush = 1'b0;
    push_valid = 1'b0;
    newest_row = '1;
    flushes++;
    if (busy) busy_flushes++;
    if (from_zero && cut <= first_row_kps) cap_restarts++;
    finish_case(" flushed");
  endtask

  initial begin
    o_done = 1'b0;
    flush = 1'b0;
    frame_h = dim_t'(64);
    cap_en = 1'b1;
    push_valid = 1'b0;
    push_kp = '0;
    push_first_row = '0;
    newest_row = '1;
    kp_ready = 1'b0;
    ori_idle = 1'b1;
    wait_reset();
    reset_ori_first_row = ori_first_row;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int traffic = 0; traffic < TRAFFIC_MODES; traffic++) begin
        run_case(traffic, ($urandom_range(0, 1) != 0), 1'b0);
        cut_case(traffic);
        cut_case(traffic);
        run_case(traffic, 1'b1, 1'b1);
      end
    end
    $display("tb_skr_kp_queue: %0d flushes, %0d with keypoints inside, %0d within a tile row",
             flushes, busy_flushes, cap_restarts);
    if (busy_flushes == 0) fail("no flush met keypoints inside");
    if (cap_restarts == 0) fail("no flush met a tile row in use");
    o_done = 1'b1;
  end

endmodule
