module skr_match_tb_axi_check
  import skr_pkg::*;
  import skr_match_tb_pkg::*;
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
    input logic i_irq
);

  typedef enum {
    READ_QUERY,
    READ_MAP,
    READ_OUTSIDE
  } read_kind_e;

  typedef struct {
    longint addr;
    int     len;
    int     first;  // first result of the burst
  } burst_t;

  // RUNNING JOB
  // The test opens the windows before the start and closes them once the
  // job has ended. No request may be issued while they are closed.
  bit windows_on = 0;
  match_job_t job;
  int slot = 0;  // the model's run of this job
  int bursts_planned = 0;  // write bursts of the complete job

  // EVENTS
  int unsigned errors = 0;
  longint cycle = 0;
  int query_reads = 0;
  int map_reads = 0;
  longint map_beats = 0;  // R beats of map bursts
  longint query_beats = 0;
  longint beats_seen[int];  // map and query beats per model slot, key slot << 1 | query
  int aw_count = 0;
  int w_bursts = 0;
  int b_count = 0;
  longint first_aw_cycle = -1;
  longint first_map_read_cycle = -1;
  longint first_query_read_cycle = -1;
  longint half_map_cycle = -1;  // half the map's beats of pass 0 are in
  longint second_aw_cycle = -1;
  longint last_map_beat_cycle = -1;
  int reads_outstanding = 0;
  int most_reads_outstanding = 0;
  int writes[int];  // W beats seen per model slot and result, key slot << 16 | result

  read_kind_e read_kinds[$];
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;

  burst_t  address_queue    [$];
  w_beat_t beat_queue       [$];
  int      checked_beat = 0;
  logic    rst_n_past = 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 40) $display("ERROR: matcher axi check at cycle %0d: %s", cycle, message);
  endfunction

  // JOB WINDOWS
  function automatic void open_job(match_job_t running, int model_slot);
    job = running;
    slot = model_slot;
    bursts_planned = skr_match_model_burst_count(slot);
    windows_on = 1;
    query_reads = 0;
    map_reads = 0;
    map_beats = 0;
    query_beats = 0;
    beats_seen[slot<<1] = 0;
    beats_seen[slot<<1|1] = 0;
    aw_count = 0;
    w_bursts = 0;
    b_count = 0;
    first_aw_cycle = -1;
    first_map_read_cycle = -1;
    first_query_read_cycle = -1;
    half_map_cycle = -1;
    second_aw_cycle = -1;
    last_map_beat_cycle = -1;
    foreach (writes[key]) if (key >> 16 == slot) writes.delete(key);
  endfunction

  function automatic void close_job();
    windows_on = 0;
  endfunction

  // Beats of a job read so far, kept until the same slot opens a job again.
  function automatic longint map_beats_of(int model_slot);
    return beats_seen.exists(model_slot << 1) ? beats_seen[model_slot<<1] : 0;
  endfunction

  function automatic longint query_beats_of(int model_slot);
    return beats_seen.exists(model_slot << 1 | 1) ? beats_seen[model_slot<<1|1] : 0;
  endfunction

  function automatic int written(int model_slot, int query);
    int key = model_slot << 16 | query;
    return writes.exists(key) ? writes[key] : 0;
  endfunction

  function automatic bit lies_in(longint addr, longint last, longint low, longint high);
    return addr >= low && last <= high;
  endfunction

  function automatic read_kind_e note_read(longint addr, int len);
    longint last = addr + 16 * (len + 1);
    if (!windows_on) begin
      fail($sformatf("read at 0x%010h with no job running", addr));
      return READ_OUTSIDE;
    end
    if (lies_in(addr, last, job.query_base, query_end(job))) begin
      query_reads++;
      if (first_query_read_cycle < 0) first_query_read_cycle = cycle;
      return READ_QUERY;
    end
    if (lies_in(addr, last, job.map_base, map_end(job))) begin
      map_reads++;
      if (first_map_read_cycle < 0) first_map_read_cycle = cycle;
      return READ_MAP;
    end
    fail($sformatf(
         "read burst at 0x%010h, %0d beats, outside the query span and the map", addr, len + 1));
    return READ_OUTSIDE;
  endfunction

  // Every write burst must be the next one of the model's plan.
  function automatic burst_t note_write(longint addr, int len);
    burst_t burst;
    burst.addr  = addr;
    burst.len   = len;
    burst.first = -1;
    if (!windows_on) begin
      fail($sformatf("write at 0x%010h with no job running", addr));
      return burst;
    end
    if (aw_count >= bursts_planned) begin
      fail($sformatf(
           "write burst %0d at 0x%010h beyond the %0d of the job", aw_count, addr, bursts_planned));
      return burst;
    end
    burst.first = skr_match_model_burst_first(slot, aw_count);
    if (addr != job.result_base + 16 * longint'(burst.first) ||
        len + 1 != skr_match_model_burst_beats(
            slot, aw_count
        ))
      fail($sformatf(
           "write burst %0d at 0x%010h, %0d beats: expected 0x%010h, %0d beats",
           aw_count,
           addr,
           len + 1,
           job.result_base + 16 * longint'(burst.first),
           skr_match_model_burst_beats(
               slot, aw_count
           )
           ));
    if (addr < job.result_base || addr + 16 * (len + 1) > result_end(job))
      fail($sformatf("write burst at 0x%010h, %0d beats, outside the result region", addr, len + 1
           ));
    return burst;
  endfunction

  function automatic void check_beat(burst_t burst, int beat, logic [AXI_DATA_W-1:0] data,
                                     logic [AXI_STRB_W-1:0] strb, logic last);
    int query;
    if (beat == burst.len && !last)
      fail($sformatf("no WLAST on the last beat at 0x%010h", burst.addr));
    if (beat != burst.len && last)
      fail($sformatf("WLAST on beat %0d of %0d at 0x%010h", beat, burst.len + 1, burst.addr));
    if (strb != '1) fail($sformatf("result beat at 0x%010h has strobes 0x%04h", burst.addr, strb));
    if (burst.first < 0) return;
    query = int'((burst.addr - job.result_base) / 16) + beat;
    writes[slot<<16|query] = written(slot, query) + 1;
    if (written(slot, query) > 1)
      fail($sformatf("result %0d written %0d times", query, written(slot, query)));
    if (query < int'(job.query_count) && data !== model_result(slot, query))
      fail($sformatf(
           "result %0d: seen %032h, expected %032h", query, data, model_result(slot, query)));
  endfunction

  // BURSTS AND BEATS
  always @(posedge i_clk) begin
    w_beat_t beat;
    cycle++;
    rst_n_past <= i_rst_n;
    if (!i_rst_n) begin
      read_kinds.delete();
      address_queue.delete();
      beat_queue.delete();
      checked_beat = 0;
      reads_outstanding = 0;
    end else begin
      if (i_arvalid && i_arready) begin
        reads_outstanding++;
        read_kinds.push_back(note_read(longint'(i_araddr), int'(i_arlen)));
      end
      if (i_rvalid && i_rready) begin
        if (read_kinds.size() == 0) fail("R beat with no read outstanding");
        else if (read_kinds[0] == READ_QUERY) begin
          query_beats++;
          beats_seen[slot<<1|1] = query_beats;
        end else if (read_kinds[0] == READ_MAP) begin
          map_beats++;
          beats_seen[slot<<1] = map_beats;
          last_map_beat_cycle = cycle;
          if (map_beats == 4 * longint'(job.map_count)) half_map_cycle = cycle;
        end
        if (i_rlast) begin
          reads_outstanding--;
          if (read_kinds.size() > 0) void'(read_kinds.pop_front());
        end
      end
      if (reads_outstanding > most_reads_outstanding) most_reads_outstanding = reads_outstanding;

      if (i_awvalid && i_awready) begin
        address_queue.push_back(note_write(longint'(i_awaddr), int'(i_awlen)));
        if (first_aw_cycle < 0) first_aw_cycle = cycle;
        aw_count++;
        if (aw_count == 2) second_aw_cycle = cycle;
      end
      if (i_wvalid && i_wready) begin
        beat_queue.push_back('{data: i_wdata, strb: i_wstrb, last: i_wlast});
        if (i_wlast) w_bursts++;
      end

      // A W beat may be accepted before its address is.
      while (address_queue.size() > 0 && beat_queue.size() > 0) begin
        beat = beat_queue.pop_front();
        check_beat(address_queue[0], checked_beat, beat.data, beat.strb, beat.last);
        checked_beat++;
        if (beat.last || checked_beat > address_queue[0].len) begin
          void'(address_queue.pop_front());
          checked_beat = 0;
        end
      end
      if (i_bvalid && i_bready) b_count++;
    end
  end

  `include "skr_tb_axi_rules.svh"

  // MATCHER RULES
  // No WVALID before the AWVALID of its burst. A burst's W may end before
  // its AW handshake, so a waiting AWVALID covers one burst only.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid |-> aw_count + int'(i_awvalid) > w_bursts)
  else fail("WVALID before the AWVALID of its burst");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_outstanding <= AXI_MAX_READS)
  else fail($sformatf("%0d read bursts outstanding", reads_outstanding));

  // The last edge of a reset still samples the requests of the job, and disable iff
  // misses that edge.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !windows_on |-> !i_arvalid && !i_awvalid && !i_wvalid)
  else fail("AXI request with no job running");

endmodule
