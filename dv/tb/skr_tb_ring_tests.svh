// PORT EVENTS
// Taken at falling edges, where cycle is settled and every input holds the
// value that the next rising edge samples. Edge n is the rising edge that
// brings cycle to n.
typedef struct {
  longint at_edge;
  longint addr;
  int     len;
} aw_event_t;

aw_event_t aw_log[$];  // AW handshakes
aw_event_t ar_log[$];  // AR handshakes
longint apb_edge[int];  // last access phase at each address
longint irq_rise_edge = -1;
logic irq_before = 0;

always @(negedge clk) begin
  if (awvalid === 1'b1 && awready === 1'b1)
    aw_log.push_back('{at_edge: cycle + 1, addr: longint'(awaddr), len: int'(awlen)});
  if (arvalid === 1'b1 && arready === 1'b1)
    ar_log.push_back('{at_edge: cycle + 1, addr: longint'(araddr), len: int'(arlen)});
  if (psel === 1'b1 && penable === 1'b1) apb_edge[int'(paddr)] = cycle + 1;
  if (irq === 1'b1 && irq_before !== 1'b1) irq_rise_edge = cycle;
  irq_before = irq;
end

// The first AW handshake at an address, or -1.
function automatic longint aw_edge_at(longint addr);
  foreach (aw_log[index]) if (aw_log[index].addr == addr) return aw_log[index].at_edge;
  return -1;
endfunction

// The first AW handshake in the ring, or -1.
function automatic longint first_ring_aw();
  foreach (aw_log[index])
  if (aw_log[index].addr >= ring_base &&
      aw_log[index].addr < ring_base + longint'(ring_size) * RECORD_BYTES)
    return aw_log[index].addr;
  return -1;
endfunction

// The first AR handshake at an address, or -1.
function automatic longint ar_edge_at(longint addr);
  foreach (ar_log[index]) if (ar_log[index].addr == addr) return ar_log[index].at_edge;
  return -1;
endfunction

// A write whose access phase completes at the given edge.
task automatic timed_write(input logic [11:0] addr, input logic [31:0] data, input longint target);
  logic [31:0] ignored;
  bit error, ready_first;
  apb_request(APB_TIMED, 1, addr, data, 4'hF, int'(target), ignored, error, ready_first);
  check(!error, $sformatf("PSLVERR on the timed write of 0x%03h", addr));
endtask

// Write bursts of records from a ring index, two for a record across 4 KB.
function automatic int ring_burst_count(longint base, int size, int first, int count);
  int bursts = 0;
  for (int index = 0; index < count; index++) begin
    longint addr = base + longint'((first + index) % size) * RECORD_BYTES;
    bursts += addr / AXI_BOUNDARY != (addr + RECORD_BYTES - 1) / AXI_BOUNDARY ? 2 : 1;
  end
  return bursts;
endfunction

// Write bursts of the first records of a pass in the staging buffer.
function automatic int stage_burst_count(int count);
  longint base = staged_addr(int'(REG_STAGE_BASE_LO));
  return ring_burst_count(base, count + 1, 0, count);
endfunction

// Fills ring slots with a pattern that no record carries.
task automatic paint_ring(input longint base, input int records);
  int unsigned pattern[4] = '{32'hA5A5_5A5A, 32'h5A5A_A5A5, 32'hDEAD_0001, 32'hDEAD_0002};
  for (longint offset = 0; offset < longint'(records) * RECORD_BYTES; offset += 16)
    skr_mem_write_beat(base + offset, pattern, 16'hFFFF);
endtask

// RING SHRINK
task automatic check_new_ring_begin(input string what);
  logic [31:0] status, write_index, read_index;
  int bursts;
  reg_read(REG_STATUS, status);
  reg_read(REG_RING_WR, write_index);
  reg_read(REG_RING_RD, read_index);
  bursts = u_mem.write_bursts;
  check(status[STATUS_BUSY] && !status[STATUS_DRAIN_WAIT], $sformatf(
        "%0s: STATUS 0x%08h, the frame has not begun", what, status));
  check_equal(status[23:16], 0, {what, ": STATUS.CFG_CODE"});
  expect_reg(REG_ERR_INFO, 0, '1, {what, ": ERR_INFO"});
  check(bursts == 0, {what, ": a record was written before the indices were read"});
  check_equal(write_index, 0, {what, ": RING_WR right after the begin"});
  check_equal(read_index, 0, {what, ": RING_RD right after the begin"});
endtask

// Frames of a dense scene take a ring of 8,192 records past index 4,096,
// then a ring of 4,096 is started. With +NO_DRAIN the host still holds
// records and the start must wait for them.
task automatic test_ring_shrink();
  bit drained = !$test$plusargs("NO_DRAIN");
  int large_ring = 8192, small_ring = 4096, count, small_count, frames, write_index;
  longint small_base = drained ? RING_ADDR : RING_ADDR + 40'h40_0000;
  logic [31:0] data;

  program_frame("dense_1024x256", "low_contrast", 0, 512, 0, 1, large_ring, count);
  check(count > 0, "the dense scene gives records");
  if (count == 0) finish_run();
  frames = (small_ring + count - 1) / count;
  check(frames * count < large_ring, "the frames fit the large ring");
  apb_write(REG_INT_ENABLE, IRQ_DONE);

  // fill past the new size
  for (int frame = 1; frame <= frames; frame++) begin
    expect_model_records();
    start_frame();
    host_on = drained || frame < frames;
    wait_done($sformatf("frame %0d in the large ring", frame));
    if (host_on) check_clean_end(expected_records);
    else check_counters(0);
  end
  reg_read(REG_RING_WR, data);
  write_index = int'(data);
  check_equal(write_index, frames * count, "RING_WR in the large ring");
  check(write_index >= small_ring, $sformatf(
        "RING_WR %0d at or above the new size %0d", write_index, small_ring));
  if (drained) expect_reg(REG_RING_RD, write_index, '1, "RING_RD after the drain");
  else check(host_read != write_index, "the host leaves records in the large ring");
  $display("%0s: %0d frames of %0d records, RING_WR %0d, RING_RD %0d", test_name, frames, count,
           write_index, host_read);

  // the smaller ring
  program_frame("dense_128x64", "low_contrast", 0, 64, 0, 1, small_ring, small_count);
  if (small_base != RING_ADDR) set_ring(small_base, small_ring);
  paint_ring(small_base, small_count + 16);

  if (drained) begin
    clear_expected();
    expect_model_records();
    aw_log.delete();
    start_frame();
    check_new_ring_begin("start in a drained ring");
  end else begin
    // The start waits, and the indices stay, until RING_RD equals RING_WR.
    apb_write(REG_INT_STATUS, IRQ_DONE);
    axi_quiet = 1;
    apb_write(REG_CTRL, 1 << CTRL_START);
    repeat (50) @(posedge clk);
    expect_reg(REG_STATUS, 1 << STATUS_DRAIN_WAIT, 32'h00FF_0007, "STATUS with records left");
    expect_reg(REG_RING_WR, write_index, '1, "RING_WR while the start waits");
    expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO while the start waits");
    expect_reg(REG_INT_STATUS, 0, '1, "INT_STATUS while the start waits");
    expect_reg(REG_CNT_RECORDS, count, '1, "CNT_RECORDS while the start waits");

    host_poll(100);
    repeat (50) @(posedge clk);
    check(host_read != write_index, "records left after a partial drain");
    expect_reg(REG_STATUS, 1 << STATUS_DRAIN_WAIT, 32'h00FF_0007, "STATUS after a partial drain");
    expect_reg(REG_RING_RD, host_read, '1, "RING_RD after a partial drain");

    while (host_read != write_index) begin
      take_record(host_read);
      host_read = (host_read + 1) % ring_size;
    end
    check_equal(records_taken, frames * count, "records taken from the large ring");
    check_equal(expected_taken, frames * count, "records of the large ring matched in order");

    clear_expected();
    expect_model_records();
    take_staged_ring();
    arm_checker();
    u_mem.restart_counts();
    aw_log.delete();
    start_cycle = u_mem.cycle;
    axi_quiet   = 0;
    apb_write(REG_RING_RD, write_index);
    check_new_ring_begin("start after the drain");
  end

  host_on = 1;
  wait_done("frame in the smaller ring");
  check_equal(first_ring_aw(), small_base, "first record address in the smaller ring");
  check_clean_end(small_count);
endtask

// ABORT BETWEEN THE BURSTS OF A RECORD
// AWREADY is held low after the first burst of record 1, which crosses 4 KB,
// until the abort write has completed.
task automatic test_abort_mid_record();
  longint record = RING_ADDR + RECORD_BYTES;
  longint boundary = (record + RECORD_BYTES) & ~longint'(AXI_BOUNDARY - 1);
  longint limit, abort_edge;
  int count, bursts_at_abort, after = 0;
  logic [31:0] records, jobs, dropped, full;

  program_frame("blobs_256x128", "one_octave", 0, 64, 0, 1, 0, count);
  expect_model_records();
  check(count >= 3, "the scene gives records past the split one");
  check(boundary > record, "record 1 of the ring crosses 4 KB");
  u_mem.aw_stall_addr = record;
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  aw_log.delete();
  start_frame();
  host_on = 1;

  limit   = cycle + 10 * front_pairs() + 50_000;
  while (!u_mem.aw_stalled && irq !== 1'b1 && cycle < limit) @(posedge clk);
  check(u_mem.aw_stalled, "the first burst of record 1 was accepted");
  if (!u_mem.aw_stalled) finish_run();
  bursts_at_abort = u_mem.write_bursts;
  apb_write(REG_CTRL, 1 << CTRL_ABORT);
  abort_edge = apb_edge[int'(REG_CTRL)];
  check_equal(u_mem.write_bursts, bursts_at_abort, "write bursts accepted while AWREADY is low");
  repeat (pick(host_rand, 4, 40)) @(posedge clk);
  @(negedge clk);
  u_mem.aw_stalled = 0;
  wait_done("abort between the bursts of record 1", 20_000);
  $display("%0s: abort at edge %0d after %0d write bursts", test_name, abort_edge, bursts_at_abort);

  // Only the second burst of record 1 may follow the abort.
  foreach (aw_log[index]) begin
    if (aw_log[index].at_edge <= abort_edge) continue;
    after++;
    if (after == 1) begin
      check_equal(aw_log[index].addr, boundary, "address of the burst after the abort");
      check_equal(aw_log[index].len, (record + RECORD_BYTES - boundary) / 16 - 1,
                  "AWLEN of the burst after the abort");
    end else begin
      check(0, $sformatf("burst at 0x%010h issued after the abort", aw_log[index].addr));
    end
  end
  check_equal(after, 1, "bursts issued after the abort");
  check(aw_edge_at(record) > 0 && aw_edge_at(record) < abort_edge,
        "first burst of record 1 accepted before the abort");

  repeat (200) @(posedge clk);
  host_drain();
  expect_reg(REG_ERR_INFO, 1 << ERR_ABORTED, '1, "ERR_INFO after the abort");
  expect_reg(REG_INT_STATUS, IRQ_DONE, '1, "INT_STATUS after the abort");
  expect_reg(REG_STATUS, 0, 32'h0000_0007, "STATUS after the abort");
  reg_read(REG_CNT_RECORDS, records);
  reg_read(REG_CNT_RECORD_JOBS, jobs);
  reg_read(REG_CNT_DROP_ERROR, dropped);
  reg_read(REG_CNT_DROP_RING_FULL, full);
  $display("%0s: CNT_RECORD_JOBS %0d, CNT_RECORDS %0d, CNT_DROP_RING_FULL %0d, CNT_DROP_ERROR %0d",
           test_name, jobs, records, full, dropped);

  // Every response of records 0 and 1 was OKAY, so both are visible.
  check_equal(records_taken, 2, "records visible after the abort");
  check_equal(records, 2, "CNT_RECORDS after the abort");
  expect_reg(REG_RING_WR, 2, '1, "RING_WR after the abort");
  check_equal(full, 0, "CNT_DROP_RING_FULL after the abort");
  check_counters(1);

  // a clean frame continues at RING_WR
  u_mem.aw_stall_addr = -1;
  clear_interrupts();
  clear_expected();
  expect_model_records();
  aw_log.delete();
  start_frame();
  host_on = 1;
  wait_done("frame after the abort");
  check_equal(first_ring_aw(), RING_ADDR + 2 * RECORD_BYTES, "first record after the abort");
  check_clean_end(count);
endtask

// REQUESTS THAT MEET
// Runs a frame whose last write response waits until the test releases it,
// and returns the cycle count at the falling edge of the release.
task automatic hold_last_response(input int count, input string what, output longint released);
  longint limit;
  u_mem.response_release = 0;
  start_frame();
  u_mem.response_hold = stage_burst_count(count) +
      ring_burst_count(ring_base, ring_size, host_read, count);
  host_on = 1;
  limit = cycle + 10 * front_pairs() + 50_000;
  while (!u_mem.response_waiting && irq !== 1'b1 && cycle < limit) @(posedge clk);
  check(u_mem.response_waiting, {what, ": the last write response is held"});
  if (!u_mem.response_waiting) finish_run();
  host_stop();

  // The pass still reads and filters the last rows. Release only once the
  // read channel has been quiet for long enough that the response is all
  // the frame waits for.
  while (cycle < limit && (u_mem.outstanding() > 1 || u_mem.cycle - u_mem.last_r_cycle < 5000))
    @(posedge clk);
  check(u_mem.outstanding() == 1, {what, ": only the held response is open"});
  check(irq !== 1'b1, {what, ": DONE before the last write response"});
  check_equal(u_mem.write_bursts, u_mem.response_hold, {what, ": write bursts of the frame"});
  irq_rise_edge = -1;
  @(negedge clk);
  released = cycle;
  u_mem.response_release = 1;
endtask

// A W1C of INT_STATUS.DONE in the clock DONE is set. The first frame
// measures the clocks from the release of the last response to DONE.
task automatic test_meet_done();
  int count, lag;
  longint released, target;

  set_traffic("steady");
  program_frame("blobs_256x128", "one_octave", 0, 64, 0, 1, 0, count);
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  expect_model_records();
  hold_last_response(count, "frame 1", released);
  wait_done("frame 1", 1000);
  u_mem.response_hold = 0;
  lag = int'(irq_rise_edge - released);
  $display("%0s: DONE set %0d clocks after the falling edge of the release", test_name, lag);
  check(lag >= 2 && lag < 1000, $sformatf("DONE %0d clocks after the release", lag));

  // o_irq follows INT_ENABLE in the clock of the write
  @(negedge clk);
  target = cycle + 6;
  fork
    timed_write(REG_INT_ENABLE, 0, target);
  join_none
  while (cycle < target - 1) @(negedge clk);
  check(irq === 1'b1, "o_irq before the INT_ENABLE write");
  @(negedge clk);
  check(irq === 1'b0, "o_irq in the clock after the INT_ENABLE write");
  check_equal(apb_edge[int'(REG_INT_ENABLE)], target, "edge of the timed INT_ENABLE write");
  apb_write(REG_INT_ENABLE, IRQ_DONE);
  check_clean_end(count);

  // second frame with the W1C planned for the clock DONE is set
  expect_model_records();
  hold_last_response(count, "frame 2", released);

  // The timed write needs four clocks' notice, so the release waits for it.
  u_mem.response_release = 0;
  released = cycle + 4;
  target = released + lag;
  fork
    timed_write(REG_INT_STATUS, IRQ_DONE, target);
  join_none
  while (cycle < released) @(negedge clk);
  u_mem.response_release = 1;
  while (cycle < target + 10) @(negedge clk);

  check_equal(apb_edge[int'(REG_INT_STATUS)], target, "edge of the W1C of DONE");
  if (irq_rise_edge < 0)
    check(0, $sformatf("INT_STATUS.DONE cleared by the W1C at edge %0d, set in that clock", target
          ));
  else check_equal(irq_rise_edge, target, "edge at which DONE was set, against the W1C");
  expect_reg(REG_INT_STATUS, IRQ_DONE, '1, "INT_STATUS.DONE after a W1C in the clock it was set");
  wait_done("frame 2", 100);
  if (irq_rise_edge > 0) done_cycle = irq_rise_edge;
  u_mem.response_hold = 0;
  check_clean_end(2 * count);
endtask

// A RING_RD write that frees a slot of a full ring, in the clock of the
// staging read that a record would have had. Frame 1 in a ring of 16 reads
// record 14 from staging at a clock measured from the START write. Frame 2
// runs the same way in a ring of 15, which is full when the merge picks
// record 14, and the host frees record 0 at the measured clock. The slot
// decision comes before that read, so record 14 must stay dropped and
// unread. A decision taken with the new index would have kept it.
task automatic test_meet_ring_rd();
  int ring = 16, count, lag, before_lag, last = ring - 2, kept = -1;
  longint second_base = RING_ADDR + 40'h10_0000;
  longint target, read_edge, slot, stage_base, stage_last, stage_before;
  logic [31:0] records, full;
  int unsigned words[RECORD_WORDS];

  set_traffic("steady");
  program_frame("dense_128x64", "low_contrast", 0, 64, 0, 1, ring, count);
  check(count > ring + 2, "the scene gives more records than the ring holds");
  apb_write(REG_INT_ENABLE, IRQ_DONE);

  // frame 1: record 14 takes the last slot
  expect_model_records();
  stage_base   = staged_addr(int'(REG_STAGE_BASE_LO));
  stage_last   = stage_base + longint'(skr_model_record_stage_index(last)) * RECORD_BYTES;
  stage_before = stage_base + longint'(skr_model_record_stage_index(last - 1)) * RECORD_BYTES;
  take_staged_ring();
  arm_checker();
  u_mem.restart_counts();
  apb_write(REG_INT_STATUS, IRQ_DONE);
  ar_log.delete();
  axi_quiet   = 0;
  start_cycle = u_mem.cycle;
  @(negedge clk);
  target = cycle + 6;
  timed_write(REG_CTRL, 1 << CTRL_START, target);
  wait_done("frame 1 in a ring of 16");
  read_edge = ar_edge_at(stage_last);
  check(read_edge > target, "record 14 read from staging in frame 1");
  lag = int'(read_edge - target);
  before_lag = int'(ar_edge_at(stage_before) - target);
  $display("%0s: record 14 read from staging %0d clocks after the START write", test_name, lag);
  reg_read(REG_CNT_RECORDS, records);
  reg_read(REG_CNT_DROP_RING_FULL, full);
  check_equal(records, ring - 1, "CNT_RECORDS of frame 1");
  check_equal(full, count - (ring - 1), "CNT_DROP_RING_FULL of frame 1");
  expect_reg(REG_CNT_CANDIDATES, skr_model_counter(int'(REG_CNT_CANDIDATES)), '1,
             "CNT_CANDIDATES of frame 1");
  check_counters(1);
  host_drain();
  check_equal(records_taken, ring - 1, "records taken in frame 1");

  // frame 2 in a ring of 15, freed in the clock of that read
  set_ring(second_base, ring - 1);
  clear_expected();
  expect_model_records();
  take_staged_ring();
  arm_checker();
  u_mem.restart_counts();
  apb_write(REG_INT_STATUS, IRQ_DONE);
  ar_log.delete();
  axi_quiet   = 0;
  start_cycle = u_mem.cycle;
  @(negedge clk);
  target = cycle + 6;
  fork
    begin
      timed_write(REG_CTRL, 1 << CTRL_START, target);
      timed_write(REG_RING_RD, 1, target + lag);
    end
  join_none
  wait_done("frame 2 in a ring of 15");
  check_equal(apb_edge[int'(REG_RING_RD)], target + lag, "edge of the RING_RD write");
  check_equal(ar_edge_at(stage_before), target + before_lag,
              "staging read of record 13 against frame 1");
  check_equal(ar_edge_at(stage_last), -1, "staging read of record 14, dropped before the write");
  expect_reg(REG_ERR_INFO, 0, '1, "ERR_INFO after a RING_RD write of a held record");
  expect_reg(REG_RING_RD, 1, '1, "RING_RD of frame 2");

  // One record picked after the write takes the freed slot.
  reg_read(REG_CNT_RECORDS, records);
  reg_read(REG_CNT_DROP_RING_FULL, full);
  $display("%0s: frame 2 made %0d records visible, %0d dropped for a full ring", test_name,
           records, full);
  check_equal(records, ring - 1, "CNT_RECORDS of frame 2");
  check_equal(records + full, count, "records and ring-full drops of frame 2");
  expect_reg(REG_RING_WR, 0, '1, "RING_WR of frame 2");
  check_counters(1);
  slot = ring_base + longint'(last) * RECORD_BYTES;
  for (int word = 0; word < RECORD_WORDS; word += 4) begin
    int unsigned beat[4];
    skr_mem_read_beat(slot + 4 * word, beat);
    for (int part = 0; part < 4; part++) words[word+part] = beat[part];
  end
  for (int index = 0; index < count; index++)
    if (record_matches(index, words)) begin
      kept = index;
      break;
    end
  check(kept > last, $sformatf("ring slot 14 holds record %0d, a record after 14", kept));
  if (kept > last)
    check(ar_edge_at(stage_base + longint'(skr_model_record_stage_index(kept)) * RECORD_BYTES
          ) > target + lag, "the record in slot 14 read from staging after the write");
endtask

// B handshakes, in the order of the AW handshakes they answer.
longint b_edges[$];

always @(negedge clk) if (bvalid === 1'b1 && bready === 1'b1) b_edges.push_back(cycle + 1);

// The edge of the last write response of ring record index, or -1.
function automatic longint ring_visible_edge(int index);
  longint slot = ring_base + longint'(index) * RECORD_BYTES;
  int last_burst = -1;
  foreach (aw_log[burst])
  if (aw_log[burst].addr >= slot && aw_log[burst].addr < slot + RECORD_BYTES) last_burst = burst;
  return last_burst >= 0 && last_burst < b_edges.size() ? b_edges[last_burst] : -1;
endfunction

// RING_RD writes in the clock RING_WR advances. Frame 1 measures the edges
// at which records 3 and 5 become visible. Frame 2 runs the same way in a
// new ring, writes RING_RD = 4 in the clock record 3 becomes visible, which
// names a record the host cannot yet hold, and RING_RD = 5 in the clock
// record 5 becomes visible, which frees records 0 to 4.
task automatic test_ring_rd_visible();
  int ring = 128, count;
  int first = 3, second = 5;
  longint second_base = RING_ADDR + 40'h10_0000;
  longint target, first_edge, second_edge, first_write = -1;
  int first_lag, second_lag;
  logic [31:0] records, errors;

  set_traffic("steady");
  program_frame("dense_128x64", "low_contrast", 0, 64, 0, 1, ring, count);
  check(count > second + 1 && count < ring, "the scene fills part of the ring");
  apb_write(REG_INT_ENABLE, IRQ_DONE);

  // frame 1: edges of the visible index
  expect_model_records();
  take_staged_ring();
  arm_checker();
  u_mem.restart_counts();
  apb_write(REG_INT_STATUS, IRQ_DONE);
  aw_log.delete();
  b_edges.delete();
  axi_quiet   = 0;
  start_cycle = u_mem.cycle;
  @(negedge clk);
  target = cycle + 6;
  timed_write(REG_CTRL, 1 << CTRL_START, target);
  wait_done("frame 1");
  first_edge  = ring_visible_edge(first);
  second_edge = ring_visible_edge(second);
  check(first_edge > target && second_edge > first_edge + 8, $sformatf(
        "records 3 and 5 visible at edges %0d and %0d", first_edge, second_edge));
  first_lag  = int'(first_edge - target);
  second_lag = int'(second_edge - target);
  $display("%0s: records 3 and 5 visible %0d and %0d clocks after the START write", test_name,
           first_lag, second_lag);
  check_clean_end(count);

  // frame 2 with both writes
  set_ring(second_base, ring);
  clear_expected();
  expect_model_records();
  take_staged_ring();
  arm_checker();
  u_mem.restart_counts();
  apb_write(REG_INT_STATUS, IRQ_DONE);
  apb_write(REG_ERR_INFO, '1);
  aw_log.delete();
  b_edges.delete();
  axi_quiet   = 0;
  start_cycle = u_mem.cycle;
  @(negedge clk);
  target = cycle + 6;
  fork
    begin
      timed_write(REG_CTRL, 1 << CTRL_START, target);
      timed_write(REG_RING_RD, first + 1, target + first_lag);
      first_write = apb_edge[int'(REG_RING_RD)];
      timed_write(REG_RING_RD, second, target + second_lag);
    end
  join_none
  wait_done("frame 2");
  check_equal(ring_visible_edge(first), target + first_lag, "edge at which record 3 is visible");
  check_equal(ring_visible_edge(second), target + second_lag, "edge at which record 5 is visible");
  check_equal(first_write, target + first_lag, "edge of the RING_RD write of 4");
  check_equal(apb_edge[int'(REG_RING_RD)], target + second_lag, "edge of the RING_RD write of 5");
  reg_read(REG_ERR_INFO, errors);
  check_equal(errors, 1 << ERR_RD_INDEX, "ERR_INFO after the two RING_RD writes");
  expect_reg(REG_INT_STATUS, IRQ_DONE | IRQ_ERROR, '1, "INT_STATUS after the two writes");
  expect_reg(REG_RING_RD, second, '1, "RING_RD after the two writes");
  reg_read(REG_CNT_RECORDS, records);
  check_equal(records, count, "CNT_RECORDS of frame 2");

  // records 0 to 4 were freed unread, and the host takes the rest from 5
  for (int index = 0; index < second; index++) take_record(index);
  host_read = second;
  apb_write(REG_ERR_INFO, '1);
  apb_write(REG_INT_STATUS, IRQ_ERROR);
  check_clean_end(count);
endtask

// A CONTRAST write two clocks and one clock before, in and one clock after
// the clock a frame begins. A staged write at edge W and the START right
// behind it at W + 2 hold the begin to the clock of edge W + 7 by the settle
// rule. A staged write lands a clock after its access, so only the write two
// clocks before that reaches the frame. Every write stays in the staging copy
// for the next frame.
localparam logic [31:0] BEGIN_OLD_CONTRAST = 32'h28F;
localparam logic [31:0] BEGIN_NEW_CONTRAST = 32'h800;

// Runs the model with a CONTRAST of its own and returns the record count.
task automatic model_contrast(input logic [31:0] contrast, output int count);
  skr_model_reg_write(int'(REG_CONTRAST), int'(contrast));
  check_equal(skr_model_run(int'(DESC_EN), int'(BUDGET_EN)), 0, "model configuration code");
  count = skr_model_record_count();
endtask

// One frame with the CONTRAST write at the begin edge plus offset.
task automatic begin_with_write(input int offset);
  logic [31:0] used = offset < -1 ? BEGIN_NEW_CONTRAST : BEGIN_OLD_CONTRAST;
  longint settle_edge, begin_edge;
  int count;
  int unsigned tickets[3];
  logic [31:0] ignored;
  bit error, ready_first;
  string what = $sformatf("CONTRAST write %0d clock(s) from the begin", offset);

  write_staged(REG_CONTRAST, BEGIN_OLD_CONTRAST);
  clear_expected();
  model_contrast(used, count);
  expect_model_records();
  take_staged_ring();
  arm_checker();
  u_mem.restart_counts();
  apb_write(REG_INT_STATUS, IRQ_DONE);
  ar_log.delete();
  axi_quiet   = 0;
  start_cycle = u_mem.cycle;

  @(negedge clk);
  settle_edge = cycle + 6;
  begin_edge = settle_edge + 7;
  tickets[0] = skr_tb_apb::post(APB_TIMED, 1, REG_EDGE_RATIO, staged_regs[int'(REG_EDGE_RATIO)],
                                4'hF, int'(settle_edge));
  tickets[1] =
      skr_tb_apb::post(APB_TIMED, 1, REG_CTRL, 1 << CTRL_START, 4'hF, int'(settle_edge + 2));
  tickets[2] = skr_tb_apb::post(APB_TIMED, 1, REG_CONTRAST, BEGIN_NEW_CONTRAST, 4'hF,
                                int'(begin_edge + offset));
  foreach (tickets[index]) begin
    skr_tb_apb::collect(tickets[index], ignored, error, ready_first);
    check(!error, $sformatf("%0s: PSLVERR on timed write %0d", what, index));
  end
  staged_regs[int'(REG_CONTRAST)] = BEGIN_NEW_CONTRAST;
  check_equal(apb_edge[int'(REG_EDGE_RATIO)], settle_edge, {what, ": edge of the settle write"});
  check_equal(apb_edge[int'(REG_CTRL)], settle_edge + 2, {what, ": edge of the START"});
  check_equal(apb_edge[int'(REG_CONTRAST)], begin_edge + offset, {what, ": edge of the write"});
  host_on = 1;
  wait_done(what);

  // The write two clocks before holds the begin five clocks longer.
  if (offset < -1) begin_edge = begin_edge + offset + 7;
  check(ar_log.size() > 0, {what, ": the frame read its input"});
  if (ar_log.size() > 0)
    $display(
        "%0s: %0s, CONTRAST 0x%03h expected, %0d records, first AR %0d clocks after the begin",
        test_name,
        what,
        used,
        count,
        ar_log[0].at_edge - begin_edge
    );
  expect_reg(REG_CONTRAST, BEGIN_NEW_CONTRAST, '1, {what, ": CONTRAST read back"});
  check_clean_end(count);
  skr_model_reg_write(int'(REG_CONTRAST), int'(BEGIN_NEW_CONTRAST));
endtask

task automatic test_meet_begin();
  int old_count, new_count, differ = 0;
  int unsigned old_words[$];

  program_frame("noise_128x128", "one_octave", 0, 64, 0, 1, 256, old_count);
  check_equal(staged_regs[int'(REG_CONTRAST)], BEGIN_OLD_CONTRAST, "CONTRAST of the settings");
  for (int index = 0; index < old_count * RECORD_WORDS; index++)
    old_words.push_back(skr_model_record_word(index / RECORD_WORDS, index % RECORD_WORDS));
  model_contrast(BEGIN_NEW_CONTRAST, new_count);
  if (new_count != old_count) differ = 1;
  else
    for (int index = 0; index < old_count * RECORD_WORDS; index++)
      if (32'(skr_model_record_word(
              index / RECORD_WORDS, index % RECORD_WORDS
          )) != old_words[index])
        differ = 1;
  $display("%0s: %0d records at CONTRAST 0x%03h, %0d at 0x%03h", test_name, old_count,
           BEGIN_OLD_CONTRAST, new_count, BEGIN_NEW_CONTRAST);
  check(differ == 1, "the two CONTRAST values give different records");
  if (!differ) finish_run();
  apb_write(REG_INT_ENABLE, IRQ_DONE);

  // a first frame makes the ring current
  model_contrast(BEGIN_OLD_CONTRAST, old_count);
  run_clean_frame("first frame", old_count);

  // in the clock of the begin, then the next frame takes the new value
  begin_with_write(0);
  model_contrast(BEGIN_NEW_CONTRAST, new_count);
  run_clean_frame("frame after the write in the begin clock", new_count);

  begin_with_write(1);
  begin_with_write(-1);
  begin_with_write(-2);
endtask
