// Candidate rows against a reference of the candidates held from detection to result, with flushes in mid-traffic.
module tb_skr_cand_rows_bench (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_passed,
    output int   o_failed
);

  import skr_pkg::*;

  localparam string BENCH = "tb_skr_cand_rows";

  `include "tb_skr_bench.svh"

  localparam int QUEUE_DEPTH = 8;  // small, so that both lists fill
  localparam int REFINE_DEPTH = 4;
  localparam int CASES = 40;
  localparam int CASE_CLOCKS = 1500;

  // SIGNALS
  logic       flush;
  row_count_t first_row;
  logic       cand_pulse;
  logic       cand_valid;
  logic       cand_take;
  dim_t       cand_y;
  logic       res_take;
  row_count_t res_first_row;
  logic       reserve_valid;
  row_count_t reserve;
  logic       oldest_valid;
  row_count_t oldest_first_row;
  logic       oldest_y_valid;
  dim_t       oldest_y;
  logic       idle;

  skr_cand_rows #(
      .ROW_COUNT_W (ROW_COUNT_W),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .REFINE_DEPTH(REFINE_DEPTH),
      .REACH       (REACH)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (flush),
      .i_first_row       (first_row),
      .i_cand_pulse      (cand_pulse),
      .i_cand_valid      (cand_valid),
      .i_cand_take       (cand_take),
      .i_cand_y          (cand_y),
      .i_res_take        (res_take),
      .o_res_first_row   (res_first_row),
      .o_reserve_valid   (reserve_valid),
      .o_reserve         (reserve),
      .o_oldest_valid    (oldest_valid),
      .o_oldest_first_row(oldest_first_row),
      .o_oldest_y_valid  (oldest_y_valid),
      .o_oldest_y        (oldest_y),
      .o_idle            (idle)
  );

  // TYPES
  typedef struct {
    row_count_t first_row;
    dim_t       y;
  } cand_t;

  // STATE
  row_count_t queued[$];  // stripe bases of detected candidates not yet taken
  dim_t queued_y[$];  // their rows, offered on i_cand_y once at the head
  cand_t refining[$];  // candidates in the refiner
  bit head_seen = 0;  // the head offered in the last clock, which the outputs see
  dim_t head_seen_y;
  int one_list_clocks = 0;  // clocks with exactly one of the two lists empty
  int full_clocks = 0;
  int busy_flushes = 0;

  // Traffic of the running case and of the four modes, in percent (detection, offer, take, result)
  localparam int TRAFFIC[4][4] = '{
      '{50, 80, 80, 60},
      '{90, 30, 50, 80},
      '{70, 90, 90, 10},
      '{10, 60, 40, 40}
  };
  int detect_percent = 50;
  int offer_percent = 50;
  int take_percent = 50;
  int result_percent = 50;

  // REFERENCE
  // The oldest candidate reads rows from its detected row less the reach, and
  // no row of its stripe before the stripe's first.
  function automatic row_count_t reserve_row(row_count_t base, dim_t y);
    int low;
    low = int'(y) - REACH;
    if (low < 0) low = 0;
    return base + row_count_t'(low);
  endfunction

  // DRIVER
  // Inputs change at the falling edge, within the rules that the detector and
  // the refiner keep: a detection only with queue room, the head offered only
  // once it was detected, a take only with refiner room, a result only for a
  // candidate refining.
  function automatic void drive_inputs();
    cand_pulse = (queued.size() < QUEUE_DEPTH) && ($urandom_range(0, 99) < detect_percent);
    if ($urandom_range(0, 15) == 0) first_row = first_row + row_count_t'(32 * $urandom_range(1, 3));
    cand_valid = (queued.size() != 0) && ($urandom_range(0, 99) < offer_percent);
    cand_y = (queued.size() != 0) ? queued_y[0] : dim_t'($urandom());
    cand_take = cand_valid && (refining.size() < REFINE_DEPTH) &&
        ($urandom_range(0, 99) < take_percent);
    res_take = (refining.size() != 0) && ($urandom_range(0, 99) < result_percent);
  endfunction

  // MONITOR
  // Outputs are compared with the reference before each edge, and the
  // reference then takes the edge's detection, take, result and flush.
  always @(posedge i_clk) begin
    if (i_rst_n && o_done === 1'b0 && cand_pulse !== 1'bx) begin
      bit want_reserve_valid;
      bit want_y_valid;
      row_count_t want_reserve;
      row_count_t want_first_row;
      dim_t want_y;

      if ((queued.size() == 0) != (refining.size() == 0)) one_list_clocks++;
      if (queued.size() == QUEUE_DEPTH || refining.size() == REFINE_DEPTH) full_clocks++;

      if (idle !== (queued.size() == 0 && refining.size() == 0)) begin
        fail($sformatf(
             "case %0d: o_idle %b with %0d queued and %0d inside",
             case_id,
             idle,
             queued.size(),
             refining.size()
             ));
      end else begin
        passed++;
      end

      if (oldest_valid !== (queued.size() != 0 || refining.size() != 0)) begin
        fail($sformatf(
             "case %0d: o_oldest_valid %b with %0d queued and %0d inside",
             case_id,
             oldest_valid,
             queued.size(),
             refining.size()
             ));
      end else if (oldest_valid) begin
        want_first_row = (refining.size() != 0) ? refining[0].first_row : queued[0];
        if (oldest_first_row !== want_first_row) begin
          fail($sformatf(
               "case %0d: oldest stripe base %0d, expected %0d",
               case_id,
               oldest_first_row,
               want_first_row
               ));
        end
      end

      want_y_valid = (refining.size() != 0) || (head_seen && queued.size() != 0);
      if (oldest_y_valid !== want_y_valid) begin
        fail($sformatf(
             "case %0d: o_oldest_y_valid %b, expected %b", case_id, oldest_y_valid, want_y_valid));
      end else if (want_y_valid) begin
        want_y = (refining.size() != 0) ? refining[0].y : head_seen_y;
        if (oldest_y !== want_y) begin
          fail($sformatf("case %0d: oldest row %0d, expected %0d", case_id, oldest_y, want_y));
        end
      end

      want_reserve_valid = want_y_valid;
      if (refining.size() != 0) want_reserve = reserve_row(refining[0].first_row, refining[0].y);
      else if (want_reserve_valid) want_reserve = reserve_row(queued[0], head_seen_y);
      if (reserve_valid !== want_reserve_valid) begin
        fail($sformatf(
             "case %0d: o_reserve_valid %b, expected %b", case_id, reserve_valid, want_reserve_valid
             ));
      end else if (want_reserve_valid) begin
        if (reserve !== want_reserve) begin
          fail($sformatf("case %0d: reserve %0d, expected %0d", case_id, reserve, want_reserve));
        end else begin
          passed++;
        end
      end

      // result
      if (res_take) begin
        if (res_first_row !== refining[0].first_row) begin
          fail($sformatf(
               "case %0d: result stripe base %0d, expected %0d",
               case_id,
               res_first_row,
               refining[0].first_row
               ));
        end else begin
          passed++;
        end
        void'(refining.pop_front());
      end

      // take
      if (cand_take) begin
        cand_t entry;
        entry.first_row = queued[0];
        entry.y = queued_y[0];
        refining.push_back(entry);
        void'(queued.pop_front());
        void'(queued_y.pop_front());
      end

      // detection
      if (cand_pulse) begin
        queued.push_back(first_row);
        queued_y.push_back(dim_t'($urandom_range(0, 2 * REACH + 20)));
      end

      head_seen   = cand_valid;
      head_seen_y = cand_y;

      // A flush empties both lists over a detection, take or result of its clock.
      if (flush) begin
        head_seen = 0;
        queued.delete();
        queued_y.delete();
        refining.delete();
      end
    end
  end

  // CASES
  task automatic set_traffic(int traffic);
    detect_percent = TRAFFIC[traffic][0];
    offer_percent  = TRAFFIC[traffic][1];
    take_percent   = TRAFFIC[traffic][2];
    result_percent = TRAFFIC[traffic][3];
  endtask

  initial begin
    o_done = 1'b0;
    flush = 1'b0;
    first_row = row_count_t'(16'hffe0);  // wraps early in the run
    cand_pulse = 1'b0;
    cand_valid = 1'b0;
    cand_take = 1'b0;
    cand_y = '0;
    res_take = 1'b0;
    wait_reset();
    for (int index = 0; index < CASES; index++) begin
      int flush_at;
      case_id++;
      set_traffic(index % 4);
      flush_at = (index % 3 == 2) ? $urandom_range(1, CASE_CLOCKS - 1) : -1;
      for (int clock = 0; clock < CASE_CLOCKS; clock++) begin
        drive_inputs();
        flush = (clock == flush_at);
        if (flush && (queued.size() != 0 || refining.size() != 0)) busy_flushes++;
        @(negedge i_clk);
      end
      flush = 1'b0;

      // drain
      detect_percent = 0;
      offer_percent = 100;
      take_percent = 100;
      result_percent = 100;
      for (int clock = 0; clock < 4 * (QUEUE_DEPTH + REFINE_DEPTH); clock++) begin
        drive_inputs();
        @(negedge i_clk);
      end
      cand_pulse = 1'b0;
      cand_valid = 1'b0;
      cand_take  = 1'b0;
      res_take   = 1'b0;
      @(negedge i_clk);
      if (!idle) fail($sformatf("case %0d: not idle after the drain", case_id));
    end
    $display(
        "tb_skr_cand_rows: %0d clocks with one list empty, %0d with a list full, %0d busy flushes",
        one_list_clocks, full_clocks, busy_flushes);
    if (one_list_clocks == 0) fail("no clock had exactly one list empty");
    if (full_clocks == 0) fail("no list filled");
    if (busy_flushes == 0) fail("no flush met candidates inside");
    o_done = 1'b1;
  end

endmodule
