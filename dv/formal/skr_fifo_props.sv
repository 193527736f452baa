// Order, occupancy and flag properties of skr_fifo, shared by its proof and by simulation.
module skr_fifo_props #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_flush,
    input logic               i_push,
    input logic [  WIDTH-1:0] i_data,
    input logic               i_full,
    input logic               i_pop,
    input logic [  WIDTH-1:0] i_head,
    input logic               i_empty,
    input logic [COUNT_W-1:0] i_count,
    input logic               i_pick    // follow the word pushed in this clock
);

  // REFERENCE OCCUPANCY
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) count_r <= '0;
    else count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
  end

  // CHOSEN WORD
  // One pushed word is followed with the number of words ahead of it. Since the pick is
  // free, every word and every occupancy at its push is covered. A flush empties the
  // FIFO over a push and a pop in the same clock, so the word is no longer followed.
  logic               follow_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [  WIDTH-1:0] word_r;
  logic               start;
  logic               leave;

  assign start = i_pick && i_push && !i_flush && !follow_r;
  assign leave = follow_r && i_pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      follow_r <= 1'b0;
      ahead_r  <= '0;
    end else if (start) begin
      follow_r <= 1'b1;
      ahead_r  <= count_r - COUNT_W'(i_pop);
    end else if (leave) begin
      follow_r <= 1'b0;
    end else if (follow_r && i_pop) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) word_r <= i_data;
  end

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (i_count == count_r);
      assert (i_full == (count_r == COUNT_W'(DEPTH)));
      assert (i_empty == (count_r == '0));
      assert (!follow_r || (ahead_r != '0) || (i_head == word_r));
      assert (!follow_r || (ahead_r < count_r));
      cover (i_full);
      cover (i_flush && (count_r > COUNT_W'(1)));
      cover (leave && i_push);
      cover (follow_r && (ahead_r == COUNT_W'(DEPTH - 1)));
    end
  end
`else
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count == count_r)
  else $error("skr_fifo_props: count differs from pushes less pops");

  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_full == (count_r == COUNT_W'(DEPTH)))
  else $error("skr_fifo_props: full flag wrong");

  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_empty == (count_r == '0))
  else $error("skr_fifo_props: empty flag wrong");

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      follow_r && (ahead_r == '0) |-> i_head === word_r)
  else $error("skr_fifo_props: word lost, repeated or out of order");
`endif

endmodule
