// Frame counters, saturating at the top of their range, with frame-end copies.
module skr_counters #(
    parameter int unsigned NUM   = 18,
    parameter int unsigned WIDTH = 32
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_capture,
    input  logic [NUM-1:0][WIDTH-1:0] i_inc,
    output logic [NUM-1:0][WIDTH-1:0] o_count,
    output logic [NUM-1:0][WIDTH-1:0] o_last
);

  logic [NUM-1:0][WIDTH-1:0] count_r;
  logic [NUM-1:0][WIDTH-1:0] count_nxt;
  logic [NUM-1:0][WIDTH-1:0] last_r;

  // SATURATING ADD
  always_comb begin
    for (int index = 0; index < NUM; index++) begin
      logic [WIDTH:0] sum;
      sum = {1'b0, count_r[index]} + {1'b0, i_inc[index]};
      count_nxt[index] = sum[WIDTH] ? '1 : sum[WIDTH-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) count_r <= '0;
    else count_r <= count_nxt;
  end

  // FRAME-END COPIES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_r <= '0;
    else if (i_capture) last_r <= count_nxt;
  end

  assign o_count = count_r;
  assign o_last  = last_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar index = 0; index < NUM; index++) begin : g_check
    a_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && !i_clear |=> count_r[index] >= $past(
        count_r[index]
    ))
    else $error("skr_counters: counter %0d went down without a clear", index);
  end

  a_capture_not_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_capture && i_clear))
  else $error("skr_counters: capture and clear in one clock");
`endif

endmodule
