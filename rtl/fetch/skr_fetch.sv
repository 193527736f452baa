// Stripe fetcher: AXI reads of the octave image into a two-pixel stream.
module skr_fetch
  import skr_pkg::*;
  import skr_fetch_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_cmd_valid,
    output logic                         o_cmd_ready,
    input  stripe_cmd_t                  i_cmd,
    input  logic                         i_stop,
    output logic                         o_idle,
    output logic                         o_rd_error,
    output logic                         o_axi_arvalid,
    input  logic                         i_axi_arready,
    output addr_t                        o_axi_araddr,
    output logic        [ AXI_LEN_W-1:0] o_axi_arlen,
    input  logic                         i_axi_rvalid,
    output logic                         o_axi_rready,
    input  logic        [  AXI_ID_W-1:0] i_axi_rid,
    input  logic        [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic        [           1:0] i_axi_rresp,
    input  logic                         i_axi_rlast,
    input  logic                         i_freeze,
    output logic                         o_pix_valid,
    output pix_pair_t                    o_pix
);

  localparam int unsigned PLAN_DEPTH = 2;
  localparam int unsigned PLAN_W = $bits(fetch_plan_t);

  // READ DATA
  logic      beat;
  beat_seq_t wr_seq_r;
  logic      rd_error_r;

  // Read data is taken in every clock out of reset.
  assign beat = i_axi_rvalid && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_seq_r   <= '0;
      rd_error_r <= 1'b0;
    end else begin
      rd_error_r <= beat && ((i_axi_rresp == AXI_RESP_SLVERR) || (i_axi_rresp == AXI_RESP_DECERR) ||
          (i_axi_rid != AXI_READ_ID));
      if (beat) wr_seq_r <= wr_seq_r + beat_seq_t'(1);
    end
  end

  assign o_axi_rready = i_rst_n;
  assign o_rd_error   = rd_error_r;

  // FETCH BUFFER
  logic                  buf_rd_en;
  logic [BUF_ADDR_W-1:0] buf_rd_addr;
  logic [AXI_DATA_W-1:0] buf_rd_data;

  skr_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (buf_rd_en),
      .i_rd_addr(buf_rd_addr),
      .o_rd_data(buf_rd_data),
      .i_wr_en  (beat),
      .i_wr_addr(wr_seq_r[BUF_ADDR_W-1:0]),
      .i_wr_data(i_axi_rdata)
  );

  // READ BURSTS
  logic                                   plan_push;
  fetch_plan_t                            plan_in;
  logic                                   plan_full;
  logic                                   plan_pop;
  logic                                   plan_empty;
  logic        [$clog2(PLAN_DEPTH+1)-1:0] plan_count;
  fetch_plan_t                            plan_out;
  logic                                   unpack_pop;
  beat_seq_t                              free_seq;
  logic                                   issue_busy;
  logic                                   drained;
  logic                                   flush;

  skr_fetch_issue u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_valid  (i_cmd_valid),
      .o_cmd_ready  (o_cmd_ready),
      .i_cmd        (i_cmd),
      .i_stop       (i_stop),
      .i_free_seq   (free_seq),
      .i_plan_full  (plan_full),
      .o_plan_push  (plan_push),
      .o_plan       (plan_in),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .i_burst_done (beat && i_axi_rlast),
      .o_busy       (issue_busy),
      .o_drained    (drained)
  );

  // STRIPE PLANS
  skr_fifo #(
      .DEPTH(PLAN_DEPTH),
      .WIDTH(PLAN_W)
  ) u_plans (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (plan_push),
      .i_data (plan_in),
      .o_full (plan_full),
      .i_pop  (plan_pop),
      .o_data (plan_out),
      .o_empty(plan_empty),
      .o_count(plan_count)
  );

  // A stop ends the stripe once every read burst has returned.
  assign flush    = i_stop && drained;
  assign plan_pop = unpack_pop || (flush && !plan_empty);

  // PIXEL PAIRS
  logic unpack_busy;
  logic buffer_empty;

  skr_fetch_unpack u_unpack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_freeze    (i_freeze),
      .i_stop      (i_stop),
      .i_flush     (flush),
      .i_wr_seq    (wr_seq_r),
      .i_plan_valid(!plan_empty),
      .i_plan      (plan_out),
      .o_plan_pop  (unpack_pop),
      .o_free_seq  (free_seq),
      .o_rd_en     (buf_rd_en),
      .o_rd_addr   (buf_rd_addr),
      .i_rd_data   (buf_rd_data),
      .o_pix_valid (o_pix_valid),
      .o_pix       (o_pix),
      .o_busy      (unpack_busy)
  );

  assign buffer_empty = (free_seq == wr_seq_r);
  assign o_idle = !issue_busy && (plan_count == '0) && !unpack_busy && drained && buffer_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_beat_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> !drained)
  else $error("skr_fetch: read beat with no burst outstanding");

  a_unpack_pop_not_in_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unpack_pop |-> !i_stop)
  else $error("skr_fetch: stripe started during a stop");
`endif

endmodule
