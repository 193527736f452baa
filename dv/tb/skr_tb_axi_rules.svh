// HANDSHAKE STABILITY
assert property (@(posedge i_clk) disable iff (!i_rst_n)
  i_rst_n && i_arvalid && !i_arready |=> i_arvalid && $stable(
    {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache, i_arprot, i_arqos}
))
else fail("AR changed or dropped before ARREADY");

assert property (@(posedge i_clk) disable iff (!i_rst_n)
  i_rst_n && i_awvalid && !i_awready |=> i_awvalid && $stable(
    {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache, i_awprot, i_awqos}
))
else fail("AW changed or dropped before AWREADY");

assert property (@(posedge i_clk) disable iff (!i_rst_n)
  i_rst_n && i_wvalid && !i_wready |=> i_wvalid && $stable(
    {i_wdata, i_wstrb, i_wlast}
))
else fail("W changed or dropped before WREADY");

// BURST SHAPE
assert property (@(posedge i_clk) disable iff (!i_rst_n)
  i_arvalid |-> i_arlen < AXI_MAX_BEATS && i_arsize == AXI_SIZE_16B &&
      i_arburst == AXI_BURST_INCR && i_araddr[3:0] == 0 &&
      {1'b0, i_araddr[11:0]} + 13'((i_arlen + 1) * 16) <= 13'(AXI_BOUNDARY))
else
  fail($sformatf(
       "bad read burst: addr 0x%010h len %0d size %0d burst %0d",
       i_araddr,
       i_arlen,
       i_arsize,
       i_arburst
       ));

assert property (@(posedge i_clk) disable iff (!i_rst_n)
  i_awvalid |-> i_awlen < AXI_MAX_BEATS && i_awsize == AXI_SIZE_16B &&
      i_awburst == AXI_BURST_INCR && i_awaddr[3:0] == 0 &&
      {1'b0, i_awaddr[11:0]} + 13'((i_awlen + 1) * 16) <= 13'(AXI_BOUNDARY))
else
  fail($sformatf(
       "bad write burst: addr 0x%010h len %0d size %0d burst %0d",
       i_awaddr,
       i_awlen,
       i_awsize,
       i_awburst
       ));

assert property (@(posedge i_clk) disable iff (!i_rst_n)
  i_arvalid |-> i_arid == AXI_READ_ID && !i_arlock && i_arcache == 4'b0011 &&
      i_arprot == 0 && i_arqos == 0)
else fail("AR attributes differ from ID 0, cache 0b0011, lock, prot and qos 0");

assert property (@(posedge i_clk) disable iff (!i_rst_n)
  i_awvalid |-> i_awid == AXI_WRITE_ID && !i_awlock && i_awcache == 4'b0011 &&
      i_awprot == 0 && i_awqos == 0)
else fail("AW attributes differ from ID 0, cache 0b0011, lock, prot and qos 0");

// RESET AND IDLE
assert property (@(posedge i_clk)
  !i_rst_n && !rst_n_past |-> !i_arvalid && !i_awvalid && !i_wvalid && !i_rready &&
      !i_bready && !i_pready && !i_irq)
else fail("an output is active while reset is held");

assert property (@(posedge i_clk) i_rst_n && rst_n_past |-> i_rready && i_bready && i_pready)
else fail("RREADY, BREADY or PREADY low out of reset");
