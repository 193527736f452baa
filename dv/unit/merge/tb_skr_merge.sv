// Record merge with the ring writer and the write arbiter, against a reference of order and counts.
module tb_skr_merge #(
    parameter bit DESC_EN = 1'b1
);

  import skr_pkg::*;
  import skr_merge_pkg::*;

  localparam int BEATS = DESC_EN ? REC_BEATS : 1;
  localparam int REC_SIZE = BEATS * BEAT_BYTES;
  localparam int ROW_COUNT_W = 16;
  localparam int SETTLE = 4;  // idle clocks before a phase ends, as in the sequencer
  localparam int FRAME_LIMIT = 400000;  // clocks, per frame
  localparam int MAX_STRIPES = 60;
  localparam real CM_AIM = 11.0;  // merge clocks per record at a mean read latency of 64
  localparam int ERROR_PRINTS = 30;

  typedef enum int {
    HOST_FAST,
    HOST_SLOW,
    HOST_ASLEEP
  } host_e;

  typedef enum int {
    STOP_NONE,
    STOP_ABORT_STAGING,
    STOP_ABORT_MERGE,
    STOP_ABORT_PICK,
    STOP_STAGE_READ,
    STOP_STAGE_WRITE,
    STOP_RING_WRITE,
    STOP_ABORT_REQUEST
  } stop_e;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint now = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) now++;

  // RANDOM NUMBERS
  // The testbench keeps its own generator, so both simulators see the same stimulus for a seed.
  longint unsigned rng_state;

  function automatic int unsigned random_word();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0] ^ rng_state[63:32];
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return random_range(0, 99) < percent;
  endfunction

  // DUT SIGNALS
  addr_t                     stage_base;
  logic    [           15:0] stage_size;
  addr_t                     ring_base;
  logic    [           15:0] ring_size;
  logic                      ring_clear;
  logic    [           15:0] rd_index;
  logic                      pass_start;
  logic                      merge_start;
  logic                      merge_busy;
  logic                      stop;
  logic                      stop_rewind;
  logic                      merge_idle;
  logic                      rec_valid;
  logic                      rec_ready;
  record_t                   rec;
  dim_t                      rec_row;
  logic    [ROW_COUNT_W-1:0] rec_first_row;
  logic                      slot_req;
  logic                      slot_grant;
  logic                      copy_valid;
  logic                      copy_take;
  logic                      beat_valid;
  logic                      beat_ready;
  logic    [ AXI_DATA_W-1:0] beat_data;
  logic                      rd_error;
  logic                      stage_wr_error;
  logic                      ring_wr_error;
  logic                      record_job;
  logic    [           31:0] drop_stage;
  logic                      stage_full;
  logic    [           31:0] merge_drop_count;
  logic                      merge_drop_valid;
  logic    [           15:0] wr_index;
  logic    [           15:0] issued_index;
  logic                      ring_idle;
  logic                      visible;
  logic                      drop_full;
  logic    [           31:0] ring_drop_count;
  logic                      ring_drop_valid;

  logic                      stage_aw_valid;
  logic                      stage_aw_ready;
  addr_t                     stage_aw_addr;
  logic    [  AXI_LEN_W-1:0] stage_aw_len;
  logic                      stage_w_valid;
  logic                      stage_w_ready;
  logic    [ AXI_DATA_W-1:0] stage_w_data;
  logic    [ AXI_STRB_W-1:0] stage_w_strb;
  logic                      stage_w_last;
  logic                      ring_aw_valid;
  logic                      ring_aw_ready;
  addr_t                     ring_aw_addr;
  logic    [  AXI_LEN_W-1:0] ring_aw_len;
  logic                      ring_w_valid;
  logic                      ring_w_ready;
  logic    [ AXI_DATA_W-1:0] ring_w_data;
  logic    [ AXI_STRB_W-1:0] ring_w_strb;
  logic                      ring_w_last;
  logic                      rec_aw_valid;
  logic                      rec_aw_ready;
  addr_t                     rec_aw_addr;
  logic    [  AXI_LEN_W-1:0] rec_aw_len;
  logic                      rec_w_valid;
  logic                      rec_w_ready;
  logic    [ AXI_DATA_W-1:0] rec_w_data;
  logic    [ AXI_STRB_W-1:0] rec_w_strb;
  logic                      rec_w_last;
  logic                      rec_b_valid;
  logic                      rec_b_error;

  logic                      arvalid;
  logic                      arready;
  addr_t                     araddr;
  logic    [  AXI_LEN_W-1:0] arlen;
  logic                      rvalid;
  logic    [   AXI_ID_W-1:0] rid;
  logic    [ AXI_DATA_W-1:0] rdata;
  logic    [            1:0] rresp;
  logic                      rlast;
  logic                      awvalid;
  logic                      awready;
  addr_t                     awaddr;
  logic    [  AXI_LEN_W-1:0] awlen;
  logic                      wvalid;
  logic                      wready;
  logic    [ AXI_DATA_W-1:0] wdata;
  logic    [ AXI_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic    [   AXI_ID_W-1:0] bid;
  logic    [            1:0] bresp;
  logic                      merge_phase;

  // DUT
  skr_merge #(
      .DESC_EN    (DESC_EN),
      .ROW_COUNT_W(ROW_COUNT_W)
  ) u_merge (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_stage_base      (stage_base),
      .i_stage_size      (stage_size),
      .i_pass_start      (pass_start),
      .i_merge_start     (merge_start),
      .o_merge_busy      (merge_busy),
      .i_stop            (stop),
      .i_stop_rewind     (stop_rewind),
      .o_idle            (merge_idle),
      .i_rec_valid       (rec_valid),
      .o_rec_ready       (rec_ready),
      .i_rec             (rec),
      .i_rec_row         (rec_row),
      .i_rec_first_row   (rec_first_row),
      .o_slot_req        (slot_req),
      .i_slot_grant      (slot_grant),
      .o_copy_valid      (copy_valid),
      .i_copy_take       (copy_take),
      .o_beat_valid      (beat_valid),
      .i_beat_ready      (beat_ready),
      .o_beat_data       (beat_data),
      .o_aw_valid        (stage_aw_valid),
      .i_aw_ready        (stage_aw_ready),
      .o_aw_addr         (stage_aw_addr),
      .o_aw_len          (stage_aw_len),
      .o_w_valid         (stage_w_valid),
      .i_w_ready         (stage_w_ready),
      .o_w_data          (stage_w_data),
      .o_w_strb          (stage_w_strb),
      .o_w_last          (stage_w_last),
      .i_b_valid         (rec_b_valid && !merge_phase),
      .i_b_error         (rec_b_error),
      .o_wr_error        (stage_wr_error),
      .o_ar_valid        (arvalid),
      .i_ar_ready        (arready),
      .o_ar_addr         (araddr),
      .o_ar_len          (arlen),
      .i_r_valid         (rvalid),
      .i_r_id            (rid),
      .i_r_data          (rdata),
      .i_r_resp          (rresp),
      .i_r_last          (rlast),
      .o_rd_error        (rd_error),
      .o_record_job      (record_job),
      .o_drop_stage      (drop_stage),
      .o_stage_full      (stage_full),
      .o_drop_error_count(merge_drop_count),
      .o_drop_error_valid(merge_drop_valid)
  );

  skr_ring_writer #(
      .DESC_EN(DESC_EN)
  ) u_ring (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_slot_req        (slot_req),
      .o_slot_grant      (slot_grant),
      .i_rec_valid       (copy_valid),
      .o_rec_take        (copy_take),
      .i_beat_valid      (beat_valid),
      .o_beat_ready      (beat_ready),
      .i_beat_data       (beat_data),
      .i_ring_base       (ring_base),
      .i_ring_size       (ring_size),
      .i_ring_clear      (ring_clear),
      .i_rd_index        (rd_index),
      .i_stop            (stop),
      .i_stop_rewind     (stop_rewind),
      .o_wr_index        (wr_index),
      .o_issued_index    (issued_index),
      .o_idle            (ring_idle),
      .o_visible         (visible),
      .o_drop_full       (drop_full),
      .o_wr_error        (ring_wr_error),
      .o_drop_error_count(ring_drop_count),
      .o_drop_error_valid(ring_drop_valid),
      .o_aw_valid        (ring_aw_valid),
      .i_aw_ready        (ring_aw_ready),
      .o_aw_addr         (ring_aw_addr),
      .o_aw_len          (ring_aw_len),
      .o_w_valid         (ring_w_valid),
      .i_w_ready         (ring_w_ready),
      .o_w_data          (ring_w_data),
      .o_w_strb          (ring_w_strb),
      .o_w_last          (ring_w_last),
      .i_b_valid         (rec_b_valid && merge_phase),
      .i_b_error         (rec_b_error)
  );

  // Staging and ring writes share the arbiter's record port, chosen by the phase, as in the top.
  assign rec_aw_valid   = merge_phase ? ring_aw_valid : stage_aw_valid;
  assign rec_aw_addr    = merge_phase ? ring_aw_addr : stage_aw_addr;
  assign rec_aw_len     = merge_phase ? ring_aw_len : stage_aw_len;
  assign rec_w_valid    = merge_phase ? ring_w_valid : stage_w_valid;
  assign rec_w_data     = merge_phase ? ring_w_data : stage_w_data;
  assign rec_w_strb     = merge_phase ? ring_w_strb : stage_w_strb;
  assign rec_w_last     = merge_phase ? ring_w_last : stage_w_last;
  assign ring_aw_ready  = merge_phase && rec_aw_ready;
  assign stage_aw_ready = !merge_phase && rec_aw_ready;
  assign ring_w_ready   = merge_phase && rec_w_ready;
  assign stage_w_ready  = !merge_phase && rec_w_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  skr_axi_wr_arb u_arb (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_base_aw_valid(1'b0),
      .o_base_aw_ready(),
      .i_base_aw_addr ('0),
      .i_base_aw_len  ('0),
      .i_base_w_valid (1'b0),
      .o_base_w_ready (),
      .i_base_w_data  ('0),
      .i_base_w_strb  ('0),
      .i_base_w_last  (1'b0),
      .o_base_b_valid (),
      .o_base_b_error (),
      .i_ring_aw_valid(rec_aw_valid),
      .o_ring_aw_ready(rec_aw_ready),
      .i_ring_aw_addr (rec_aw_addr),
      .i_ring_aw_len  (rec_aw_len),
      .i_ring_w_valid (rec_w_valid),
      .o_ring_w_ready (rec_w_ready),
      .i_ring_w_data  (rec_w_data),
      .i_ring_w_strb  (rec_w_strb),
      .i_ring_w_last  (rec_w_last),
      .o_ring_b_valid (rec_b_valid),
      .o_ring_b_error (rec_b_error),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (awready),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (wready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .i_axi_bvalid   (bvalid),
      .o_axi_bready   (bready),
      .i_axi_bid      (bid),
      .i_axi_bresp    (bresp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RESULTS
  // Scenario counts, each of which a full run must reach.
  int seen_overflow;
  int seen_ring_full;
  int seen_stop_staging;
  int seen_stop_merge;
  int seen_stop_pick;
  int seen_stop_request;
  int seen_read_error;
  int seen_stage_write_error;
  int seen_ring_write_error;
  int seen_split;
  int seen_late_records;
  int passed = 0;
  int failed = 0;
  int error_prints = 0;
  bit frame_failed;
  string frame_name;

  function automatic void fail(string message);
    frame_failed = 1'b1;
    if (error_prints < ERROR_PRINTS) begin
      error_prints++;
      $error("tb_skr_merge: %s, clock %0d: %s", frame_name, now, message);
    end
  endfunction

  // A hang ends the run at once, since every later frame would wait as long.
  function automatic void watchdog(string message);
    fail(message);
    $display("tb_skr_merge: %0d passed, %0d failed, stopped by the watchdog", passed, failed + 1);
    $fatal(1, "tb_skr_merge: FAILED");
  endfunction

  // MEMORY SUBORDINATE
  typedef struct {
    longint              addr;
    int                  beats;
    longint              due;
    logic [1:0]          resp;
    logic [AXI_ID_W-1:0] id;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  logic [7:0] mem[longint];
  burst_t read_queue[$];
  burst_t write_queue[$];
  burst_t resp_queue[$];
  beat_t beat_queue[$];
  int read_beat = 0;
  int write_beat = 0;

  // Traffic of the frame
  int ready_pct = 100;
  int gap_pct = 0;
  int read_lat_min = 1;
  int read_lat_max = 1;
  int resp_lat_min = 1;
  int resp_lat_max = 1;

  // Error injection: the n-th burst of a kind in the frame answers with err_resp, 1 first
  int err_stage_read = 0;
  int err_stage_write = 0;
  int err_ring_write = 0;
  logic [1:0] err_resp = AXI_RESP_SLVERR;
  bit err_bad_id = 0;
  int stage_reads = 0;
  int stage_writes = 0;
  int ring_writes = 0;
  int errors_sent = 0;

  // Capacity of the frame in records, and the address ranges
  int capacity;

  function automatic bit in_stage(longint addr);
    return addr >= longint'(stage_base) && addr < longint'(stage_base) + longint'(capacity) * REC_SIZE;
  endfunction

  function automatic bit in_ring(longint addr);
    return addr >= longint'(ring_base) && addr < longint'(ring_base) + longint'(ring_size) * REC_SIZE;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_mem(longint addr);
    logic [AXI_DATA_W-1:0] data;
    for (int b = 0; b < BEAT_BYTES; b++) data[8*b+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'hEE;
    return data;
  endfunction

  function automatic int latency(int low, int high);
    return random_range(low, high);
  endfunction

  // Clocks from each staging read address to its first beat, for the measurement
  longint ar_clocks[$];
  longint latency_sum;
  longint latency_count;

  always @(posedge clk) begin
    burst_t burst;
    if (!rst_n) begin
      read_queue.delete();
      write_queue.delete();
      resp_queue.delete();
      beat_queue.delete();
      read_beat  = 0;
      write_beat = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // READ ADDRESS
      if (arvalid && arready) begin
        burst.addr = longint'(araddr);
        burst.beats = int'(arlen) + 1;
        burst.due = now + latency(read_lat_min, read_lat_max);
        burst.resp = AXI_RESP_OKAY;
        burst.id = '0;
        if (in_stage(burst.addr)) begin
          stage_reads++;
          if (stage_reads == err_stage_read) begin
            burst.resp = err_resp;
            if (err_bad_id) burst.id = 4'd5;
          end
        end
        read_queue.push_back(burst);
        ar_clocks.push_back(now);
      end
      arready <= chance(ready_pct);

      // READ DATA
      if (rvalid) begin
        if (read_beat == 0) begin
          latency_sum += now - ar_clocks.pop_front();
          latency_count++;
        end
        if (rlast) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end else read_beat++;
      end
      if (read_queue.size() != 0 && read_queue[0].due <= now && !chance(gap_pct)) begin
        burst = read_queue[0];
        rvalid <= 1'b1;
        rdata  <= read_mem(burst.addr + 16 * read_beat);
        rid    <= burst.id;
        rresp  <= (burst.id != 0) ? AXI_RESP_OKAY : burst.resp;
        rlast  <= (read_beat == burst.beats - 1);
        if (burst.resp != AXI_RESP_OKAY && read_beat == 0) errors_sent++;
      end else begin
        rvalid <= 1'b0;
      end

      // WRITE ADDRESS AND DATA
      if (awvalid && awready) begin
        burst.addr = longint'(awaddr);
        burst.beats = int'(awlen) + 1;
        burst.due = 0;
        burst.resp = AXI_RESP_OKAY;
        burst.id = '0;
        if (in_stage(burst.addr)) begin
          stage_writes++;
          if (stage_writes == err_stage_write) burst.resp = err_resp;
        end else if (in_ring(burst.addr)) begin
          ring_writes++;
          if (ring_writes == err_ring_write) burst.resp = err_resp;
        end
        if (burst.resp != AXI_RESP_OKAY && err_bad_id) begin
          burst.resp = AXI_RESP_OKAY;
          burst.id   = 4'd3;
        end
        if (burst.resp != AXI_RESP_OKAY || burst.id != 0) errors_sent++;
        write_queue.push_back(burst);
      end
      if (wvalid && wready) beat_queue.push_back('{data: wdata, strb: wstrb, last: wlast});
      awready <= chance(ready_pct);
      wready  <= chance(ready_pct);

      // A failed burst leaves memory untouched.
      while (write_queue.size() != 0 && beat_queue.size() != 0) begin
        burst = write_queue[0];
        if (burst.resp == AXI_RESP_OKAY && burst.id == 0) begin
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (beat_queue[0].strb[b]) mem[burst.addr+16*write_beat+b] = beat_queue[0].data[8*b+:8];
          end
        end
        if (beat_queue[0].last !== (write_beat == burst.beats - 1))
          fail($sformatf("WLAST %b at beat %0d of %0d", beat_queue[0].last, write_beat, burst.beats
               ));
        void'(beat_queue.pop_front());
        if (write_beat == burst.beats - 1) begin
          burst.due = now + latency(resp_lat_min, resp_lat_max);
          resp_queue.push_back(burst);
          void'(write_queue.pop_front());
          write_beat = 0;
        end else write_beat++;
      end

      // WRITE RESPONSE
      if (bvalid && bready) void'(resp_queue.pop_front());
      if (!bvalid || bready) begin
        if (resp_queue.size() != 0 && resp_queue[0].due <= now && !chance(gap_pct)) begin
          bvalid <= 1'b1;
          bresp  <= resp_queue[0].resp;
          bid    <= resp_queue[0].id;
        end else bvalid <= 1'b0;
      end
    end
  end

  function automatic bit bus_quiet();
    return read_queue.size() == 0 && write_queue.size() == 0 && resp_queue.size() == 0 &&
        beat_queue.size() == 0 && !rvalid && !bvalid;
  endfunction

  // PASS REFERENCE
  // Records of the running pass in arrival order, and that order merged by row and stripe.
  record_t pass_recs[$];
  int pass_row[$];
  int pass_stripe[$];
  int merged[$];  // arrival indices in ring order
  int merged_pos[int];  // position of an arrival index in merged
  int pass_total;
  int pass_accepted_clean;  // records taken before the stop
  int pass_number;
  int last_pos;
  int pass_visible;
  int pass_drops_full;
  bit pass_overflow;
  int read_indices[$];  // staging indices read by the merge, in order
  int slot_indices[$];  // staging indices of the picks that took a slot, in order

  function automatic void build_merged();
    merged.delete();
    merged_pos.delete();
    for (int i = 0; i < pass_total; i++) merged.push_back(i);
    // Insertion sort by row, then stripe, then arrival, which the merge must match.
    for (int i = 1; i < merged.size(); i++) begin
      int key;
      int j;
      key = merged[i];
      j   = i - 1;
      while (j >= 0 && (pass_row[merged[j]] > pass_row[key] ||
                        (pass_row[merged[j]] == pass_row[key] && pass_stripe[merged[j]] > pass_stripe[key]))) begin
        merged[j+1] = merged[j];
        j--;
      end
      merged[j+1] = key;
    end
    foreach (merged[p]) merged_pos[merged[p]] = p;
  endfunction

  // COUNTERS
  // Events as the register file would add them, over the frame.
  longint cnt_jobs;
  longint cnt_records;
  longint cnt_ring_full;
  longint cnt_stage;
  longint cnt_error;
  int stage_full_pulses;

  always @(posedge clk) begin
    if (rst_n) begin
      cnt_jobs += longint'(record_job);
      cnt_records += longint'(visible);
      cnt_ring_full += longint'(drop_full);
      cnt_stage += longint'(drop_stage);
      if (merge_drop_valid) cnt_error += longint'(merge_drop_count);
      if (ring_drop_valid) cnt_error += longint'(ring_drop_count);
      stage_full_pulses += int'(stage_full);
      pass_drops_full += int'(drop_full);
    end
  end

  // RING MONITOR
  // A record made visible must be the next one of the merged order after any
  // that were dropped, with the bytes it arrived with.
  int model_visible;

  always @(posedge clk) begin
    if (rst_n && visible) begin
      record_t seen;
      longint addr;
      int tag;
      addr = longint'(ring_base) + longint'(model_visible) * REC_SIZE;
      for (int b = 0; b < REC_SIZE; b++) seen[8*b+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'hEE;
      tag = int'(seen.hdr.x[15:0]);
      if (int'(seen.hdr.y[7:0]) != (pass_number & 8'hFF) || tag >= pass_total) begin
        fail($sformatf(
             "ring record %0d carries pass %0d tag %0d, not one of pass %0d",
             model_visible,
             seen.hdr.y[7:0],
             tag,
             pass_number
             ));
      end else begin
        if (merged_pos[tag] <= last_pos)
          fail($sformatf(
               "ring record %0d is merged record %0d, after %0d",
               model_visible,
               merged_pos[tag],
               last_pos
               ));
        if (seen[8*REC_SIZE-1:0] !== pass_recs[tag][8*REC_SIZE-1:0])
          fail($sformatf("ring record %0d differs from record %0d as it arrived", model_visible, tag
               ));
        last_pos = merged_pos[tag];
      end
      pass_visible++;
      model_visible = (model_visible + 1) % int'(ring_size);
      if (int'(wr_index) != model_visible)
        fail($sformatf("visible index %0d, expected %0d", wr_index, model_visible));
    end
    if (rst_n && (ring_clear || stop_rewind)) model_visible = int'(ring_clear ? 16'd0 : wr_index);
  end

  // BURST MONITOR
  // A record's first burst may not appear after the stop. Staging bursts land only
  // on record boundaries below the capacity.
  bit stopping;
  longint stop_clock;
  bit ar_shown_r;
  bit aw_shown_r;
  bit stage_aw_shown_r;
  bit ring_aw_shown_r;

  int pick_index;
  logic stop_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      stop_r <= 1'b0;
      ar_shown_r <= 1'b0;
      stage_aw_shown_r <= 1'b0;
      ring_aw_shown_r <= 1'b0;
    end else begin
      longint offset;
      if (arvalid && !ar_shown_r) begin
        offset = longint'(araddr) - longint'(stage_base);
        if (!in_stage(araddr)) fail($sformatf("read at %h outside staging", araddr));
        else if (offset % REC_SIZE == 0) begin
          read_indices.push_back(int'(offset / REC_SIZE));
          if (stopping && now > stop_clock) fail("a record's first read burst after the stop");
        end else seen_split++;
      end
      if (stage_aw_valid && !stage_aw_shown_r) begin
        offset = longint'(stage_aw_addr) - longint'(stage_base);
        if (!in_stage(stage_aw_addr))
          fail($sformatf("staging write at %h outside staging", stage_aw_addr));
        else if (offset % REC_SIZE == 0 && stopping && now > stop_clock)
          fail("a record's first staging burst after the stop");
      end
      if (ring_aw_valid && !ring_aw_shown_r) begin
        offset = longint'(ring_aw_addr) - longint'(ring_base);
        if (!in_ring(ring_aw_addr))
          fail($sformatf("ring write at %h outside the ring", ring_aw_addr));
        else if (offset % REC_SIZE == 0 && stopping && now > stop_clock)
          fail("a record's first ring burst after the stop");
      end
      if (awvalid && awready && (awaddr[3:0] != 0 || ((awaddr & 40'hFFF) + 16 * (awlen + 1) > 4096)))
        fail($sformatf("write burst %h len %0d", awaddr, awlen));
      if (arvalid && arready && (araddr[3:0] != 0 || ((araddr & 40'hFFF) + 16 * (arlen + 1) > 4096)))
        fail($sformatf("read burst %h len %0d", araddr, arlen));
      // The request follows its pick by a clock and the grant by two.
      if (slot_req && stop_r) fail("slot asked for after the stop");
      if (u_merge.pick)
        pick_index = int'(skr_merge_pkg::key_index(
            u_merge.u_heads.head_pos_r[u_merge.pick_segment]));
      if (slot_grant) slot_indices.push_back(pick_index);
      stop_r <= stop;
      ar_shown_r <= arvalid && !arready;
      stage_aw_shown_r <= stage_aw_valid && !stage_aw_ready;
      ring_aw_shown_r <= ring_aw_valid && !ring_aw_ready;
    end
  end

  // SEQUENCER STAND-IN
  // The stop follows the sequencer: an abort or an error response raises it in the
  // same clock, and it stays up until the frame ends.
  logic abort;
  logic frame_running;

  assign stop = frame_running && (stopping || abort || rd_error || stage_wr_error || ring_wr_error);

  always @(posedge clk) begin
    if (rst_n && stop && !stopping) begin
      stopping   = 1'b1;
      stop_clock = now;
    end
  end

  // Records taken, and whether the stop was up when they were taken.
  longint fed_total;

  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) begin
      fed_total++;
      pass_total++;
      if (!stop) pass_accepted_clean++;
    end
  end

  // HOST
  host_e host;
  int host_wait;

  always @(negedge clk) begin
    if (rst_n && !ring_clear) begin
      case (host)
        HOST_FAST: rd_index = wr_index;
        HOST_SLOW: begin
          if (host_wait > 0) host_wait--;
          else begin
            rd_index  = wr_index;
            host_wait = random_range(20, 300);
          end
        end
        default:   ;
      endcase
    end
  end

  // ABORTS
  // An abort at a chosen clock, or on the clock of a pick, which is seen before the
  // stop can hold the pick back.
  longint abort_clock;
  bit abort_at_pick;
  bit abort_at_request;  // in the clock after a pick, when its slot is asked for
  int picks_before_abort;
  int picks_seen;

  always @(negedge clk) begin
    abort = 1'b0;
    if (rst_n && frame_running && !stopping) begin
      if (abort_clock >= 0 && now == abort_clock) abort = 1'b1;
      if (abort_at_pick && u_merge.active_r && u_merge.tree_ok && u_merge.tree_valid && !u_merge.overflow &&
          u_merge.read_room) begin
        if (picks_seen == picks_before_abort) begin
          abort = 1'b1;
          abort_at_pick = 1'b0;
        end
      end
      if (abort_at_request && slot_req && picks_seen == picks_before_abort) begin
        abort = 1'b1;
        abort_at_request = 1'b0;
      end
    end
  end

  always @(posedge clk) if (rst_n && slot_req) picks_seen++;

  // RECORD SOURCE
  // Inputs change at the falling edge, and a flag set at the rising edge tells
  // whether the record was taken there.
  int   stripe_rows;  // rows of the pass
  logic rec_taken;

  always @(posedge clk) rec_taken <= rec_valid && rec_ready;

  function automatic record_t make_record(int index);
    record_t r;
    for (int i = 0; i < $bits(record_t) / 32; i++) r[32*i+:32] = random_word();
    r.hdr.x = {8'h00, 16'(index)};
    r.hdr.y = {16'h0000, 8'(pass_number)};
    return r;
  endfunction

  task automatic idle_inputs();
    rec_valid = 1'b0;
    rec = '0;
    rec_row = '0;
  endtask

  // Sends the records of a pass stripe by stripe. The first stored row of each
  // stripe moves on by a multiple of 32, or stays where two stripes are meant to
  // share it, which the row order must tell apart.
  task automatic feed_pass(int stripes, int records, int gap_max, bit share_first_row);
    int per_stripe[$];
    logic [ROW_COUNT_W-1:0] first_row;
    first_row = ROW_COUNT_W'(random_word());
    first_row[4:0] = '0;
    for (int s = 0; s < stripes; s++) per_stripe.push_back(0);
    for (int i = 0; i < records; i++) per_stripe[random_range(0, stripes-1)]++;
    for (int s = 0; s < stripes; s++) begin
      int rows[$];
      for (int i = 0; i < per_stripe[s]; i++) rows.push_back(random_range(0, stripe_rows - 1));
      rows.sort();
      if (!(share_first_row && chance(50)))
        first_row += ROW_COUNT_W'(32 * ((stripe_rows + 31) / 32 + 1));
      foreach (rows[i]) begin
        if (stopping && random_range(0, 3) == 0) break;
        @(negedge clk);
        rec_valid = 1'b1;
        rec = make_record(pass_recs.size());
        rec_row = dim_t'(rows[i]);
        rec_first_row = first_row;
        pass_recs.push_back(rec);
        pass_row.push_back(rows[i]);
        pass_stripe.push_back(s);
        do @(negedge clk); while (!rec_taken);
        idle_inputs();
        if (gap_max > 0) repeat (random_range(0, gap_max)) @(negedge clk);
      end
      if (stopping) break;
    end
    @(negedge clk);
    idle_inputs();
  endtask

  // Waits until the condition has held for SETTLE clocks, or the frame limit.
  task automatic settle_merge_done(output longint clocks);
    int quiet;
    longint begin_clock;
    begin_clock = now;
    quiet = 0;
    while (quiet < SETTLE && now < begin_clock + FRAME_LIMIT) begin
      @(posedge clk);
      if (!merge_busy && merge_idle && ring_idle && bus_quiet()) quiet++;
      else quiet = 0;
    end
    clocks = now - begin_clock - SETTLE;
    if (quiet < SETTLE) watchdog("the merge did not end");
  endtask

  task automatic settle_idle();
    int quiet;
    longint begin_clock;
    begin_clock = now;
    quiet = 0;
    while (quiet < SETTLE && now < begin_clock + FRAME_LIMIT) begin
      @(posedge clk);
      if (merge_idle && ring_idle && bus_quiet()) quiet++;
      else quiet = 0;
    end
    if (quiet < SETTLE) watchdog("the writers did not go idle");
  endtask

  // FRAME
  typedef struct {
    string name;
    int    passes;
    int    stripes;
    int    records;
    int    stage_size;
    int    ring_size;
    bit    new_ring;
    host_e host;
    stop_e stop;
    int    stop_pass;
    int    traffic;  // 0 calm, 1 harsh, 2 the latency of the budget
    bit    share_first_row;
    int    gap_max;
  } plan_t;

  longint last_merge_clocks;
  int last_merge_records;
  int frame_overflows;
  longint frame_stage_drops;


  task automatic set_traffic(int kind);
    case (kind)
      0: begin
        ready_pct = 100;
        gap_pct = 0;
        read_lat_min = 1;
        read_lat_max = 8;
        resp_lat_min = 1;
        resp_lat_max = 8;
      end
      1: begin
        ready_pct = 55;
        gap_pct = 30;
        read_lat_min = 1;
        read_lat_max = 150;
        resp_lat_min = 1;
        resp_lat_max = 60;
      end
      // Bursts return in order, so a burst waits behind a slower one before it. A
      // draw of 36 to 68 clocks, or 42 to 74 for one-beat records, gives about 64
      // clocks from address to first beat.
      default: begin
        ready_pct = 100;
        gap_pct = 0;
        read_lat_min = DESC_EN ? 36 : 42;
        read_lat_max = DESC_EN ? 68 : 74;
        resp_lat_min = 1;
        resp_lat_max = 16;
      end
    endcase
  endtask

  task automatic run_frame(plan_t plan);
    int fill;
    int expect_visible;
    bit frame_stopped;
    frame_name   = plan.name;
    frame_failed = 1'b0;
    set_traffic(plan.traffic);

    // Settings, captured while the engine is idle
    @(negedge clk);
    host = plan.host;
    host_wait = 0;
    stage_base = {8'h01, random_word()};
    stage_base[3:0] = '0;
    if (chance(50)) stage_base[11:0] = 12'(4096 - 16 * random_range(1, 40));
    stage_size = 16'(plan.stage_size);
    capacity   = (plan.stage_size > STAGE_MAX_RECORDS) ? STAGE_MAX_RECORDS : plan.stage_size;
    if (plan.new_ring) begin
      ring_base = {8'h02, random_word()};
      ring_base[3:0] = '0;
      if (chance(50)) ring_base[11:0] = 12'(4096 - 16 * random_range(1, 40));
      ring_size  = 16'(plan.ring_size);
      ring_clear = 1'b1;
      rd_index   = '0;
      @(negedge clk);
      ring_clear = 1'b0;
    end
    err_stage_read = 0;
    err_stage_write = 0;
    err_ring_write = 0;
    stage_reads = 0;
    stage_writes = 0;
    ring_writes = 0;
    err_resp = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    err_bad_id = chance(15);
    abort_clock = -1;
    abort_at_pick = 1'b0;
    abort_at_request = 1'b0;
    stopping = 1'b0;
    cnt_jobs = 0;
    cnt_records = 0;
    cnt_ring_full = 0;
    cnt_stage = 0;
    cnt_error = 0;
    stage_full_pulses = 0;
    fed_total = 0;
    frame_stopped = 1'b0;
    frame_overflows = 0;
    frame_stage_drops = 0;
    frame_running = 1'b1;

    for (int p = 0; p < plan.passes && !stopping; p++) begin
      bit last_pass_stop;
      longint merge_clocks;
      int records;
      last_pass_stop = (plan.stop != STOP_NONE) && (p == plan.stop_pass);
      pass_number = p;
      pass_recs.delete();
      pass_row.delete();
      pass_stripe.delete();
      read_indices.delete();
      slot_indices.delete();
      pass_total = 0;
      pass_accepted_clean = 0;
      last_pos = -1;
      pass_visible = 0;
      pass_drops_full = 0;
      records = plan.records;
      stripe_rows = random_range(8, 80);

      if (last_pass_stop) begin
        case (plan.stop)
          STOP_ABORT_STAGING: abort_clock = now + random_range(10, 20 * records + 20);
          STOP_STAGE_WRITE: err_stage_write = stage_writes + random_range(1, records + 1);
          STOP_STAGE_READ: err_stage_read = stage_reads + random_range(1, records + 1);
          STOP_RING_WRITE: err_ring_write = ring_writes + random_range(1, records + 1);
          default: ;
        endcase
      end

      @(negedge clk);
      pass_start = 1'b1;
      @(negedge clk);
      pass_start = 1'b0;
      feed_pass(plan.stripes, records, plan.gap_max, plan.share_first_row);
      settle_idle();
      pass_overflow = (pass_accepted_clean > capacity);
      if (pass_overflow) begin
        frame_overflows++;
        frame_stage_drops += pass_total;
      end
      build_merged();

      // Staged records lie in staging at their index, in arrival order.
      if (!stopping) begin
        for (int i = 0; i < pass_total && i < capacity; i++) begin
          longint addr;
          logic [8*REC_SIZE-1:0] seen;
          addr = longint'(stage_base) + longint'(i) * REC_SIZE;
          for (int b = 0; b < REC_SIZE; b++)
          seen[8*b+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'hEE;
          if (seen !== pass_recs[i][8*REC_SIZE-1:0])
            fail($sformatf("staged record %0d differs", i));
        end
      end
      if (stopping) break;

      // Merge
      fill = (int'(wr_index) - int'(rd_index) + int'(ring_size)) % int'(ring_size);
      if (last_pass_stop && plan.stop == STOP_ABORT_MERGE)
        abort_clock = now + random_range(2, 12 * records + 20);
      if (last_pass_stop && plan.stop == STOP_ABORT_PICK) begin
        abort_at_pick = 1'b1;
        picks_seen = 0;
        picks_before_abort = random_range(0, records / 2);
      end
      if (last_pass_stop && plan.stop == STOP_ABORT_REQUEST) begin
        abort_at_request = 1'b1;
        picks_seen = 0;
        picks_before_abort = random_range(0, records / 2);
      end
      @(negedge clk);
      merge_phase = 1'b1;
      merge_start = 1'b1;
      @(negedge clk);
      merge_start = 1'b0;
      settle_merge_done(merge_clocks);
      last_merge_clocks  = merge_clocks;
      last_merge_records = pass_total;
      if (stopping) break;

      // Outcome of a pass that ran to its end
      if (pass_overflow) begin
        seen_overflow++;
        if (pass_visible != 0)
          fail($sformatf("%0d records merged from an overflowed pass", pass_visible));
        if (read_indices.size() != 0) fail("staging read in an overflowed pass");
      end else begin
        if (pass_visible + pass_drops_full != pass_total)
          fail($sformatf(
               "%0d visible and %0d dropped for a full ring, of %0d records",
               pass_visible,
               pass_drops_full,
               pass_total
               ));
        if (pass_drops_full != 0) seen_ring_full++;
        if (host == HOST_ASLEEP) begin
          expect_visible = (pass_total < int'(ring_size) - 1 - fill) ? pass_total :
              int'(ring_size) - 1 - fill;
          if (pass_visible != expect_visible || last_pos != expect_visible - 1)
            fail($sformatf(
                 "asleep host: %0d visible up to merged record %0d, expected %0d",
                 pass_visible,
                 last_pos,
                 expect_visible
                 ));
        end
        if (read_indices.size() != slot_indices.size())
          fail($sformatf(
               "%0d records read from staging for %0d slots taken",
               read_indices.size(),
               slot_indices.size()
               ));
        else
          foreach (read_indices[i])
          if (read_indices[i] != slot_indices[i])
            fail($sformatf(
                 "staging read %0d is record %0d, slot taken for %0d",
                 i,
                 read_indices[i],
                 slot_indices[i]
                 ));
      end
      @(negedge clk);
      merge_phase = 1'b0;
    end

    // Stop path: the front sends a few more records, which are counted and never staged.
    if (stopping) begin
      frame_stopped = 1'b1;
      if (merge_phase) seen_stop_merge++;
      else seen_stop_staging++;
      if (!merge_phase && pass_total > pass_accepted_clean) seen_late_records++;
      settle_idle();
      @(negedge clk);
      stop_rewind = 1'b1;
      @(negedge clk);
      stop_rewind = 1'b0;
      repeat (3) @(negedge clk);
    end
    frame_running = 1'b0;
    merge_phase   = 1'b0;
    repeat (2) @(negedge clk);

    // Counter identity, and the exact counts that the plan fixes
    if (cnt_jobs != cnt_records + cnt_ring_full + cnt_stage + cnt_error)
      fail($sformatf(
           "jobs %0d, records %0d + ring full %0d + stage %0d + error %0d",
           cnt_jobs,
           cnt_records,
           cnt_ring_full,
           cnt_stage,
           cnt_error
           ));
    if (cnt_jobs != fed_total)
      fail($sformatf("jobs %0d for %0d records taken", cnt_jobs, fed_total));
    if (!frame_stopped && cnt_error != 0)
      fail($sformatf("%0d error drops in a frame that ran", cnt_error));
    if (frame_stopped && plan.stop == STOP_NONE) fail("a frame stopped with no stop planned");
    if (frame_stopped) begin
      if (plan.stop == STOP_ABORT_PICK && abort_at_pick == 1'b0) seen_stop_pick++;
      if (plan.stop == STOP_ABORT_REQUEST && abort_at_request == 1'b0) seen_stop_request++;
      if (plan.stop == STOP_STAGE_READ) seen_read_error++;
      if (plan.stop == STOP_STAGE_WRITE) seen_stage_write_error++;
      if (plan.stop == STOP_RING_WRITE) seen_ring_write_error++;
      if (int'(issued_index) != int'(wr_index)) fail("issued index not back at the visible index");
    end
    if (stage_full_pulses != frame_overflows)
      fail($sformatf(
           "%0d staging full flags for %0d overflowed passes", stage_full_pulses, frame_overflows));
    if (cnt_stage != frame_stage_drops)
      fail($sformatf("%0d staging drops, expected %0d", cnt_stage, frame_stage_drops));

    if (frame_failed) failed++;
    else passed++;
    errors_sent = 0;
  endtask

  function automatic plan_t random_plan(int number);
    plan_t plan;
    int pick;
    plan.name = $sformatf("frame %0d", number);
    plan.passes = random_range(1, 3);
    plan.stripes = random_range(1, MAX_STRIPES);
    plan.records = chance(10) ? 0 : random_range(1, chance(20) ? 400 : 80);
    plan.stage_size = chance(20) ? random_range(1, plan.records + 1) :
        chance(10) ? 40000 : plan.records + random_range(0, 50);
    if (plan.stage_size < 1) plan.stage_size = 1;
    plan.new_ring = chance(40) || number == 0;
    plan.ring_size = chance(30) ? random_range(2, 20) : random_range(20, 600);
    pick = random_range(0, 2);
    plan.host = host_e'(pick);
    pick = random_range(0, 99);
    plan.stop = pick < 45 ? STOP_NONE : pick < 54 ? STOP_ABORT_STAGING : pick < 63 ? STOP_ABORT_MERGE :
        pick < 72 ? STOP_ABORT_PICK : pick < 82 ? STOP_STAGE_READ : pick < 91 ? STOP_STAGE_WRITE :
        STOP_RING_WRITE;
    plan.stop_pass = random_range(0, plan.passes - 1);
    plan.traffic = random_range(0, 1);
    plan.share_first_row = chance(20);
    plan.gap_max = random_range(0, 8);
    return plan;
  endfunction

  // RUN
  int  seed;
  int  frames_wanted;
  bit  perf_only;
  real mean_latency;

  initial begin
    plan_t plan;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames_wanted)) frames_wanted = 200;
    perf_only = $test$plusargs("perf");
    rng_state = 64'h2545_F491_4F6C_DD1D ^ longint'(seed);
    repeat (4) void'(random_word());
    rst_n = 1'b0;
    pass_start = 1'b0;
    merge_start = 1'b0;
    stop_rewind = 1'b0;
    ring_clear = 1'b0;
    rd_index = '0;
    stage_base = '0;
    stage_size = 16'd1;
    ring_base = '0;
    ring_size = 16'd2;
    rec_first_row = '0;
    merge_phase = 1'b0;
    frame_running = 1'b0;
    host = HOST_FAST;
    abort_clock = -1;
    abort_at_pick = 1'b0;
    abort_at_request = 1'b0;
    idle_inputs();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // The merge's rate at the read latency the budget assumes: uniform 32 to 96
    // clocks, full-rate write channels and a host that keeps up.
    plan = '{
        name: "perf",
        passes: 1,
        stripes: 16,
        records: perf_only ? 4000 : 1500,
        stage_size: 16384,
        ring_size: 8000,
        new_ring: 1,
        host: HOST_FAST,
        stop: STOP_NONE,
        stop_pass: 0,
        traffic: 2,
        share_first_row: 0,
        gap_max: 0
    };
    latency_sum = 0;
    latency_count = 0;
    run_frame(plan);
    mean_latency = real'(latency_sum) / real'(latency_count);
    $display(
        "tb_skr_merge: merge clocks per record at a mean read latency of 64 clocks: %0.2f (%0d records, %0d clocks, aim %0.1f)",
        real'(last_merge_clocks) / real'(last_merge_records), last_merge_records,
        last_merge_clocks, CM_AIM);
    $display(
        "tb_skr_merge: read latency drawn from %0d to %0d clocks a burst, %0.1f clocks from address to first beat on average",
        read_lat_min, read_lat_max, mean_latency);
    if (mean_latency < 60.0 || mean_latency > 68.0) begin
      $error("tb_skr_merge: the mean read latency of the measurement is not 64 clocks");
      failed++;
    end
    if (real'(last_merge_clocks) / real'(last_merge_records) > CM_AIM) begin
      $error("tb_skr_merge: the merge misses its aim of %0.1f clocks per record", CM_AIM);
      failed++;
    end

    if (!perf_only) begin
      // Directed cases first, then random frames.
      plan = '{
          name: "ring full, host asleep",
          passes: 2,
          stripes: 7,
          records: 60,
          stage_size: 100,
          ring_size: 20,
          new_ring: 1,
          host: HOST_ASLEEP,
          stop: STOP_NONE,
          stop_pass: 0,
          traffic: 1,
          share_first_row: 0,
          gap_max: 2
      };
      run_frame(plan);
      plan = '{
          name: "last record overflows",
          passes: 1,
          stripes: 5,
          records: 41,
          stage_size: 40,
          ring_size: 100,
          new_ring: 1,
          host: HOST_FAST,
          stop: STOP_NONE,
          stop_pass: 0,
          traffic: 0,
          share_first_row: 0,
          gap_max: 3
      };
      run_frame(plan);
      plan = '{
          name: "abort at a pick",
          passes: 1,
          stripes: 9,
          records: 80,
          stage_size: 200,
          ring_size: 50,
          new_ring: 1,
          host: HOST_SLOW,
          stop: STOP_ABORT_PICK,
          stop_pass: 0,
          traffic: 1,
          share_first_row: 1,
          gap_max: 1
      };
      run_frame(plan);
      plan = '{
          name: "staging read error",
          passes: 2,
          stripes: 4,
          records: 30,
          stage_size: 64,
          ring_size: 100,
          new_ring: 0,
          host: HOST_FAST,
          stop: STOP_STAGE_READ,
          stop_pass: 1,
          traffic: 0,
          share_first_row: 0,
          gap_max: 1
      };
      run_frame(plan);
      plan = '{
          name: "staging write error",
          passes: 1,
          stripes: 4,
          records: 30,
          stage_size: 64,
          ring_size: 100,
          new_ring: 0,
          host: HOST_FAST,
          stop: STOP_STAGE_WRITE,
          stop_pass: 0,
          traffic: 1,
          share_first_row: 0,
          gap_max: 1
      };
      run_frame(plan);
      plan = '{
          name: "ring write error",
          passes: 1,
          stripes: 4,
          records: 30,
          stage_size: 64,
          ring_size: 100,
          new_ring: 1,
          host: HOST_FAST,
          stop: STOP_RING_WRITE,
          stop_pass: 0,
          traffic: 1,
          share_first_row: 0,
          gap_max: 1
      };
      run_frame(plan);
      for (int f = 0; f < frames_wanted; f++) run_frame(random_plan(f));
      for (int f = 0; f < 4; f++) begin
        plan = '{
            name: $sformatf("abort at a slot request %0d", f),
            passes: 1,
            stripes: 9,
            records: 80,
            stage_size: 200,
            ring_size: (f < 2) ? 50 : 12,
            new_ring: 1,
            host: HOST_SLOW,
            stop: STOP_ABORT_REQUEST,
            stop_pass: 0,
            traffic: f % 2,
            share_first_row: 1,
            gap_max: 1
        };
        run_frame(plan);
      end

      $display(
          "tb_skr_merge: overflowed passes %0d, passes with ring-full drops %0d, split reads seen %0d",
          seen_overflow, seen_ring_full, seen_split);
      $display(
          "tb_skr_merge: stops %0d staging, %0d merge, %0d at a pick, %0d at a request, %0d late",
          seen_stop_staging, seen_stop_merge, seen_stop_pick, seen_stop_request, seen_late_records);
      $display("tb_skr_merge: errors %0d staging read, %0d staging write, %0d ring write",
               seen_read_error, seen_stage_write_error, seen_ring_write_error);
      if (seen_overflow == 0 || seen_ring_full == 0 || seen_stop_staging == 0 || seen_stop_merge == 0 ||
          seen_stop_pick == 0 || seen_stop_request == 0 || seen_late_records == 0 || seen_read_error == 0 ||
          seen_stage_write_error == 0 || seen_ring_write_error == 0 || (DESC_EN && seen_split == 0)) begin
        $error("tb_skr_merge: a scenario was never reached");
        failed++;
      end
    end
    $display("tb_skr_merge: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_skr_merge: FAILED");
    $finish;
  end

endmodule
