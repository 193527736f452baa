// Proof environment of skr_axi_wr_arb: two free writers and a free AXI subordinate.
module fv_axi_wr_arb
  import skr_pkg::*;
#(
    parameter int unsigned MAX_BURSTS = 4
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_base_aw_valid,
    input addr_t                  i_base_aw_addr,
    input logic  [ AXI_LEN_W-1:0] i_base_aw_len,
    input logic                   i_base_w_valid,
    input logic  [AXI_DATA_W-1:0] i_base_w_data,
    input logic  [AXI_STRB_W-1:0] i_base_w_strb,
    input logic                   i_ring_aw_valid,
    input addr_t                  i_ring_aw_addr,
    input logic  [ AXI_LEN_W-1:0] i_ring_aw_len,
    input logic                   i_ring_w_valid,
    input logic  [AXI_DATA_W-1:0] i_ring_w_data,
    input logic  [AXI_STRB_W-1:0] i_ring_w_strb,
    input logic                   i_axi_awready,
    input logic                   i_axi_wready,
    input logic                   i_axi_bvalid,
    input logic  [  AXI_ID_W-1:0] i_axi_bid,
    input logic  [           1:0] i_axi_bresp,
    input logic                   i_pick
);

  localparam int unsigned PEND_W = $clog2(MAX_BURSTS + 2);

  // RESET
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // WRITERS
  logic                   base_aw_valid;
  logic                   base_aw_ready;
  addr_t                  base_aw_addr;
  logic  [ AXI_LEN_W-1:0] base_aw_len;
  logic                   base_w_valid;
  logic                   base_w_ready;
  logic  [AXI_DATA_W-1:0] base_w_data;
  logic  [AXI_STRB_W-1:0] base_w_strb;
  logic                   base_w_last;
  logic                   base_b_valid;
  logic                   base_b_error;
  logic                   ring_aw_valid;
  logic                   ring_aw_ready;
  addr_t                  ring_aw_addr;
  logic  [ AXI_LEN_W-1:0] ring_aw_len;
  logic                   ring_w_valid;
  logic                   ring_w_ready;
  logic  [AXI_DATA_W-1:0] ring_w_data;
  logic  [AXI_STRB_W-1:0] ring_w_strb;
  logic                   ring_w_last;
  logic                   ring_b_valid;
  logic                   ring_b_error;

  fv_wr_source u_base (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_aw_valid(i_base_aw_valid),
      .i_aw_addr (i_base_aw_addr),
      .i_aw_len  (i_base_aw_len),
      .i_w_valid (i_base_w_valid),
      .i_w_data  (i_base_w_data),
      .i_w_strb  (i_base_w_strb),
      .o_aw_valid(base_aw_valid),
      .i_aw_ready(base_aw_ready),
      .o_aw_addr (base_aw_addr),
      .o_aw_len  (base_aw_len),
      .o_w_valid (base_w_valid),
      .i_w_ready (base_w_ready),
      .o_w_data  (base_w_data),
      .o_w_strb  (base_w_strb),
      .o_w_last  (base_w_last)
  );

  fv_wr_source u_ring (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_aw_valid(i_ring_aw_valid),
      .i_aw_addr (i_ring_aw_addr),
      .i_aw_len  (i_ring_aw_len),
      .i_w_valid (i_ring_w_valid),
      .i_w_data  (i_ring_w_data),
      .i_w_strb  (i_ring_w_strb),
      .o_aw_valid(ring_aw_valid),
      .i_aw_ready(ring_aw_ready),
      .o_aw_addr (ring_aw_addr),
      .o_aw_len  (ring_aw_len),
      .o_w_valid (ring_w_valid),
      .i_w_ready (ring_w_ready),
      .o_w_data  (ring_w_data),
      .o_w_strb  (ring_w_strb),
      .o_w_last  (ring_w_last)
  );

  // DESIGN
  logic                   axi_awvalid;
  addr_t                  axi_awaddr;
  logic  [ AXI_LEN_W-1:0] axi_awlen;
  logic                   axi_wvalid;
  logic  [AXI_DATA_W-1:0] axi_wdata;
  logic  [AXI_STRB_W-1:0] axi_wstrb;
  logic                   axi_wlast;
  logic                   axi_bready;

  skr_axi_wr_arb #(
      .MAX_BURSTS(MAX_BURSTS)
  ) u_arb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_base_aw_valid(base_aw_valid),
      .o_base_aw_ready(base_aw_ready),
      .i_base_aw_addr (base_aw_addr),
      .i_base_aw_len  (base_aw_len),
      .i_base_w_valid (base_w_valid),
      .o_base_w_ready (base_w_ready),
      .i_base_w_data  (base_w_data),
      .i_base_w_strb  (base_w_strb),
      .i_base_w_last  (base_w_last),
      .o_base_b_valid (base_b_valid),
      .o_base_b_error (base_b_error),
      .i_ring_aw_valid(ring_aw_valid),
      .o_ring_aw_ready(ring_aw_ready),
      .i_ring_aw_addr (ring_aw_addr),
      .i_ring_aw_len  (ring_aw_len),
      .i_ring_w_valid (ring_w_valid),
      .o_ring_w_ready (ring_w_ready),
      .i_ring_w_data  (ring_w_data),
      .i_ring_w_strb  (ring_w_strb),
      .i_ring_w_last  (ring_w_last),
      .o_ring_b_valid (ring_b_valid),
      .o_ring_b_error (ring_b_error),
      .o_axi_awvalid  (axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_awaddr   (axi_awaddr),
      .o_axi_awlen    (axi_awlen),
      .o_axi_wvalid   (axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .o_axi_wdata    (axi_wdata),
      .o_axi_wstrb    (axi_wstrb),
      .o_axi_wlast    (axi_wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp)
  );

  // PROPERTIES
  logic [PEND_W-1:0] pend_aw;
  logic [PEND_W-1:0] pend_w;
  logic [PEND_W-1:0] pend_b;

  skr_axi_wr_arb_props #(
      .MAX_BURSTS(MAX_BURSTS)
  ) u_props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_base_aw_valid(base_aw_valid),
      .i_base_aw_ready(base_aw_ready),
      .i_base_aw_addr (base_aw_addr),
      .i_base_aw_len  (base_aw_len),
      .i_base_w_valid (base_w_valid),
      .i_base_w_ready (base_w_ready),
      .i_base_w_data  (base_w_data),
      .i_base_w_strb  (base_w_strb),
      .i_base_w_last  (base_w_last),
      .i_base_b_valid (base_b_valid),
      .i_base_b_error (base_b_error),
      .i_ring_aw_valid(ring_aw_valid),
      .i_ring_aw_ready(ring_aw_ready),
      .i_ring_aw_addr (ring_aw_addr),
      .i_ring_aw_len  (ring_aw_len),
      .i_ring_w_valid (ring_w_valid),
      .i_ring_w_ready (ring_w_ready),
      .i_ring_w_data  (ring_w_data),
      .i_ring_w_strb  (ring_w_strb),
      .i_ring_w_last  (ring_w_last),
      .i_ring_b_valid (ring_b_valid),
      .i_ring_b_error (ring_b_error),
      .i_axi_awvalid  (axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .i_axi_awaddr   (axi_awaddr),
      .i_axi_awlen    (axi_awlen),
      .i_axi_wvalid   (axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .i_axi_wdata    (axi_wdata),
      .i_axi_wstrb    (axi_wstrb),
      .i_axi_wlast    (axi_wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .i_axi_bready   (axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .i_pick         (i_pick),
      .o_pend_aw      (pend_aw),
      .o_pend_w       (pend_w),
      .o_pend_b       (pend_b)
  );

  // SUBORDINATE
  // A response comes only for a burst whose address and last beat have both gone.
  always_comb begin
    if (i_rst_n && i_axi_bvalid) assume ((pend_b > pend_aw) && (pend_b > pend_w));
  end

endmodule
