// Latency and agreement properties of skr_freeze.
module skr_freeze_props #(
    parameter int unsigned NUM_REQ    = 1,
    parameter int unsigned NUM_COPIES = 1
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [   NUM_REQ-1:0] i_req,
    input logic [NUM_COPIES-1:0] i_freeze
);

  localparam int unsigned LAT = skr_pkg::FREEZE_LAT;

  // REQUEST HISTORY
  // Bit k holds the OR of the requests k + 1 clocks ago, and a bit is known only once
  // reset has been low for that many clocks.
  logic [LAT-1:0] req_r;
  logic [LAT-1:0] known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r   <= '0;
      known_r <= '0;
    end else begin
      req_r   <= {req_r[LAT-2:0], |i_req};
      known_r <= {known_r[LAT-2:0], 1'b1};
    end
  end

  logic expected;

  assign expected = known_r[LAT-1] ? req_r[LAT-1] : 1'b0;

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (i_freeze == {NUM_COPIES{expected}});
      cover (i_freeze[0] && !(|i_req));
    end
  end
`else
  a_freeze_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_freeze == {NUM_COPIES{expected}})
  else $error("skr_freeze_props: freeze copies differ from the requests FREEZE_LAT clocks ago");
`endif

endmodule
