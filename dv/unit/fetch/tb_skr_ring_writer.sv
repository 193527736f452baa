// Ring writer and write arbiter against the ring rules, with a random AXI subordinate.
module tb_skr_ring_writer #(
    parameter bit DESC_EN = 1'b1
);

  import skr_pkg::*;
  import skr_unit_pkg::*;

  localparam int unsigned INDEX_W = 16;
  localparam int unsigned RING_BEATS = DESC_EN ? REC_BEATS : 1;
  localparam int unsigned RING_REC_BYTES = RING_BEATS * BEAT_BYTES;
  localparam addr_t BASE_REGION = 40'h00_2000_0000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors = 0;
  int unsigned seed;
  int now = 0;

  always @(posedge clk) now++;

  // DUT
  logic                     slot_req;
  logic                     slot_grant;
  logic                     rec_valid;
  logic                     rec_take;
  logic                     beat_valid;
  logic                     beat_ready;
  logic    [AXI_DATA_W-1:0] beat_data;
  addr_t                    ring_base;
  logic    [   INDEX_W-1:0] ring_size;
  logic                     ring_clear;
  logic    [   INDEX_W-1:0] rd_index;
  logic                     stop;
  logic                     stop_rewind;
  logic    [   INDEX_W-1:0] wr_index;
  logic    [   INDEX_W-1:0] issued_index;
  logic                     ring_idle;
  logic                     visible;
  logic                     drop_full;
  logic                     wr_error;
  logic    [          31:0] drop_error_count;
  logic                     drop_error_valid;

  logic                     ring_aw_valid;
  logic                     ring_aw_ready;
  addr_t                    ring_aw_addr;
  logic    [ AXI_LEN_W-1:0] ring_aw_len;
  logic                     ring_w_valid;
  logic                     ring_w_ready;
  logic    [AXI_DATA_W-1:0] ring_w_data;
  logic    [AXI_STRB_W-1:0] ring_w_strb;
  logic                     ring_w_last;
  logic                     ring_b_valid;
  logic                     ring_b_error;

  logic                     base_aw_valid;
  logic                     base_aw_ready;
  addr_t                    base_aw_addr;
  logic    [ AXI_LEN_W-1:0] base_aw_len;
  logic                     base_w_valid;
  logic                     base_w_ready;
  logic    [AXI_DATA_W-1:0] base_w_data;
  logic    [AXI_STRB_W-1:0] base_w_strb;
  logic                     base_w_last;
  logic                     base_b_valid;
  logic                     base_b_error;

  logic                     awvalid;
  logic                     awready;
  addr_t                    awaddr;
  logic    [ AXI_LEN_W-1:0] awlen;
  logic                     wvalid;
  logic                     wready;
  logic    [AXI_DATA_W-1:0] wdata;
  logic    [AXI_STRB_W-1:0] wstrb;
  logic                     wlast;
  logic                     bvalid;
  logic                     bready;
  logic    [  AXI_ID_W-1:0] bid;
  logic    [           1:0] bresp;

  skr_ring_writer #(
      .DESC_EN(DESC_EN)
  ) u_ring (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_slot_req        (slot_req),
      .o_slot_grant      (slot_grant),
      .i_rec_valid       (rec_valid),
      .o_rec_take        (rec_take),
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
      .o_wr_error        (wr_error),
      .o_drop_error_count(drop_error_count),
      .o_drop_error_valid(drop_error_valid),
      .o_aw_valid        (ring_aw_valid),
      .i_aw_ready        (ring_aw_ready),
      .o_aw_addr         (ring_aw_addr),
      .o_aw_len          (ring_aw_len),
      .o_w_valid         (ring_w_valid),
      .i_w_ready         (ring_w_ready),
      .o_w_data          (ring_w_data),
      .o_w_strb          (ring_w_strb),
      .o_w_last          (ring_w_last),
      .i_b_valid         (ring_b_valid),
      .i_b_error         (ring_b_error)
  );

  skr_axi_wr_arb u_arb (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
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

  // WRITE SUBORDINATE
  typedef struct {
    addr_t addr;
    int    beats;
  } burst_t;

  typedef struct {
    int   due;
    logic slverr;
    logic bad_id;
  } resp_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  logic [7:0] mem[addr_t];
  beat_t w_queue[$];
  burst_t aw_queue[$];
  resp_t b_queue[$];
  int w_beat_index = 0;
  int bursts_seen = 0;  // ring bursts
  logic ring_burst;
  int ready_pct = 100;
  int error_burst = -1;  // burst number answered with SLVERR
  int id_error_burst = -1;  // burst number answered with a wrong BID
  int error_split_armed = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      w_beat_index = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      if (bvalid && bready) void'(b_queue.pop_front());

      if (awvalid && awready) begin
        burst_t burst;
        burst.addr  = awaddr;
        burst.beats = awlen + 1;
        if (!axi_burst_legal(awaddr, int'(awlen))) begin
          errors++;
          $error("bad write burst %h len %0d", awaddr, awlen);
        end
        aw_queue.push_back(burst);
      end

      // Beats may arrive ahead of their address, so they wait in their own queue.
      if (wvalid && wready) begin
        beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_queue.push_back(beat);
      end

      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        addr_t beat_addr;
        beat_addr = aw_queue[0].addr + 16 * w_beat_index;
        for (int b = 0; b < 16; b++)
        if (w_queue[0].strb[b]) mem[beat_addr+b] = w_queue[0].data[8*b+:8];
        w_beat_index++;
        if (w_queue[0].last !== (w_beat_index == aw_queue[0].beats)) begin
          errors++;
          $error("WLAST %b at beat %0d of %0d", w_queue[0].last, w_beat_index, aw_queue[0].beats);
        end
        void'(w_queue.pop_front());
        if (w_beat_index == aw_queue[0].beats) begin
          resp_t resp;
          resp.due    = now + $urandom_range(12, 1);
          // chosen errors fall on ring bursts only
          ring_burst = (aw_queue[0].addr < BASE_REGION);
          resp.slverr = ring_burst && (bursts_seen == error_burst);
          // first half of a record split at 4 KB
          if (error_split_armed && aw_queue[0].beats < RING_BEATS &&
              ((aw_queue[0].addr + 16 * aw_queue[0].beats) % AXI_BOUNDARY == 0) &&
              ring_burst) begin
            resp.slverr = 1'b1;
            error_split_armed = 0;
          end
          resp.bad_id = ring_burst && (bursts_seen == id_error_burst);
          b_queue.push_back(resp);
          if (ring_burst) bursts_seen++;
          void'(aw_queue.pop_front());
          w_beat_index = 0;
        end
      end

      awready <= ($urandom_range(99) < ready_pct);
      wready  <= ($urandom_range(99) < ready_pct);
      if (b_queue.size() != 0 && b_queue[0].due <= now && !(bvalid && !bready)) begin
        bvalid <= 1'b1;
        bresp  <= b_queue[0].slverr ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        bid    <= b_queue[0].bad_id ? 4'd2 : 4'd0;
      end else if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
    end
  end

  // BASE WRITER STAND-IN
  int base_bursts_sent = 0;
  int base_responses = 0;
  int base_beats_left = 0;
  int base_enable = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      base_aw_valid <= 1'b0;
      base_w_valid  <= 1'b0;
      base_beats_left = 0;
    end else begin
      if (base_aw_valid && base_aw_ready) base_aw_valid <= 1'b0;
      if (base_w_valid && base_w_ready) begin
        base_beats_left--;
        base_w_data <= {4{$urandom}};
        base_w_last <= (base_beats_left == 1);
        if (base_beats_left == 0) base_w_valid <= 1'b0;
      end
      if (base_enable && !base_aw_valid && base_beats_left == 0 && $urandom_range(9) == 0) begin
        base_aw_valid <= 1'b1;
        base_aw_addr  <= BASE_REGION + 256 * base_bursts_sent;
        base_aw_len   <= AXI_LEN_W'($urandom_range(15));
        base_bursts_sent++;
      end
      if (base_aw_valid && base_aw_ready) begin
        base_beats_left = base_aw_len + 1;
        base_w_valid <= 1'b1;
        base_w_data  <= {4{$urandom}};
        base_w_strb  <= '1;
        base_w_last  <= (base_aw_len == 0);
      end
      if (base_b_valid) base_responses++;
    end
  end

  // RING MODEL
  record_t pick_rec;
  record_t expected[int];  // record expected at each ring index
  int model_issued = 0;
  int model_visible = 0;
  int jobs_sent = 0;
  int drops_full_expected = 0;
  int drops_full_seen = 0;
  int visible_seen = 0;
  int wr_errors_seen = 0;
  int stopped_jobs = 0;
  logic model_blocked = 1'b0;

  function automatic record_t random_record();
    record_t r;
    r = '0;
    for (int i = 0; i < $bits(record_t) / 32; i++) r[32*i+:32] = $urandom;
    return r;
  endfunction

  function automatic void check_record(input int index);
    addr_t   addr;
    record_t seen;
    addr = ring_base + RING_REC_BYTES * index;
    for (int b = 0; b < RING_REC_BYTES; b++) begin
      if (!mem.exists(addr + b)) seen[8*b+:8] = 8'hxx;
      else seen[8*b+:8] = mem[addr+b];
    end
    if (seen[8*RING_REC_BYTES-1:0] !== expected[index][8*RING_REC_BYTES-1:0]) begin
      errors++;
      $error("record %0d in memory differs", index);
    end
  endfunction

  // Slot decisions seen at the ring writer's input.
  always @(posedge clk) begin
    if (rst_n && slot_req) begin
      int next;
      next = (model_issued + 1) % ring_size;
      jobs_sent++;
      if (stop) stopped_jobs++;
      else if (next == rd_index) drops_full_expected++;
      else begin
        expected[model_issued] = pick_rec;
        model_issued = next;
      end
    end
    if (rst_n && drop_full) drops_full_seen++;
    if (rst_n && visible && model_blocked) begin
      errors++;
      $error("record made visible after a failed record");
    end
    if (rst_n && wr_error) begin
      wr_errors_seen++;
      model_blocked = 1'b1;
    end
    if (rst_n && (stop_rewind || ring_clear)) model_blocked = 1'b0;
    if (rst_n && visible) begin
      visible_seen++;
      check_record(model_visible);
      model_visible = (model_visible + 1) % ring_size;
      if (wr_index != model_visible) begin
        errors++;
        $error("visible index %0d, expected %0d", wr_index, model_visible);
      end
    end
  end

  // COPY BUFFER STAND-IN
  // Records of granted slots are offered after a random wait, and a taken record's
  // beats follow without a gap, as the copy buffer gives them.
  // The grant answers the request of the clock before.
  record_t copy_recs[$];
  record_t asked_rec;
  logic [AXI_DATA_W-1:0] beat_queue[$];
  int offer_wait = 0;

  always @(posedge clk) begin
    if (!rst_n || stop_rewind) begin
      copy_recs.delete();
      offer_wait = 0;
    end else begin
      if (slot_grant) copy_recs.push_back(asked_rec);
      if (slot_req) asked_rec = pick_rec;
      if (rec_take) begin
        for (int b = 0; b < RING_BEATS; b++) beat_queue.push_back(copy_recs[0][AXI_DATA_W*b+:AXI_DATA_W]);
        void'(copy_recs.pop_front());
        offer_wait = $urandom_range(6);
      end else if (offer_wait > 0) begin
        offer_wait--;
      end
      if (beat_valid && beat_ready) void'(beat_queue.pop_front());
    end
  end

  always @(negedge clk) begin
    rec_valid  = (copy_recs.size() != 0) && (offer_wait == 0);
    beat_valid = (beat_queue.size() != 0);
    beat_data  = beat_valid ? beat_queue[0] : '0;
  end

  // Once a record's first beat is taken, the rest follow in the next clocks.
  int ring_beats_left = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (ring_beats_left != 0 && !ring_w_valid) begin
        errors++;
        $error("gap in the beats of a record");
      end
      if (ring_w_valid && ring_w_ready) begin
        if (ring_beats_left == 0) ring_beats_left = RING_BEATS;
        ring_beats_left--;
      end
    end
  end

  // STIMULUS
  // A pick asks for a slot for one clock, with its record beside it.
  task automatic send_records(input int count, input int gap_max);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      slot_req = 1'b1;
      pick_rec = random_record();
      @(negedge clk);
      slot_req = 1'b0;
      repeat ($urandom_range(gap_max)) @(negedge clk);
    end
  endtask

  task automatic wait_ring_idle();
    int count;
    count = 0;
    @(posedge clk);
    // Records left in the copy buffer at a stop are never written.
    while ((!ring_idle || (copy_recs.size() != 0 && !stop) || base_bursts_sent != base_responses ||
            base_aw_valid) && count < 20000) begin
      @(posedge clk);
      count++;
    end
    if (count >= 20000) begin
      errors++;
      $error("ring writer not idle");
    end
  endtask

  // The host takes every visible record.
  task automatic drain_host();
    rd_index <= wr_index;
    @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    slot_req = 1'b0;
    pick_rec = '0;
    ring_base = 40'h00_1000_0F80;  // record 0 crosses a 4 KB boundary
    ring_size = 16'd40;
    ring_clear = 1'b0;
    rd_index = '0;
    stop = 1'b0;
    stop_rewind = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    ring_clear <= 1'b1;
    @(posedge clk);
    ring_clear <= 1'b0;

    $display("phase: fill at %0t", $time);
    // fill the ring with the host asleep, so the last records are dropped as full
    base_enable = 1;
    send_records(45, 3);
    wait_ring_idle();
    if (drops_full_expected != 45 - 39) begin
      errors++;
      $error("%0d ring-full drops modelled, expected 6", drops_full_expected);
    end

    $display("phase: stream at %0t", $time);
    // host drains while records stream and the bus stalls
    ready_pct = 60;
    fork
      send_records(150, 20);
      repeat (60) begin
        repeat ($urandom_range(80, 20)) @(posedge clk);
        drain_host();
      end
    join
    wait_ring_idle();
    drain_host();

    $display("phase: error at %0t", $time);
    // a failed response holds the visible index, then the stop rewinds the issued index
    // Records of one beat never split, so the error then falls on a chosen burst.
    if (RING_BEATS > 1) error_split_armed = 1;
    else error_burst = bursts_seen + 4;
    fork
      send_records(40, 4);
      begin
        fork
          wait (wr_errors_seen != 0);
          repeat (20000) @(posedge clk);
        join_any
        repeat (30) @(posedge clk);
        stop <= 1'b1;
      end
    join
    wait_ring_idle();
    if (issued_index == wr_index) begin
      errors++;
      $error("no record was left invisible by the error");
    end
    begin
      int unseen;
      unseen = (model_issued - model_visible + ring_size) % ring_size;
      stop_rewind <= 1'b1;
      @(posedge clk);
      stop_rewind <= 1'b0;
      @(posedge clk);
      if (!drop_error_valid || drop_error_count != unseen) begin
        errors++;
        $error("drop count %0d (valid %b), expected %0d", drop_error_count, drop_error_valid,
               unseen);
      end
      if (issued_index != wr_index) begin
        errors++;
        $error("issued index %0d after rewind, visible %0d", issued_index, wr_index);
      end
      model_issued = model_visible;
      stopped_jobs = 0;
    end
    stop <= 1'b0;
    if (error_split_armed) begin
      errors++;
      $error("no split record met the error");
    end
    @(posedge clk);

    $display("phase: bad id at %0t", $time);
    // the next frame on the same ring continues from the visible index, and a wrong BID fails
    drain_host();
    id_error_burst = bursts_seen + 2;
    fork
      send_records(10, 5);
      begin
        wait (wr_errors_seen > 1);
        stop <= 1'b1;
      end
    join
    wait_ring_idle();
    stop_rewind <= 1'b1;
    @(posedge clk);
    stop_rewind <= 1'b0;
    model_issued = model_visible;
    stop <= 1'b0;
    @(posedge clk);

    $display("phase: new ring at %0t", $time);
    // a new ring clears both indices
    ring_base  <= 40'h00_3000_0000;
    ring_size  <= 16'd8;
    ring_clear <= 1'b1;
    rd_index   <= '0;
    @(posedge clk);
    ring_clear <= 1'b0;
    model_issued  = 0;
    model_visible = 0;
    send_records(12, 2);
    base_enable = 0;
    wait_ring_idle();

    repeat (10) @(posedge clk);
    $display("jobs %0d, visible %0d, full drops %0d, write errors %0d, base bursts %0d", jobs_sent,
             visible_seen, drops_full_seen, wr_errors_seen, base_responses);
    if (drops_full_seen != drops_full_expected || drops_full_seen == 0) begin
      errors++;
      $error("%0d ring-full drops, expected %0d", drops_full_seen, drops_full_expected);
    end
    if (wr_errors_seen < 2) begin
      errors++;
      $error("%0d write errors flagged", wr_errors_seen);
    end
    if (base_responses != base_bursts_sent || base_responses == 0) begin
      errors++;
      $error("%0d base responses for %0d bursts", base_responses, base_bursts_sent);
    end
    if (errors == 0) $display("PASS tb_skr_ring_writer");
    else $fatal(1, "FAIL tb_skr_ring_writer: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(20_000_000);
    $fatal(1, "FAIL tb_skr_ring_writer: time limit");
  end

endmodule
