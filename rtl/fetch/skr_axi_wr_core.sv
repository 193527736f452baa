// Write arbiter core: grants, burst order and response routing, ports unregistered.
module skr_axi_wr_core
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

  localparam int unsigned W_ORDER_DEPTH = 4;
  localparam logic OWNER_BASE = 1'b0;
  localparam logic OWNER_RING = 1'b1;

  // ADDRESS ARBITRATION
  logic                  awvalid_r;
  addr_t                 awaddr_r;
  logic  [AXI_LEN_W-1:0] awlen_r;
  logic                  last_owner_r;  // owner of the last granted burst
  logic                  aw_slot_free;
  logic                  grant_base;
  logic                  grant_ring;
  logic                  grant;
  logic                  w_order_full;
  logic                  b_order_full;

  assign aw_slot_free = (!awvalid_r || i_axi_awready) && !w_order_full && !b_order_full;

  // Alternate when both writers wait.
  always_comb begin
    grant_base = 1'b0;
    grant_ring = 1'b0;
    if (aw_slot_free) begin
      if (i_base_aw_valid && i_ring_aw_valid) begin
        grant_base = (last_owner_r == OWNER_RING);
        grant_ring = (last_owner_r == OWNER_BASE);
      end else begin
        grant_base = i_base_aw_valid;
        grant_ring = i_ring_aw_valid;
      end
    end
  end

  assign grant = grant_base || grant_ring;
  assign o_base_aw_ready = grant_base;
  assign o_ring_aw_ready = grant_ring;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r    <= 1'b0;
      last_owner_r <= OWNER_RING;
    end else begin
      if (grant) begin
        awvalid_r    <= 1'b1;
        last_owner_r <= grant_ring;
      end else if (i_axi_awready) begin
        awvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant) begin
      awaddr_r <= grant_ring ? i_ring_aw_addr : i_base_aw_addr;
      awlen_r  <= grant_ring ? i_ring_aw_len : i_base_aw_len;
    end
  end

  assign o_axi_awvalid = awvalid_r;
  assign o_axi_awaddr  = awaddr_r;
  assign o_axi_awlen   = awlen_r;

  // BURST ORDER
  logic w_order_empty;
  logic w_owner;
  logic w_done;
  logic b_order_empty;
  logic b_owner;
  logic b_done;

  // Occupancy counts are not needed here.
  /* verilator lint_off PINCONNECTEMPTY */
  skr_fifo #(
      .DEPTH(W_ORDER_DEPTH),
      .WIDTH(1)
  ) u_w_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (grant),
      .i_data (grant_ring),
      .o_full (w_order_full),
      .i_pop  (w_done),
      .o_data (w_owner),
      .o_empty(w_order_empty),
      .o_count()
  );

  skr_fifo #(
      .DEPTH(MAX_BURSTS),
      .WIDTH(1)
  ) u_b_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (grant),
      .i_data (grant_ring),
      .o_full (b_order_full),
      .i_pop  (b_done),
      .o_data (b_owner),
      .o_empty(b_order_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WRITE DATA
  // Beats pass straight through, so a writer that holds its data sends at full rate.
  always_comb begin
    o_axi_wvalid = 1'b0;
    o_axi_wdata  = i_base_w_data;
    o_axi_wstrb  = i_base_w_strb;
    o_axi_wlast  = i_base_w_last;
    if (!w_order_empty) begin
      if (w_owner == OWNER_RING) begin
        o_axi_wvalid = i_ring_w_valid;
        o_axi_wdata  = i_ring_w_data;
        o_axi_wstrb  = i_ring_w_strb;
        o_axi_wlast  = i_ring_w_last;
      end else begin
        o_axi_wvalid = i_base_w_valid;
      end
    end
  end

  assign o_base_w_ready = !w_order_empty && (w_owner == OWNER_BASE) && i_axi_wready;
  assign o_ring_w_ready = !w_order_empty && (w_owner == OWNER_RING) && i_axi_wready;
  assign w_done = o_axi_wvalid && i_axi_wready && o_axi_wlast;

  // WRITE RESPONSES
  logic b_error;

  // Responses are taken in every clock out of reset.
  assign o_axi_bready = i_rst_n;
  assign b_done = i_axi_bvalid && i_rst_n;
  assign b_error = (i_axi_bresp == AXI_RESP_SLVERR) || (i_axi_bresp == AXI_RESP_DECERR) ||
      (i_axi_bid != AXI_WRITE_ID);

  assign o_base_b_valid = b_done && (b_owner == OWNER_BASE);
  assign o_ring_b_valid = b_done && (b_owner == OWNER_RING);
  assign o_base_b_error = b_error;
  assign o_ring_b_error = b_error;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic aw_wait;
  logic w_wait;
  logic ring_aw_wait;
  logic [AXI_ADDR_W+AXI_LEN_W:0] aw_word;
  logic [AXI_DATA_W+AXI_STRB_W+1:0] w_word;
  logic [AXI_ADDR_W+AXI_LEN_W:0] ring_aw_word;

  assign aw_wait = awvalid_r && !i_axi_awready;
  assign w_wait = o_axi_wvalid && !i_axi_wready;
  assign ring_aw_wait = i_ring_aw_valid && !o_ring_aw_ready;
  assign aw_word = {awvalid_r, awaddr_r, awlen_r};
  assign w_word = {o_axi_wvalid, o_axi_wlast, o_axi_wstrb, o_axi_wdata};
  assign ring_aw_word = {i_ring_aw_valid, i_ring_aw_addr, i_ring_aw_len};

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && aw_wait |=> $stable(aw_word))
  else $error("skr_axi_wr_core: AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && w_wait |=> $stable(w_word))
  else $error("skr_axi_wr_core: W changed before it was accepted");

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> !w_order_empty)
  else $error("skr_axi_wr_core: W beat with no burst");

  a_b_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_done |-> !b_order_empty)
  else $error("skr_axi_wr_core: write response with no burst");

  a_writer_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && ring_aw_wait |=> $stable(
      ring_aw_word
  ))
  else $error("skr_axi_wr_core: ring writer AW changed before it was taken");
`endif

endmodule
