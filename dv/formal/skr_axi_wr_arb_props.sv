// Burst order, ownership and fairness properties of skr_axi_wr_arb.
module skr_axi_wr_arb_props
  import skr_pkg::*;
#(
    parameter  int unsigned MAX_BURSTS = 16,
    parameter  int unsigned W_BURSTS   = 4,                      // granted bursts owing beats
    localparam int unsigned PEND_W     = $clog2(MAX_BURSTS + 2)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_base_aw_valid,
    input  logic                   i_base_aw_ready,
    input  addr_t                  i_base_aw_addr,
    input  logic  [ AXI_LEN_W-1:0] i_base_aw_len,
    input  logic                   i_base_w_valid,
    input  logic                   i_base_w_ready,
    input  logic  [AXI_DATA_W-1:0] i_base_w_data,
    input  logic  [AXI_STRB_W-1:0] i_base_w_strb,
    input  logic                   i_base_w_last,
    input  logic                   i_base_b_valid,
    input  logic                   i_base_b_error,
    input  logic                   i_ring_aw_valid,
    input  logic                   i_ring_aw_ready,
    input  addr_t                  i_ring_aw_addr,
    input  logic  [ AXI_LEN_W-1:0] i_ring_aw_len,
    input  logic                   i_ring_w_valid,
    input  logic                   i_ring_w_ready,
    input  logic  [AXI_DATA_W-1:0] i_ring_w_data,
    input  logic  [AXI_STRB_W-1:0] i_ring_w_strb,
    input  logic                   i_ring_w_last,
    input  logic                   i_ring_b_valid,
    input  logic                   i_ring_b_error,
    input  logic                   i_axi_awvalid,
    input  logic                   i_axi_awready,
    input  addr_t                  i_axi_awaddr,
    input  logic  [ AXI_LEN_W-1:0] i_axi_awlen,
    input  logic                   i_axi_wvalid,
    input  logic                   i_axi_wready,
    input  logic  [AXI_DATA_W-1:0] i_axi_wdata,
    input  logic  [AXI_STRB_W-1:0] i_axi_wstrb,
    input  logic                   i_axi_wlast,
    input  logic                   i_axi_bvalid,
    input  logic                   i_axi_bready,
    input  logic  [  AXI_ID_W-1:0] i_axi_bid,
    input  logic  [           1:0] i_axi_bresp,
    input  logic                   i_pick,           // follow the burst granted in this clock
    output logic  [    PEND_W-1:0] o_pend_aw,        // granted bursts not yet on AW
    output logic  [    PEND_W-1:0] o_pend_w,         // granted bursts without their last beat
    output logic  [    PEND_W-1:0] o_pend_b          // granted bursts without a response
);

  localparam logic OWNER_BASE = 1'b0;
  localparam logic OWNER_RING = 1'b1;

  // HANDSHAKES
  logic base_grant;
  logic ring_grant;
  logic grant;
  logic aw_sent;
  logic w_beat;
  logic w_done;
  logic b_done;

  assign base_grant = i_base_aw_valid && i_base_aw_ready;
  assign ring_grant = i_ring_aw_valid && i_ring_aw_ready;
  assign grant = base_grant || ring_grant;
  assign aw_sent = i_axi_awvalid && i_axi_awready;
  assign w_beat = i_axi_wvalid && i_axi_wready;
  assign w_done = w_beat && i_axi_wlast;
  assign b_done = i_axi_bvalid && i_axi_bready;

  // OUTSTANDING BURSTS
  logic [PEND_W-1:0] pend_aw_r;
  logic [PEND_W-1:0] pend_w_r;
  logic [PEND_W-1:0] pend_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_aw_r <= '0;
      pend_w_r  <= '0;
      pend_b_r  <= '0;
    end else begin
      pend_aw_r <= pend_aw_r + PEND_W'(grant) - PEND_W'(aw_sent);
      pend_w_r  <= pend_w_r + PEND_W'(grant) - PEND_W'(w_done);
      pend_b_r  <= pend_b_r + PEND_W'(grant) - PEND_W'(b_done);
    end
  end

  assign o_pend_aw = pend_aw_r;
  assign o_pend_w  = pend_w_r;
  assign o_pend_b  = pend_b_r;

  // CHOSEN BURST
  // One granted burst is followed through AW, W and B with the number of bursts ahead
  // of it on each channel. The pick is free, so every burst is covered.
  logic                  follow_r;
  logic                  owner_r;
  addr_t                 addr_r;
  logic  [AXI_LEN_W-1:0] len_r;
  logic                  aw_wait_r;
  logic                  w_wait_r;
  logic  [   PEND_W-1:0] aw_ahead_r;
  logic  [   PEND_W-1:0] w_ahead_r;
  logic  [   PEND_W-1:0] b_ahead_r;
  logic  [AXI_LEN_W-1:0] beats_r;
  logic                  start;
  logic                  aw_turn;
  logic                  w_turn;
  logic                  b_turn;

  assign start   = i_pick && grant && !follow_r;
  assign aw_turn = follow_r && aw_wait_r && (aw_ahead_r == '0);
  assign w_turn  = follow_r && w_wait_r && (w_ahead_r == '0);
  assign b_turn  = follow_r && (b_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      follow_r  <= 1'b0;
      aw_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
    end else if (start) begin
      follow_r   <= 1'b1;
      aw_wait_r  <= 1'b1;
      w_wait_r   <= 1'b1;
      owner_r    <= ring_grant;
      addr_r     <= ring_grant ? i_ring_aw_addr : i_base_aw_addr;
      len_r      <= ring_grant ? i_ring_aw_len : i_base_aw_len;
      aw_ahead_r <= pend_aw_r - PEND_W'(aw_sent);
      w_ahead_r  <= pend_w_r - PEND_W'(w_done);
      b_ahead_r  <= pend_b_r - PEND_W'(b_done);
      beats_r    <= '0;
    end else if (follow_r) begin
      if (aw_sent) begin
        if (aw_turn) aw_wait_r <= 1'b0;
        else aw_ahead_r <= aw_ahead_r - 1'b1;
      end
      if (w_turn && w_beat) beats_r <= beats_r + 1'b1;
      if (w_done) begin
        if (w_turn) w_wait_r <= 1'b0;
        else if (w_wait_r) w_ahead_r <= w_ahead_r - 1'b1;
      end
      if (b_done) begin
        if (b_turn) follow_r <= 1'b0;
        else b_ahead_r <= b_ahead_r - 1'b1;
      end
    end
  end

  // FAIRNESS
  // A writer that waits while the other is granted must win the next grant.
  logic base_passed_r;
  logic ring_passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_passed_r <= 1'b0;
      ring_passed_r <= 1'b0;
    end else begin
      if (base_grant) base_passed_r <= 1'b0;
      else if (ring_grant && i_base_aw_valid) base_passed_r <= 1'b1;
      if (ring_grant) ring_passed_r <= 1'b0;
      else if (base_grant && i_ring_aw_valid) ring_passed_r <= 1'b1;
    end
  end

  // A request waits only while the address register is busy or a burst limit is reached.
  logic room;

  assign room = ((pend_aw_r == '0) || i_axi_awready) && (pend_w_r < PEND_W'(W_BURSTS)) &&
      (pend_b_r < PEND_W'(MAX_BURSTS));

  // EXPECTED OUTPUTS
  logic                  owner_w_ready;
  logic                  other_w_ready;
  logic [AXI_DATA_W-1:0] owner_w_data;
  logic [AXI_STRB_W-1:0] owner_w_strb;
  logic                  owner_w_last;
  logic                  owner_b_valid;
  logic                  other_b_valid;
  logic                  b_error;

  assign owner_w_ready = (owner_r == OWNER_RING) ? i_ring_w_ready : i_base_w_ready;
  assign other_w_ready = (owner_r == OWNER_RING) ? i_base_w_ready : i_ring_w_ready;
  assign owner_w_data = (owner_r == OWNER_RING) ? i_ring_w_data : i_base_w_data;
  assign owner_w_strb = (owner_r == OWNER_RING) ? i_ring_w_strb : i_base_w_strb;
  assign owner_w_last = (owner_r == OWNER_RING) ? i_ring_w_last : i_base_w_last;
  assign owner_b_valid = (owner_r == OWNER_RING) ? i_ring_b_valid : i_base_b_valid;
  assign other_b_valid = (owner_r == OWNER_RING) ? i_base_b_valid : i_ring_b_valid;
  assign b_error = i_axi_bresp[1] || (i_axi_bid != AXI_WRITE_ID);

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (i_axi_awvalid == (pend_aw_r != '0));
      assert (pend_aw_r <= PEND_W'(1));
      assert (!aw_turn || !aw_sent || ((i_axi_awaddr == addr_r) && (i_axi_awlen == len_r)));
      assert (!w_beat || (pend_w_r != '0));
      assert (!w_turn || (!other_w_ready && (owner_w_ready == i_axi_wready)));
      assert (!w_turn || !i_axi_wvalid ||
              ((i_axi_wdata == owner_w_data) && (i_axi_wstrb == owner_w_strb) &&
               (i_axi_wlast == owner_w_last)));
      assert (!w_turn || !w_beat || (i_axi_wlast == (beats_r == len_r)));
      assert (!b_turn || !b_done || (owner_b_valid && !other_b_valid));
      assert ((32'(i_base_b_valid) + 32'(i_ring_b_valid)) == 32'(b_done));
      assert (!b_done || ((i_base_b_error == b_error) && (i_ring_b_error == b_error)));
      assert (!(base_grant && i_ring_aw_valid && ring_passed_r));
      assert (!(ring_grant && i_base_aw_valid && base_passed_r));
      assert (!((i_base_aw_valid || i_ring_aw_valid) && room) || grant);
      cover (w_turn && w_done && (len_r == AXI_LEN_W'(3)) && !aw_wait_r);
      cover (b_turn && b_done && (owner_r == OWNER_RING) && (pend_b_r == PEND_W'(MAX_BURSTS)));
      cover (ring_grant && ring_passed_r);
      cover (w_turn && w_done && aw_wait_r);
    end
  end
`else
  a_aw_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_awvalid == (pend_aw_r != '0) && pend_aw_r <= PEND_W'(1))
  else $error("skr_axi_wr_arb_props: AW not sent exactly once per grant");

  a_aw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_turn && aw_sent |-> i_axi_awaddr == addr_r && i_axi_awlen == len_r)
  else $error("skr_axi_wr_arb_props: AW out of grant order");

  a_w_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_beat |-> pend_w_r != '0)
  else $error("skr_axi_wr_arb_props: W beat with no granted burst");

  a_w_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_turn |-> !other_w_ready && owner_w_ready == i_axi_wready)
  else $error("skr_axi_wr_arb_props: W beats of another writer interleaved");

  a_w_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_turn && i_axi_wvalid |-> i_axi_wdata == owner_w_data &&
      i_axi_wstrb == owner_w_strb && i_axi_wlast == owner_w_last)
  else $error("skr_axi_wr_arb_props: W beat differs from its writer's");

  a_w_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_turn && w_beat |-> i_axi_wlast == (beats_r == len_r))
  else $error("skr_axi_wr_arb_props: burst beats differ from its length");

  a_b_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_turn && b_done |-> owner_b_valid && !other_b_valid)
  else $error("skr_axi_wr_arb_props: response went to the wrong writer");

  a_b_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(i_base_b_valid) + 32'(i_ring_b_valid) == 32'(b_done))
  else $error("skr_axi_wr_arb_props: response not passed to exactly one writer");

  a_b_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_done |-> i_base_b_error == b_error && i_ring_b_error == b_error)
  else $error("skr_axi_wr_arb_props: response error flag wrong");

  a_fair_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(base_grant && i_ring_aw_valid && ring_passed_r))
  else $error("skr_axi_wr_arb_props: ring writer passed over twice");

  a_fair_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ring_grant && i_base_aw_valid && base_passed_r))
  else $error("skr_axi_wr_arb_props: base writer passed over twice");

  a_grant_when_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_base_aw_valid || i_ring_aw_valid) && room |-> grant)
  else $error("skr_axi_wr_arb_props: request left waiting with room for it");
`endif

endmodule
