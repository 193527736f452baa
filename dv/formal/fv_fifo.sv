// Proof environment of skr_fifo: free pushes and pops within the FIFO's rules.
module fv_fifo #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DATA_W = 2   // free data bits, the rest tied to zero
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    input logic              i_push,
    input logic [DATA_W-1:0] i_data,
    input logic              i_pop,
    input logic              i_pick
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // RESET
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // DESIGN
  logic [  WIDTH-1:0] data;
  logic               full;
  logic [  WIDTH-1:0] head;
  logic               empty;
  logic [COUNT_W-1:0] count;

  assign data = WIDTH'(i_data);

  skr_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_push),
      .i_data (data),
      .o_full (full),
      .i_pop  (i_pop),
      .o_data (head),
      .o_empty(empty),
      .o_count(count)
  );

  // RULES OF USE
  always_comb begin
    if (i_rst_n) begin
      assume (!(i_push && full));
      assume (!(i_pop && empty));
    end
  end

  // PROPERTIES
  skr_fifo_props #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_props (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_push),
      .i_data (i_data),
      .i_full (full),
      .i_pop  (i_pop),
      .i_head (head[DATA_W-1:0]),
      .i_empty(empty),
      .i_count(count),
      .i_pick (i_pick)
  );

endmodule
