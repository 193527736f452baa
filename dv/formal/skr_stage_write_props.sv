// Staging bursts of skr_stage_write: inside the staging range and in record order.
module skr_stage_write_props
  import skr_pkg::*;
#(
    parameter  int unsigned STAGE_BEATS = REC_BEATS,         // beats of a staged record
    localparam int unsigned CAP_W       = STAGE_INDEX_W + 1
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input addr_t                 i_stage_base,
    input logic  [    CAP_W-1:0] i_capacity,
    input logic                  i_pass_start,
    input logic                  i_stop,
    input logic                  i_aw_valid,
    input logic                  i_aw_ready,
    input addr_t                 i_aw_addr,
    input logic  [AXI_LEN_W-1:0] i_aw_len,
    input logic                  i_w_valid,
    input logic                  i_w_ready,
    input logic                  i_w_last
);

  localparam int unsigned STAGE_REC_BYTES = STAGE_BEATS * BEAT_BYTES;
  localparam int unsigned END_W = AXI_ADDR_W + 1;

  typedef logic [END_W-1:0] end_t;

  // BURST SHAPE
  // A record takes at most two bursts, so W never runs more than two bursts apart from AW.
  skr_wr_burst_props #(
      .LEAD       (2),
      .COVER_BEATS(STAGE_BEATS)
  ) u_bursts (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_aw_valid(i_aw_valid),
      .i_aw_ready(i_aw_ready),
      .i_aw_addr (i_aw_addr),
      .i_aw_len  (i_aw_len),
      .i_w_valid (i_w_valid),
      .i_w_ready (i_w_ready),
      .i_w_last  (i_w_last)
  );

  // RECORD ORDER
  // Records of a pass go to STAGE_BASE + i R in index order, so each burst begins where
  // the last one ended. A stop may leave a staged record unsent, and the order is not
  // followed again until the next pass.
  logic fresh_r;  // no burst yet in this pass
  logic stopped_r;
  end_t next_r;
  end_t aw_end;
  end_t expected;
  end_t region_end;

  assign aw_end = end_t'(i_aw_addr) + end_t'((32'(i_aw_len) + 1) * BEAT_BYTES);
  assign expected = fresh_r ? end_t'(i_stage_base) : next_r;
  assign region_end = end_t'(i_stage_base) + end_t'(i_capacity) * end_t'(STAGE_REC_BYTES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) begin
      fresh_r   <= 1'b1;
      stopped_r <= 1'b0;
      next_r    <= '0;
    end else begin
      if (i_stop) stopped_r <= 1'b1;
      if (i_aw_valid && i_aw_ready) begin
        fresh_r <= 1'b0;
        next_r  <= aw_end;
      end
    end
  end

  logic order_ok;
  logic region_ok;

  assign order_ok  = !i_aw_valid || stopped_r || (end_t'(i_aw_addr) == expected);
  assign region_ok = !i_aw_valid || ((i_aw_addr >= i_stage_base) && (aw_end <= region_end));

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_pass_start) begin
      assert (order_ok);
      assert (region_ok);
      cover (i_aw_valid && i_aw_ready && !fresh_r && !stopped_r && (aw_end == region_end));
    end
  end
`else
  a_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_pass_start) order_ok)
  else $error("skr_stage_write_props: staging burst out of record order");

  a_stage_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_pass_start) region_ok)
  else $error("skr_stage_write_props: staging burst outside the staging range");
`endif

endmodule
