// Stripe base of every candidate from detection until the refiner returns its result.
module skr_cand_rows
  import skr_pkg::*;
#(
    parameter int unsigned ROW_COUNT_W  = 16,  // stored-row counter of the window memory
    parameter int unsigned QUEUE_DEPTH  = 64,  // candidate queue
    parameter int unsigned REFINE_DEPTH = 64,  // candidates inside the refiner
    parameter int unsigned REACH        = 34
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic [ROW_COUNT_W-1:0] i_first_row,
    input  logic                   i_cand_pulse,
    input  logic                   i_cand_valid,
    input  logic                   i_cand_take,
    input  dim_t                   i_cand_y,
    input  logic                   i_res_take,
    output logic [ROW_COUNT_W-1:0] o_res_first_row,
    output logic                   o_reserve_valid,
    output logic [ROW_COUNT_W-1:0] o_reserve,           // lowest row the oldest candidate can read
    output logic                   o_oldest_valid,      // a candidate is detected and not resolved
    output logic [ROW_COUNT_W-1:0] o_oldest_first_row,
    output logic                   o_oldest_y_valid,
    output dim_t                   o_oldest_y,
    output logic                   o_idle
);

  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  function automatic row_count_t reserve_of(input row_count_t first_row, input dim_t y);
    return first_row + ((y > dim_t'(REACH)) ? row_count_t'(y) - row_count_t'(REACH) : '0);
  endfunction

  // QUEUED CANDIDATES
  logic       queued_full;
  logic       queued_empty;
  row_count_t queued_head;

  /* verilator lint_off PINCONNECTEMPTY */
  skr_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ROW_COUNT_W)
  ) u_queued (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_cand_pulse),
      .i_data (i_first_row),
      .o_full (queued_full),
      .i_pop  (i_cand_take),
      .o_data (queued_head),
      .o_empty(queued_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CANDIDATES IN THE REFINER
  logic       inside_full;
  logic       inside_empty;
  row_count_t inside_first_row;
  row_count_t inside_reserve;
  dim_t       inside_y;

  /* verilator lint_off PINCONNECTEMPTY */
  skr_fifo #(
      .DEPTH(REFINE_DEPTH),
      .WIDTH(2 * ROW_COUNT_W + DIM_W)
  ) u_inside (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_cand_take),
      .i_data ({queued_head, reserve_of(queued_head, i_cand_y), i_cand_y}),
      .o_full (inside_full),
      .i_pop  (i_res_take),
      .o_data ({inside_first_row, inside_reserve, inside_y}),
      .o_empty(inside_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_res_first_row = inside_first_row;

  // QUEUE HEAD
  // The row of the queue head is seen a clock late, so the outputs below depend on
  // registers only. A head taken in that clock is in the refiner list by then.
  logic head_valid_r;
  dim_t head_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) head_valid_r <= 1'b0;
    else head_valid_r <= i_cand_valid;
  end

  always_ff @(posedge i_clk) begin
    head_y_r <= i_cand_y;
  end

  // OLDEST CANDIDATE
  // A candidate written to the queue but not yet at its head is newer than the
  // default row the retention falls back on, so it needs no entry here.
  always_comb begin
    o_reserve_valid = 1'b1;
    if (!inside_empty) o_reserve = inside_reserve;
    else if (head_valid_r && !queued_empty) o_reserve = reserve_of(queued_head, head_y_r);
    else begin
      o_reserve_valid = 1'b0;
      o_reserve = '0;
    end
  end

  // OLDEST UNRESOLVED CANDIDATE
  assign o_oldest_valid = !inside_empty || !queued_empty;
  assign o_oldest_first_row = inside_empty ? queued_head : inside_first_row;
  assign o_oldest_y_valid = !inside_empty || (head_valid_r && !queued_empty);
  assign o_oldest_y = inside_empty ? head_y_r : inside_y;

  assign o_idle = queued_empty && inside_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queued_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_cand_pulse |-> !queued_full)
  else $error("skr_cand_rows: more candidates than the candidate queue holds");

  a_inside_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_cand_take |-> !inside_full)
  else $error("skr_cand_rows: more candidates than the refiner holds");

  a_taken_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_cand_take |-> !queued_empty)
  else $error("skr_cand_rows: candidate taken before its detection was seen");

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_res_take |-> !inside_empty)
  else $error("skr_cand_rows: result without a candidate");
`endif

endmodule
