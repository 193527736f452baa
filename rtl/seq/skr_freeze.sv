// Front freeze: OR of the unit requests, registered twice on its way to the stages.
module skr_freeze #(
    parameter int unsigned NUM_REQ    = 1,
    parameter int unsigned NUM_COPIES = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [   NUM_REQ-1:0] i_req,
    output logic [NUM_COPIES-1:0] o_freeze
);

  logic                  merged_r;
  logic [NUM_COPIES-1:0] fanout_r;

  // MERGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) merged_r <= 1'b0;
    else merged_r <= |i_req;
  end

  // FAN-OUT
  // Each copy drives one group of stages. Synthesis must keep them apart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fanout_r <= '0;
    else fanout_r <= {NUM_COPIES{merged_r}};
  end

  assign o_freeze = fanout_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (&fanout_r) || !(|fanout_r))
  else $error("skr_freeze: freeze copies disagree");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> ##2 (fanout_r[0] == $past(
      |i_req, skr_pkg::FREEZE_LAT
  )))
  else $error("skr_freeze: freeze latency is not FREEZE_LAT");
`endif

endmodule
