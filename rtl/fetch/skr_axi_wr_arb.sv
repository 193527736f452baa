// AXI write arbiter for the base writer and the record writers, with registered writer ports.
module skr_axi_wr_arb
  import skr_pkg::*;
#(
    parameter int unsigned MAX_BURSTS = 16  // write bursts waiting for a response
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // base writer
    input  logic                   i_base_aw_valid,
    output logic                   o_base_aw_ready,
    input  addr_t                  i_base_aw_addr,
    input  logic  [ AXI_LEN_W-1:0] i_base_aw_len,
    input  logic                   i_base_w_valid,
    output logic                   o_base_w_ready,
    input  logic  [AXI_DATA_W-1:0] i_base_w_data,
    input  logic  [AXI_STRB_W-1:0] i_base_w_strb,
    input  logic                   i_base_w_last,
    output logic                   o_base_b_valid,
    output logic                   o_base_b_error,
    // ring writer
    input  logic                   i_ring_aw_valid,
    output logic                   o_ring_aw_ready,
    input  addr_t                  i_ring_aw_addr,
    input  logic  [ AXI_LEN_W-1:0] i_ring_aw_len,
    input  logic                   i_ring_w_valid,
    output logic                   o_ring_w_ready,
    input  logic  [AXI_DATA_W-1:0] i_ring_w_data,
    input  logic  [AXI_STRB_W-1:0] i_ring_w_strb,
    input  logic                   i_ring_w_last,
    output logic                   o_ring_b_valid,
    output logic                   o_ring_b_error,
    // AXI write channels
    output logic                   o_axi_awvalid,
    input  logic                   i_axi_awready,
    output addr_t                  o_axi_awaddr,
    output logic  [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic                   o_axi_wvalid,
    input  logic                   i_axi_wready,
    output logic  [AXI_DATA_W-1:0] o_axi_wdata,
    output logic  [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                   o_axi_wlast,
    input  logic                   i_axi_bvalid,
    output logic                   o_axi_bready,
    input  logic  [  AXI_ID_W-1:0] i_axi_bid,
    input  logic  [           1:0] i_axi_bresp
);

  // AW fields in the order of the slices' input concatenations.
  typedef struct packed {
    addr_t                addr;
    logic [AXI_LEN_W-1:0] len;
  } aw_word_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_word_t;

  // ADDRESS SLICES
  logic     base_aw_valid;
  logic     base_aw_ready;
  aw_word_t base_aw;
  logic     ring_aw_valid;
  logic     ring_aw_ready;
  aw_word_t ring_aw;

  skr_skid #(
      .WIDTH($bits(aw_word_t))
  ) u_base_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_base_aw_valid),
      .o_ready(o_base_aw_ready),
      .i_data ({i_base_aw_addr, i_base_aw_len}),
      .o_valid(base_aw_valid),
      .i_ready(base_aw_ready),
      .o_data (base_aw)
  );

  skr_skid #(
      .WIDTH($bits(aw_word_t))
  ) u_ring_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_ring_aw_valid),
      .o_ready(o_ring_aw_ready),
      .i_data ({i_ring_aw_addr, i_ring_aw_len}),
      .o_valid(ring_aw_valid),
      .i_ready(ring_aw_ready),
      .o_data (ring_aw)
  );

  // ARBITER
  // Beats of both writers pass the core on to one W slice, so the writers' W
  // ready comes from the core's burst order and the slice's own ready, all flops.
  logic    w_valid;
  logic    w_ready;
  w_word_t w_word;
  logic    base_b_valid;
  logic    base_b_error;
  logic    ring_b_valid;
  logic    ring_b_error;

  skr_axi_wr_core #(
      .MAX_BURSTS(MAX_BURSTS)
  ) u_core (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_base_aw_valid(base_aw_valid),
      .o_base_aw_ready(base_aw_ready),
      .i_base_aw_addr (base_aw.addr),
      .i_base_aw_len  (base_aw.len),
      .i_base_w_valid (i_base_w_valid),
      .o_base_w_ready (o_base_w_ready),
      .i_base_w_data  (i_base_w_data),
      .i_base_w_strb  (i_base_w_strb),
      .i_base_w_last  (i_base_w_last),
      .o_base_b_valid (base_b_valid),
      .o_base_b_error (base_b_error),
      .i_ring_aw_valid(ring_aw_valid),
      .o_ring_aw_ready(ring_aw_ready),
      .i_ring_aw_addr (ring_aw.addr),
      .i_ring_aw_len  (ring_aw.len),
      .i_ring_w_valid (i_ring_w_valid),
      .o_ring_w_ready (o_ring_w_ready),
      .i_ring_w_data  (i_ring_w_data),
      .i_ring_w_strb  (i_ring_w_strb),
      .i_ring_w_last  (i_ring_w_last),
      .o_ring_b_valid (ring_b_valid),
      .o_ring_b_error (ring_b_error),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_wvalid   (w_valid),
      .i_axi_wready   (w_ready),
      .o_axi_wdata    (w_word.data),
      .o_axi_wstrb    (w_word.strb),
      .o_axi_wlast    (w_word.last),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp)
  );

  // W SLICE
  w_word_t axi_w;

  skr_skid #(
      .WIDTH($bits(w_word_t))
  ) u_w (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(w_valid),
      .o_ready(w_ready),
      .i_data (w_word),
      .o_valid(o_axi_wvalid),
      .i_ready(i_axi_wready),
      .o_data (axi_w)
  );

  assign o_axi_wdata = axi_w.data;
  assign o_axi_wstrb = axi_w.strb;
  assign o_axi_wlast = axi_w.last;

  // RESPONSES
  logic base_b_valid_r;
  logic ring_b_valid_r;
  logic base_b_error_r;
  logic ring_b_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_b_valid_r <= 1'b0;
      ring_b_valid_r <= 1'b0;
    end else begin
      base_b_valid_r <= base_b_valid;
      ring_b_valid_r <= ring_b_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    base_b_error_r <= base_b_error;
    ring_b_error_r <= ring_b_error;
  end

  assign o_base_b_valid = base_b_valid_r;
  assign o_base_b_error = base_b_error_r;
  assign o_ring_b_valid = ring_b_valid_r;
  assign o_ring_b_error = ring_b_error_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_base_b_valid && o_ring_b_valid))
  else $error("skr_axi_wr_arb: one response passed to both writers");

  a_response_follows_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_base_b_valid || o_ring_b_valid |-> $past(
      i_axi_bvalid && o_axi_bready
  ))
  else $error("skr_axi_wr_arb: response with no handshake on B");
`endif

endmodule
