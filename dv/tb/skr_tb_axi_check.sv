module skr_tb_axi_check
  import skr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_arvalid,
    input logic                 i_arready,
    input logic  [AXI_ID_W-1:0] i_arid,
    input addr_t                i_araddr,
    input logic  [         7:0] i_arlen,
    input logic  [         2:0] i_arsize,
    input logic  [         1:0] i_arburst,
    input logic                 i_arlock,
    input logic  [         3:0] i_arcache,
    input logic  [         2:0] i_arprot,
    input logic  [         3:0] i_arqos,
    input logic                 i_rvalid,
    input logic                 i_rready,
    input logic                 i_rlast,

    input logic                   i_awvalid,
    input logic                   i_awready,
    input logic  [  AXI_ID_W-1:0] i_awid,
    input addr_t                  i_awaddr,
    input logic  [           7:0] i_awlen,
    input logic  [           2:0] i_awsize,
    input logic  [           1:0] i_awburst,
    input logic                   i_awlock,
    input logic  [           3:0] i_awcache,
    input logic  [           2:0] i_awprot,
    input logic  [           3:0] i_awqos,
    input logic                   i_wvalid,
    input logic                   i_wready,
    input logic  [AXI_DATA_W-1:0] i_wdata,
    input logic  [AXI_STRB_W-1:0] i_wstrb,
    input logic                   i_wlast,
    input logic                   i_bvalid,
    input logic                   i_bready,

    input logic i_pready,
    input logic i_irq,
    input logic i_quiet    // no request may be issued
);

  // WINDOWS OF THE RUNNING FRAME
  bit          windows_on = 0;
  longint      ring_base = 0;
  int          ring_size = 0;
  int          record_bytes = REC_BYTES;
  int          octaves = 1;
  int          frame_w = 0;
  int          frame_h = 0;
  longint      base_addr                                                    [1:3];
  longint      base_pitch                                                   [1:3];

  int unsigned errors = 0;
  longint      ring_bursts = 0;
  longint      split_records = 0;  // second bursts of records split at 4 KB
  longint      base_bursts = 0;
  int          reads_outstanding = 0;
  int          most_reads_outstanding = 0;

  typedef struct {
    longint addr;
    int     len;
    int     region;  // 0 ring, o for the base of octave o, -1 none
  } burst_t;

  burst_t                  address_queue    [$];
  int                      beat_lengths     [$];  // W bursts closed by WLAST, in beats
  logic   [AXI_STRB_W-1:0] strobe_queue     [$];
  int                      w_beat = 0;
  int                      checked_beat = 0;
  logic                    rst_n_past = 1;

  function automatic void fail(string message);
    errors++;
    $display("ERROR: axi check at cycle time %0t: %s", $time, message);
  endfunction

  // REGIONS
  function automatic longint base_end(int octave);
    return base_addr[octave] + (longint'(frame_h >> octave) - 1) * base_pitch[octave] +
        2 * longint'(frame_w >> octave);
  endfunction

  function automatic int region_of(longint addr, int len);
    longint last = addr + 16 * (len + 1) - 1;
    if (addr >= ring_base && last < ring_base + longint'(ring_size) * record_bytes) return 0;
    for (int octave = 1; octave < octaves; octave++)
    if (addr >= base_addr[octave] && addr < base_end(octave) && last < base_end(octave) + 16)
      return octave;
    return -1;
  endfunction

  function automatic void check_write_address(burst_t burst);
    longint offset;
    longint record;
    if (!windows_on) return;
    if (burst.region < 0) begin
      fail($sformatf(
           "write burst at 0x%010h, %0d beats, outside the ring and base buffers",
           burst.addr,
           burst.len + 1
           ));
      return;
    end
    if (burst.region > 0) begin
      base_bursts++;
      return;
    end

    // record alignment
    ring_bursts++;
    offset = burst.addr - ring_base;
    record = offset / record_bytes;
    if (offset % record_bytes != 0) begin
      if (burst.addr % AXI_BOUNDARY != 0)
        fail($sformatf("ring burst at 0x%010h starts inside record %0d", burst.addr, record));
      else split_records++;
    end
    if (burst.addr + 16 * (burst.len + 1) > ring_base + (record + 1) * record_bytes)
      fail($sformatf(
           "ring burst at 0x%010h, %0d beats, runs past the end of record %0d",
           burst.addr,
           burst.len + 1,
           record
           ));
  endfunction

  function automatic void check_write_beat(burst_t burst, int beat, logic [AXI_STRB_W-1:0] strb);
    longint addr = burst.addr + 16 * beat;
    if (!windows_on || burst.region < 0) return;
    if (burst.region == 0) begin
      if (strb != '1) fail($sformatf("record beat at 0x%010h has strobes 0x%04h", addr, strb));
      return;
    end
    for (int byte_index = 0; byte_index < AXI_STRB_W; byte_index++) begin
      longint relative = addr + byte_index - base_addr[burst.region];
      if (!strb[byte_index]) continue;
      if (relative < 0 || relative / base_pitch[burst.region] >= (frame_h >> burst.region) ||
          relative % base_pitch[burst.region] >= 2 * (frame_w >> burst.region)) begin
        fail($sformatf(
             "base write of octave %0d strobes byte 0x%010h outside its pixels",
             burst.region,
             addr + byte_index
             ));
        break;
      end
    end
  endfunction

  // BURSTS AND BEATS
  always @(posedge i_clk) begin
    burst_t burst;
    rst_n_past <= i_rst_n;
    if (!i_rst_n) begin
      address_queue.delete();
      beat_lengths.delete();
      strobe_queue.delete();
      w_beat = 0;
      checked_beat = 0;
      reads_outstanding = 0;
    end else begin
      if (i_arvalid && i_arready) reads_outstanding++;
      if (i_rvalid && i_rready && i_rlast) reads_outstanding--;
      if (reads_outstanding > most_reads_outstanding) most_reads_outstanding = reads_outstanding;
      if (reads_outstanding > AXI_MAX_READS)
        fail($sformatf("%0d read bursts outstanding", reads_outstanding));
      if (reads_outstanding < 0) fail("R beat with RLAST and no read outstanding");

      if (i_awvalid && i_awready) begin
        burst.addr = longint'(i_awaddr);
        burst.len = int'(i_awlen);
        burst.region = region_of(burst.addr, burst.len);
        check_write_address(burst);
        address_queue.push_back(burst);
      end
      if (i_wvalid && i_wready) begin
        strobe_queue.push_back(i_wstrb);
        w_beat++;
        if (i_wlast) begin
          beat_lengths.push_back(w_beat);
          w_beat = 0;
        end
      end

      // Pair W beats with their addresses, which may arrive later.
      while (address_queue.size() > 0 && strobe_queue.size() > 0) begin
        check_write_beat(address_queue[0], checked_beat, strobe_queue.pop_front());
        checked_beat++;
        if (checked_beat > address_queue[0].len + 1)
          fail($sformatf("burst at 0x%010h has more W beats than AWLEN + 1", address_queue[0].addr
               ));
        if (beat_lengths.size() > 0 && checked_beat == beat_lengths[0]) begin
          if (beat_lengths[0] != address_queue[0].len + 1)
            fail($sformatf(
                 "WLAST on beat %0d of a burst of %0d beats at 0x%010h",
                 beat_lengths[0],
                 address_queue[0].len + 1,
                 address_queue[0].addr
                 ));
          void'(beat_lengths.pop_front());
          void'(address_queue.pop_front());
          checked_beat = 0;
        end
      end
    end
  end

  // HANDSHAKE STABILITY
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !i_arready |=> i_arvalid && $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache, i_arprot, i_arqos}
  ))
  else fail("AR changed or dropped before ARREADY");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !i_awready |=> i_awvalid && $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache, i_awprot, i_awqos}
  ))
  else fail("AW changed or dropped before AWREADY");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !i_wready |=> i_wvalid && $stable(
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

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_quiet |-> !i_arvalid && !i_awvalid && !i_wvalid)
  else fail("AXI request while the engine must be idle");

endmodule
