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

  localparam int REGION_NONE = -1;
  localparam int REGION_RING = 0;  // 1 to 3 are the base buffers of those octaves
  localparam int REGION_STAGE = 4;
  localparam int REGION_INPUT = 5;

  // WINDOWS OF THE RUNNING FRAME
  bit          windows_on = 0;
  longint      ring_base = 0;
  int          ring_size = 0;
  longint      stage_base = 0;
  int          stage_records = 0;  // staging capacity
  longint      in_addr = 0;
  longint      in_pitch = 0;
  int          in_bytes = 1;  // per pixel
  int          record_bytes = REC_BYTES;
  int          octaves = 1;
  int          frame_w = 0;
  int          frame_h = 0;
  longint      base_addr                                                    [1:3];
  longint      base_pitch                                                   [1:3];

  // PASS AND PHASE
  // Stripe reads of the input or of base buffer o open pass o, and a
  // staging read shows that its merge phase has begun. Write responses come
  // in address order, so the regions of the writes still owed one are known.
  int          pass = 0;
  bit          merging = 0;
  bit          ring_written = 0;  // in this pass
  int          merges_seen = 0;
  int          response_regions                                             [  $];
  int          read_regions                                                 [  $];

  int unsigned errors = 0;
  longint      ring_bursts = 0;
  longint      split_records = 0;  // second bursts of records split at 4 KB
  longint      base_bursts = 0;
  longint      stage_bursts = 0;
  longint      stage_reads = 0;
  int          reads_outstanding = 0;
  int          most_reads_outstanding = 0;

  typedef struct {
    longint addr;
    int     len;
    int     region;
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
  // Byte ranges [start, end). A base row holds 2 W_o bytes, and its last
  // beat may reach past them with those strobes clear.
  function automatic longint region_start(int region);
    case (region)
      REGION_RING:  return ring_base;
      REGION_STAGE: return stage_base;
      REGION_INPUT: return in_addr;
      default:      return base_addr[region];
    endcase
  endfunction

  function automatic longint region_end(int region);
    case (region)
      REGION_RING: return ring_base + longint'(ring_size) * record_bytes;
      REGION_STAGE: return stage_base + longint'(stage_records) * record_bytes;
      REGION_INPUT: return in_addr + (longint'(frame_h) - 1) * in_pitch + in_bytes * frame_w;
      default:
      return base_addr[region] + (longint'(frame_h >> region) - 1) * base_pitch[region] +
          2 * longint'(frame_w >> region);
    endcase
  endfunction

  function automatic string region_name(int region);
    case (region)
      REGION_RING:  return "the ring";
      REGION_STAGE: return "the staging range";
      REGION_INPUT: return "the input image";
      REGION_NONE:  return "no region";
      default:      return $sformatf("the base buffer of octave %0d", region);
    endcase
  endfunction

  // The region that holds the first byte of a burst.
  function automatic int region_at(longint addr, bit reads);
    if (addr >= ring_base && addr < region_end(REGION_RING)) return REGION_RING;
    if (addr >= stage_base && addr < region_end(REGION_STAGE)) return REGION_STAGE;
    for (int octave = 1; octave < octaves; octave++)
    if (addr >= base_addr[octave] && addr < region_end(octave)) return octave;
    if (reads && addr >= in_addr && addr < region_end(REGION_INPUT)) return REGION_INPUT;
    return REGION_NONE;
  endfunction

  function automatic void check_record_burst(burst_t burst);
    longint base = region_start(burst.region);
    longint offset = burst.addr - base;
    longint record = offset / record_bytes;
    if (offset % record_bytes != 0) begin
      if (burst.addr % AXI_BOUNDARY != 0)
        fail($sformatf(
             "burst at 0x%010h starts inside record %0d of %0s",
             burst.addr,
             record,
             region_name(
                 burst.region
             )
             ));
      else split_records++;
    end
    if (burst.addr + 16 * (burst.len + 1) > base + (record + 1) * record_bytes)
      fail($sformatf(
           "burst at 0x%010h, %0d beats, runs past the end of record %0d of %0s",
           burst.addr,
           burst.len + 1,
           record,
           region_name(
               burst.region
           )
           ));
  endfunction

  function automatic int owed(int region);
    int count = 0;
    foreach (response_regions[index]) if (response_regions[index] == region) count++;
    return count;
  endfunction

  // Every write lies inside the region its first byte is in, and that region
  // must be the one the pass and phase write: staging or the next base in
  // the staging phase, the ring in the merge phase. The merge begins once
  // every write of the staging phase has its response.
  function automatic void check_write_address(burst_t burst);
    longint last = burst.addr + 16 * (burst.len + 1);
    longint slack = burst.region >= 1 && burst.region <= 3 ? 16 : 0;
    if (!windows_on) return;
    if (burst.region == REGION_NONE) begin
      fail($sformatf(
           "write burst at 0x%010h, %0d beats, outside the ring, the staging range and the base buffers",
           burst.addr,
           burst.len + 1
           ));
      return;
    end
    if (last > region_end(burst.region) + slack)
      fail($sformatf(
           "write burst at 0x%010h, %0d beats, runs past the end of %0s",
           burst.addr,
           burst.len + 1,
           region_name(
               burst.region
           )
           ));

    case (burst.region)
      REGION_RING: begin
        ring_bursts++;
        ring_written = 1;
        if (owed(REGION_STAGE) + owed(pass + 1) > 0)
          fail($sformatf(
               "ring write at 0x%010h while %0d staging and base writes of pass %0d wait for responses",
               burst.addr,
               owed(
                   REGION_STAGE
               ) + owed(
                   pass + 1
               ),
               pass
               ));
        check_record_burst(burst);
      end
      REGION_STAGE: begin
        stage_bursts++;
        if (merging || ring_written || owed(REGION_RING) > 0)
          fail($sformatf("staging write at 0x%010h in the merge phase of pass %0d", burst.addr, pass
               ));
        check_record_burst(burst);
      end
      default: begin
        base_bursts++;
        if (burst.region != pass + 1 || merging || ring_written || owed(REGION_RING) > 0)
          fail($sformatf(
               "write to %0s in the %0s phase of pass %0d",
               region_name(
                   burst.region
               ),
               merging || ring_written ? "merge" : "staging",
               pass
               ));
      end
    endcase
  endfunction

  // Stripe reads and staging reads never overlap in time. A stripe read of a
  // new pass, or of the first pass of a held frame, waits for every response
  // of the last.
  function automatic int note_read(longint addr);
    int region = region_at(addr, 1);
    int stripe_pass = region == REGION_INPUT ? 0 : region;
    bit stripe_read = region == REGION_INPUT || (region >= 1 && region <= 3);
    if (!windows_on) return region;
    if (region == REGION_STAGE) begin
      stage_reads++;
      if (!merging) merges_seen++;
      merging = 1;
      foreach (read_regions[index])
      if (read_regions[index] == REGION_INPUT || (read_regions[index] >= 1 && read_regions[index] <= 3)) begin
        fail($sformatf("staging read at 0x%010h while a stripe read is outstanding", addr));
        break;
      end
    end else if (stripe_read) begin
      foreach (read_regions[index])
      if (read_regions[index] == REGION_STAGE) begin
        fail($sformatf("stripe read at 0x%010h while a staging read is outstanding", addr));
        break;
      end
      if (stripe_pass != pass || (region == REGION_INPUT && (merging || ring_written))) begin
        if (stripe_pass != 0 && stripe_pass != pass + 1)
          fail($sformatf("pass %0d follows pass %0d", stripe_pass, pass));
        if (response_regions.size() > 0 && stripe_pass == pass)
          fail($sformatf(
               "stripe read of pass 0 at 0x%010h after its merge began, %0d writes waiting",
               addr,
               response_regions.size()
               ));
        else if (response_regions.size() > 0)
          fail($sformatf(
               "pass %0d reads at 0x%010h while %0d writes of pass %0d wait for responses",
               stripe_pass,
               addr,
               response_regions.size(),
               pass
               ));
        pass = stripe_pass;
        merging = 0;
        ring_written = 0;
      end else if (merging || ring_written) begin
        fail($sformatf("stripe read of pass %0d at 0x%010h after its merge began", pass, addr));
      end
    end
    return region;
  endfunction

  function automatic void check_write_beat(burst_t burst, int beat, logic [AXI_STRB_W-1:0] strb);
    longint addr = burst.addr + 16 * beat;
    if (!windows_on || burst.region == REGION_NONE) return;
    if (burst.region == REGION_RING || burst.region == REGION_STAGE) begin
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
      response_regions.delete();
      read_regions.delete();
    end else begin
      if (i_arvalid && i_arready) begin
        reads_outstanding++;
        read_regions.push_back(note_read(longint'(i_araddr)));
      end
      if (i_rvalid && i_rready && i_rlast) begin
        reads_outstanding--;
        if (read_regions.size() > 0) void'(read_regions.pop_front());
      end
      if (i_bvalid && i_bready && response_regions.size() > 0) void'(response_regions.pop_front());
      if (reads_outstanding > most_reads_outstanding) most_reads_outstanding = reads_outstanding;
      if (reads_outstanding > AXI_MAX_READS)
        fail($sformatf("%0d read bursts outstanding", reads_outstanding));
      if (reads_outstanding < 0) fail("R beat with RLAST and no read outstanding");

      if (i_awvalid && i_awready) begin
        burst.addr = longint'(i_awaddr);
        burst.len = int'(i_awlen);
        burst.region = region_at(burst.addr, 0);
        check_write_address(burst);
        address_queue.push_back(burst);
        response_regions.push_back(burst.region);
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

  `include "skr_tb_axi_rules.svh"

  // The last edge of a reset still samples the requests of the frame, and disable iff
  // misses that edge.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_quiet |-> !i_arvalid && !i_awvalid && !i_wvalid)
  else fail("AXI request while the engine must be idle");

endmodule
