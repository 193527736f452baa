// Proof environment of skr_skid: a free producer and consumer against a two-entry model.
module fv_skid #(
    parameter int unsigned WIDTH = 2
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_flush,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready
);

  // RESET
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // DESIGN
  logic             ready;
  logic             valid;
  logic [WIDTH-1:0] data;

  skr_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (i_data),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data)
  );

  // MODEL
  // Entries in order of arrival, the oldest in slot 0.
  logic [      1:0] count_r;
  logic [WIDTH-1:0] slot_r  [2];
  logic             push;
  logic             pop;
  logic [      1:0] tail;

  assign push = i_valid && ready;
  assign pop  = valid && i_ready;
  assign tail = (pop && (count_r != '0)) ? count_r - 1'b1 : count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + 2'(push) - 2'(pop);
      if (pop) slot_r[0] <= slot_r[1];
      if (push) slot_r[tail[0]] <= i_data;
    end
  end

  // PROPERTIES
  // The ready depends on the stored entries alone, so a beat is taken in every clock
  // unless both entries are full.
  always_comb begin
    if (i_rst_n && !init_r) begin
      assert (count_r <= 2'd2);
      assert (valid == (count_r != '0));
      assert (ready == (count_r != 2'd2));
      assert (!valid || (data == slot_r[0]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      cover (count_r == 2'd2 && pop && !push);
      cover (push && pop && count_r == 2'd1);
    end
  end

endmodule
