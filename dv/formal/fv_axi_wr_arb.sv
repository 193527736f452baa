// Proof environment of the write arbiter core: two free writers and a free AXI subordinate.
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

  // WRITERS
  logic base_aw_ready;
  logic base_w_ready;
  logic base_w_last;
  logic base_b_valid;
  logic base_b_error;
  logic ring_aw_ready;
  logic ring_w_ready;
  logic ring_w_last;
  logic ring_b_valid;
  logic ring_b_error;

  fv_wr_source u_base (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_aw_valid(i_base_aw_valid),
      .i_aw_ready(base_aw_ready),
      .i_aw_addr (i_base_aw_addr),
      .i_aw_len  (i_base_aw_len),
      .i_w_valid (i_base_w_valid),
      .i_w_ready (base_w_ready),
      .i_w_data  (i_base_w_data),
      .i_w_strb  (i_base_w_strb),
      .o_w_last  (base_w_last)
  );

  fv_wr_source u_ring (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_aw_valid(i_ring_aw_valid),
      .i_aw_ready(ring_aw_ready),
      .i_aw_addr (i_ring_aw_addr),
      .i_aw_len  (i_ring_aw_len),
      .i_w_valid (i_ring_w_valid),
      .i_w_ready (ring_w_ready),
      .i_w_data  (i_ring_w_data),
      .i_w_strb  (i_ring_w_strb),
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

  skr_axi_wr_core #(
      .MAX_BURSTS(MAX_BURSTS)
  ) u_arb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_base_aw_valid(i_base_aw_valid),
      .o_base_aw_ready(base_aw_ready),
      .i_base_aw_addr (i_base_aw_addr),
      .i_base_aw_len  (i_base_aw_len),
      .i_base_w_valid (i_base_w_valid),
      .o_base_w_ready (base_w_ready),
      .i_base_w_data  (i_base_w_data),
      .i_base_w_strb  (i_base_w_strb),
      .i_base_w_last  (base_w_last),
      .o_base_b_valid (base_b_valid),
      .o_base_b_error (base_b_error),
      .i_ring_aw_valid(i_ring_aw_valid),
      .o_ring_aw_ready(ring_aw_ready),
      .i_ring_aw_addr (i_ring_aw_addr),
      .i_ring_aw_len  (i_ring_aw_len),
      .i_ring_w_valid (i_ring_w_valid),
      .o_ring_w_ready (ring_w_ready),
      .i_ring_w_data  (i_ring_w_data),
      .i_ring_w_strb  (i_ring_w_strb),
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
      .i_base_aw_valid(i_base_aw_valid),
      .i_base_aw_ready(base_aw_ready),
      .i_base_aw_addr (i_base_aw_addr),
      .i_base_aw_len  (i_base_aw_len),
      .i_base_w_valid (i_base_w_valid),
      .i_base_w_ready (base_w_ready),
      .i_base_w_data  (i_base_w_data),
      .i_base_w_strb  (i_base_w_strb),
      .i_base_w_last  (base_w_last),
      .i_base_b_valid (base_b_valid),
      .i_base_b_error (base_b_error),
      .i_ring_aw_valid(i_ring_aw_valid),
      .i_ring_aw_ready(ring_aw_ready),
      .i_ring_aw_addr (i_ring_aw_addr),
      .i_ring_aw_len  (i_ring_aw_len),
      .i_ring_w_valid (i_ring_w_valid),
      .i_ring_w_ready (ring_w_ready),
      .i_ring_w_data  (i_ring_w_data),
      .i_ring_w_strb  (i_ring_w_strb),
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
  fv_axi_wr_env #(
      .COUNT_OPEN(1'b0)
  ) u_env (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_aw_take(axi_awvalid && i_axi_awready),
      .i_w_end  (axi_wvalid && i_axi_wready && axi_wlast),
      .i_w_ready(i_axi_wready),
      .i_b_valid(i_axi_bvalid),
      .i_w_open (1'b1),
      .i_b_open ((pend_b > pend_aw) && (pend_b > pend_w)),
      .o_init   ()
  );

  // INDUCTION INVARIANTS
  // The order queues, the writers' length queues and the arbiter's registers are tied
  // to the property model here, so that the proof closes by induction at a small depth.
  // The queue positions wrap by truncation, which needs queues of four entries.
  localparam int unsigned ORDER_DEPTH = 4;

  typedef logic [1:0] slot_t;

  function automatic slot_t slot_after(input slot_t slot, input int unsigned steps);
    return slot_t'(32'(slot) + steps);
  endfunction

  logic        [ORDER_DEPTH-1:0] w_owner;  // W queue from its head
  logic        [ORDER_DEPTH-1:0] b_owner;  // B queue from its head
  int unsigned                   w_count;
  int unsigned                   b_count;
  int unsigned                   base_queued;
  int unsigned                   ring_queued;
  int unsigned                   same_ahead;  // bursts of the chosen owner ahead of it on W

  always_comb begin
    w_count = 32'(u_arb.u_w_order.count_r);
    b_count = 32'(u_arb.u_b_order.count_r);
    base_queued = 0;
    ring_queued = 0;
    same_ahead = 0;
    for (int unsigned pos = 0; pos < ORDER_DEPTH; pos++) begin
      w_owner[pos] = u_arb.u_w_order.g_flops.mem[slot_after(u_arb.u_w_order.g_flops.rd_ptr_r, pos)];
      b_owner[pos] = u_arb.u_b_order.g_flops.mem[slot_after(u_arb.u_b_order.g_flops.rd_ptr_r, pos)];
      if (pos < w_count) begin
        if (w_owner[pos]) ring_queued++;
        else base_queued++;
        if ((pos < 32'(u_props.w_ahead_r)) && (w_owner[pos] == u_props.owner_r)) same_ahead++;
      end
    end
  end

  logic                 chosen_beat_zero;
  logic [AXI_LEN_W-1:0] chosen_len;
  logic [AXI_LEN_W-1:0] chosen_beat;

  always_comb begin
    if (u_props.owner_r) begin
      chosen_len  = u_ring.len_r[same_ahead[1:0]];
      chosen_beat = u_ring.beat_r;
    end else begin
      chosen_len  = u_base.len_r[same_ahead[1:0]];
      chosen_beat = u_base.beat_r;
    end
    chosen_beat_zero = (u_props.w_ahead_r == '0) || (u_props.beats_r == '0);
  end

  initial begin
    assert (MAX_BURSTS == ORDER_DEPTH);
  end

  always_comb begin
    if (i_rst_n) begin
      // queues
      assert (w_count == 32'(pend_w));
      assert (b_count == 32'(pend_b));
      assert ((pend_w <= pend_b) && (b_count <= ORDER_DEPTH));
      assert (u_arb.u_w_order.g_flops.wr_ptr_r == slot_after(
          u_arb.u_w_order.g_flops.rd_ptr_r, w_count
      ));
      assert (u_arb.u_b_order.g_flops.wr_ptr_r == slot_after(
          u_arb.u_b_order.g_flops.rd_ptr_r, b_count
      ));
      for (int unsigned pos = 0; pos < ORDER_DEPTH; pos++) begin
        if (pos < w_count) assert (w_owner[pos] == b_owner[pos+b_count-w_count]);
      end

      // writers
      assert (32'(u_base.count_r) == base_queued);
      assert (32'(u_ring.count_r) == ring_queued);
      if ((w_count == 0) || w_owner[0]) assert (u_base.beat_r == '0);
      if ((w_count == 0) || !w_owner[0]) assert (u_ring.beat_r == '0);
      if (u_base.count_r != '0) assert (u_base.beat_r <= u_base.len_r[0]);
      if (u_ring.count_r != '0) assert (u_ring.beat_r <= u_ring.len_r[0]);

      // address register and fairness
      if (u_props.base_passed_r) assert (u_arb.last_owner_r == 1'b1);
      if (u_props.ring_passed_r) assert (u_arb.last_owner_r == 1'b0);

      // chosen burst
      if (u_props.follow_r) begin
        assert (32'(u_props.b_ahead_r) < b_count);
        assert (b_owner[u_props.b_ahead_r[1:0]] == u_props.owner_r);
        if (u_props.w_wait_r) begin
          assert (32'(u_props.w_ahead_r) < w_count);
          assert (32'(u_props.b_ahead_r) == b_count - w_count + 32'(u_props.w_ahead_r));
          assert (chosen_len == u_props.len_r);
          assert (chosen_beat_zero);
          if (u_props.w_ahead_r == '0) assert (chosen_beat == u_props.beats_r);
        end else begin
          assert (32'(u_props.b_ahead_r) < b_count - w_count);
        end
        if (u_props.aw_wait_r) begin
          assert ((u_props.aw_ahead_r == '0) && (pend_aw == 1));
          assert (32'(u_props.b_ahead_r) == b_count - 1);
          assert ((u_arb.awaddr_r == u_props.addr_r) && (u_arb.awlen_r == u_props.len_r));
          if (u_props.w_wait_r) assert (32'(u_props.w_ahead_r) == w_count - 1);
        end
      end
    end
  end

endmodule
