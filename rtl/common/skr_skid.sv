// Register slice of two entries, with valid, data and ready all from flops.
module skr_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,  // drops both entries
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             spare_valid_r;  // beat taken while the output stalled
  logic [WIDTH-1:0] spare_data_r;
  logic             take;
  logic             move;

  // The spare entry lets the ready come from a flop and still take a beat in
  // every clock.
  assign take = i_valid && !spare_valid_r;
  assign move = !out_valid_r || i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else if (move) begin
      out_valid_r   <= spare_valid_r || take;
      spare_valid_r <= 1'b0;
    end else if (take) begin
      spare_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move && spare_valid_r) out_data_r <= spare_data_r;
    else if (move && take) out_data_r <= i_data;
    if (!move && take) spare_data_r <= i_data;
  end

  assign o_ready = !spare_valid_r;
  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready && i_rst_n && !i_flush |=> o_valid && $stable(
      o_data
  ))
  else $error("skr_skid: output changed before it was taken");

  a_spare_behind_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> out_valid_r)
  else $error("skr_skid: spare entry held with an empty output");
`endif

endmodule
