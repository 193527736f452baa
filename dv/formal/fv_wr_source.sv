// Writer rules of the write arbiter's proof: requests held until taken, and W beats that match their lengths.
module fv_wr_source
  import skr_pkg::*;
#(
    parameter int unsigned MAX_LEN = AXI_MAX_BEATS - 1,
    parameter int unsigned DEPTH = 4  // bursts granted and waiting for their beats
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_aw_valid,
    input  logic                   i_aw_ready,
    input  addr_t                  i_aw_addr,
    input  logic  [ AXI_LEN_W-1:0] i_aw_len,
    input  logic                   i_w_valid,
    input  logic                   i_w_ready,
    input  logic  [AXI_DATA_W-1:0] i_w_data,
    input  logic  [AXI_STRB_W-1:0] i_w_strb,
    output logic                   o_w_last
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // GRANTED LENGTHS
  logic [AXI_LEN_W-1:0] len_r   [DEPTH];
  logic [  COUNT_W-1:0] count_r;
  logic [AXI_LEN_W-1:0] beat_r;
  logic                 grant;
  logic                 beat;
  logic                 done;

  assign grant = i_aw_valid && i_aw_ready;
  assign beat  = i_w_valid && i_w_ready;
  assign done  = beat && o_w_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      beat_r  <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(grant) - COUNT_W'(done);
      if (done) beat_r <= '0;
      else if (beat) beat_r <= beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (done) len_r[slot] <= (slot + 1 < DEPTH) ? len_r[slot+1] : len_r[slot];
      if (grant && (32'(count_r) - 32'(done) == slot)) len_r[slot] <= i_aw_len;
    end
  end

  assign o_w_last = (beat_r == len_r[0]);

  // RULES OF USE
  // Requests hold until taken, as on AXI, and beats wait for a granted burst.
  logic                   aw_wait_r;
  addr_t                  aw_addr_r;
  logic  [ AXI_LEN_W-1:0] aw_len_r;
  logic                   w_wait_r;
  logic  [AXI_DATA_W-1:0] w_data_r;
  logic  [AXI_STRB_W-1:0] w_strb_r;

  always_ff @(posedge i_clk) begin
    aw_wait_r <= i_rst_n && i_aw_valid && !i_aw_ready;
    aw_addr_r <= i_aw_addr;
    aw_len_r  <= i_aw_len;
    w_wait_r  <= i_rst_n && i_w_valid && !i_w_ready;
    w_data_r  <= i_w_data;
    w_strb_r  <= i_w_strb;
  end

  always_comb begin
    if (i_rst_n) begin
      assume (32'(i_aw_len) <= MAX_LEN);
      assume (!i_w_valid || (count_r != '0));
      if (aw_wait_r) assume (i_aw_valid && (i_aw_addr == aw_addr_r) && (i_aw_len == aw_len_r));
      if (w_wait_r) assume (i_w_valid && (i_w_data == w_data_r) && (i_w_strb == w_strb_r));
    end
  end

endmodule
