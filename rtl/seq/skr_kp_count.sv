// Accepted keypoints still inside the keypoint path, counted as stop drops at a flush.
module skr_kp_count #(
    parameter int unsigned COUNT_W = 12  // queue, selector and orientation hold under 1,024
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_accepted,
    input  logic               i_oriented,       // first orientation job of a keypoint taken
    input  logic               i_drop_tile_cap,
    input  logic               i_drop_budget,
    input  logic               i_drop_no_peak,
    output logic [COUNT_W-1:0] o_stop_drops      // zero but in the clock after a flush
);

  localparam int unsigned EXIT_W = 3;

  logic [ EXIT_W-1:0] exits;
  logic [COUNT_W-1:0] inside_r;
  logic [COUNT_W-1:0] inside_nxt;

  // IN AND OUT
  assign exits = EXIT_W'(i_oriented) + EXIT_W'(i_drop_tile_cap) + EXIT_W'(i_drop_budget) +
      EXIT_W'(i_drop_no_peak);
  assign inside_nxt = inside_r + COUNT_W'(i_accepted) - COUNT_W'(exits);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) inside_r <= '0;
    else inside_r <= inside_nxt;
  end

  // Events in the flush clock itself are counted before the count clears, since
  // the counters take them as well. The drops leave a clock after the flush.
  logic [COUNT_W-1:0] stop_drops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stop_drops_r <= '0;
    else stop_drops_r <= i_flush ? inside_nxt : '0;
  end

  assign o_stop_drops = stop_drops_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (COUNT_W + 1)'(inside_r) + (COUNT_W + 1)'(i_accepted) >= (COUNT_W + 1)'(exits))
  else $error("skr_kp_count: more keypoints left than were accepted");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_accepted && (inside_r == '1)))
  else $error("skr_kp_count: count overflow");
`endif

endmodule
