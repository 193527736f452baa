// Frame sequencer against a model of the units around it, over random frames, stops and starts.
module tb_skr_seq;

  import skr_pkg::*;

  localparam int MAX_COMMANDS = 64;
  localparam int FRAME_CLOCKS = 60000;
  localparam int RUN_CLOCKS_PER_FRAME = 4000;  // whole-run watchdog
  localparam int ERROR_PRINTS = 40;

  localparam logic [NUM_ERR-1:0] ERROR_SOURCES = NUM_ERR'((1 << ERR_CFG) | (1 << ERR_AXI_READ) |
                                                          (1 << ERR_AXI_WRITE) | (1 << ERR_START_OVERRUN) |
                                                          (1 << ERR_RD_INDEX));

  typedef enum int {
    STOP_NONE,
    STOP_ABORT,
    STOP_READ,
    STOP_WRITE,
    STOP_ABORT_READ,
    STOP_READ_WRITE
  } stop_e;

  // Byte ranges of the overlap checks, ends exclusive.
  typedef struct {
    longint unsigned stage_end;
    longint unsigned ring_end;
    longint unsigned image_end[MAX_OCTAVES];  // input, then base buffers
  } ranges_t;

  // Bookkeeping of one frame, kept open until its error bits have settled.
  typedef struct {
    int id;
    bit failed;
    logic [NUM_ERR-1:0] required;
    logic [NUM_ERR-1:0] allowed;
    logic [NUM_ERR-1:0] seen;
  } frame_record_t;

  // SIGNALS
  logic clk;
  logic rst_n;
  logic start;
  logic abort;
  frame_cfg_t staged;
  logic staged_settled;
  logic [AXI_ADDR_W:0] stage_end;
  logic [AXI_ADDR_W:0] ring_end;
  logic [AXI_ADDR_W:0] in_end;
  logic [AXI_ADDR_W:0] base_end[MAX_OCTAVES-1:1];
  frame_cfg_t cfg;
  logic [15:0] rd_index;
  logic [15:0] wr_index;
  logic frame_begin;
  logic ring_clear;
  logic refuse;
  cfg_code_e cfg_code;
  logic busy;
  logic held;
  logic drain_wait;
  logic done;
  logic [NUM_ERR-1:0] err_set;
  logic rd_error;
  logic wr_error;
  logic cmd_valid;
  logic cmd_ready;
  stripe_cmd_t cmd;
  logic [1:0] octave;
  dim_t frame_w;
  dim_t frame_h;
  logic bank;
  logic base_write;
  addr_t base_addr;
  logic [23:0] base_pitch;
  logic bus_idle;
  logic front_idle;
  logic flush;
  logic stop;
  logic stop_rewind;
  logic pair_taken;
  logic [31:0] front_cycles_inc;

  logic pass_start;
  logic merge_start;
  logic merge;
  logic merge_phase;
  logic merge_busy;
  logic stage_full;

  skr_seq u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_start            (start),
      .i_abort            (abort),
      .i_staged           (staged),
      .i_staged_format_ok (1'b1),
      .i_staged_kernels_ok({NUM_BANKS{1'b1}}),
      .i_staged_settled   (staged_settled),
      .i_stage_end        (stage_end),
      .i_ring_end         (ring_end),
      .i_in_end           (in_end),
      .i_base_end         (base_end),
      .i_cfg              (cfg),
      .i_rd_index         (rd_index),
      .i_wr_index         (wr_index),
      .o_begin            (frame_begin),
      .o_ring_clear       (ring_clear),
      .o_refuse           (refuse),
      .o_cfg_code         (cfg_code),
      .o_busy             (busy),
      .o_held             (held),
      .o_drain_wait       (drain_wait),
      .o_done             (done),
      .o_err_set          (err_set),
      .i_rd_error         (rd_error),
      .i_wr_error         (wr_error),
      .o_cmd_valid        (cmd_valid),
      .i_cmd_ready        (cmd_ready),
      .o_cmd              (cmd),
      .o_octave           (octave),
      .o_frame_w          (frame_w),
      .o_frame_h          (frame_h),
      .o_bank             (bank),
      .o_base_write       (base_write),
      .o_base_addr        (base_addr),
      .o_base_pitch       (base_pitch),
      .i_bus_idle         (bus_idle),
      .i_front_idle       (front_idle),
      .o_flush            (flush),
      .o_stop             (stop),
      .o_stop_rewind      (stop_rewind),
      .o_pass_start       (pass_start),
      .o_merge_start      (merge_start),
      .o_merge            (merge),
      .o_merge_phase      (merge_phase),
      .i_merge_busy       (merge_busy),
      .i_stage_full       (stage_full),
      .i_pair_taken       (pair_taken),
      .o_front_cycles_inc (front_cycles_inc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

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

  function automatic addr_t random_addr();
    addr_t addr;
    addr = {random_word(), random_word()};
    addr[3:0] = '0;
    return addr;
  endfunction

  // RANGES
  function automatic ranges_t ranges_of(frame_cfg_t c);
    ranges_t r;
    longint unsigned capacity;
    capacity = (c.stage_size > STAGE_MAX_RECORDS) ? STAGE_MAX_RECORDS : c.stage_size;
    r.stage_end = c.stage_base + capacity * REC_BYTES;
    r.ring_end = c.ring_base + longint'(c.ring_size) * REC_BYTES;
    r.image_end[0] = c.in_addr + longint'(c.frame_h - 1) * c.in_pitch +
        (c.fmt10 ? 2 * c.frame_w : c.frame_w);
    for (int o = 1; o < MAX_OCTAVES; o++) begin
      r.image_end[o] = c.base_addr[o] + longint'((c.frame_h >> o) - 1) * c.base_pitch[o] +
          2 * (c.frame_w >> o);
    end
    return r;
  endfunction

  function automatic bit overlaps(longint unsigned start_a, longint unsigned end_a,
                                  longint unsigned start_b, longint unsigned end_b);
    return start_a < end_b && start_b < end_a;
  endfunction

  function automatic bit stage_clear(frame_cfg_t c);
    ranges_t r;
    r = ranges_of(c);
    if (overlaps(c.stage_base, r.stage_end, c.ring_base, r.ring_end)) return 1'b0;
    if (overlaps(c.stage_base, r.stage_end, c.in_addr, r.image_end[0])) return 1'b0;
    for (int o = 1; o < int'(c.octaves); o++)
    if (overlaps(c.stage_base, r.stage_end, c.base_addr[o], r.image_end[o])) return 1'b0;
    return 1'b1;
  endfunction

  // FRAME PARAMETERS
  function automatic frame_cfg_t random_cfg(frame_cfg_t previous);
    frame_cfg_t c;
    int width;
    int row_bytes;
    c = '0;
    width = 16 * random_range(4, 64);
    c.frame_w = dim_t'(width);
    c.frame_h = dim_t'(8 * random_range(8, 32));
    c.fmt10 = chance(50);
    c.octaves = 3'(random_range(1, MAX_OCTAVES));
    c.stripe_w = 10'(STRIPE_UNIT * random_range(1, MAX_STRIPE_W / STRIPE_UNIT));
    c.in_addr = random_addr();
    row_bytes = c.fmt10 ? 2 * width : width;
    c.in_pitch = 24'(((row_bytes + 15) / 16 + random_range(0, 8)) * 16);
    for (int o = 1; o < MAX_OCTAVES; o++) begin
      c.base_addr[o]  = random_addr();
      c.base_pitch[o] = 24'(((2 * (width >> o) + 15) / 16 + random_range(0, 4)) * 16);
    end
    c.contrast = 16'(random_word());
    c.edge_ratio = 8'(random_word());
    c.budget = 4'(random_word());
    if (chance(60) && previous.ring_size >= 2) begin
      c.ring_base = previous.ring_base;
      c.ring_size = previous.ring_size;
    end else begin
      c.ring_base = random_addr();
      c.ring_size = 16'(random_range(2, 4000));
    end
    c.stage_size = 16'(chance(20) ? random_range(STAGE_MAX_RECORDS, 65535) : random_range(1, 4000));
    do c.stage_base = random_addr(); while (!stage_clear(c));
    return c;
  endfunction

  // EXPECTED COMMANDS
  stripe_cmd_t expected_cmd[MAX_COMMANDS];
  int expected_octave[MAX_COMMANDS];
  bit expected_first[MAX_COMMANDS];
  int cmd_total;

  function automatic void plan_commands(frame_cfg_t c);
    cmd_total = 0;
    for (int o = 0; o < int'(c.octaves); o++) begin
      int octave_w;
      octave_w = int'(c.frame_w) >> o;
      for (int x0 = 0; x0 < octave_w; x0 += int'(c.stripe_w)) begin
        stripe_cmd_t s;
        s.src_addr = (o == 0) ? c.in_addr : c.base_addr[o];
        s.src_pitch = (o == 0) ? c.in_pitch : c.base_pitch[o];
        s.fmt = (o != 0) ? FMT_BASE : (c.fmt10 ? FMT_10BIT : FMT_8BIT);
        s.frame_w = dim_t'(octave_w);
        s.frame_h = dim_t'(int'(c.frame_h) >> o);
        s.x0 = dim_t'(x0);
        s.width = dim_t'((octave_w - x0 < int'(c.stripe_w)) ? octave_w - x0 : int'(c.stripe_w));
        s.last = (x0 + int'(c.stripe_w) >= octave_w);
        expected_cmd[cmd_total] = s;
        expected_octave[cmd_total] = o;
        expected_first[cmd_total] = (x0 == 0);
        cmd_total++;
      end
    end
  endfunction

  function automatic string command_text(stripe_cmd_t c);
    return $sformatf(
        "src %h pitch %0d fmt %0d %0dx%0d x0 %0d width %0d last %b",
        c.src_addr,
        c.src_pitch,
        c.fmt,
        c.frame_w,
        c.frame_h,
        c.x0,
        c.width,
        c.last
    );
  endfunction

  // RUN SETTINGS
  int seed;
  int frames_wanted;

  // RESULTS
  longint now;
  int passed;
  int failed;
  int stray_failures;
  int error_prints;
  frame_record_t current;
  frame_record_t closing;
  bit closing_open;
  longint closing_until;

  // Scenario counts, each of which must be seen for the run to pass.
  int frames_begun;
  int frames_plain;
  int stops_abort;
  int stops_read;
  int stops_write;
  int stops_double;
  int stops_before_command;
  int stops_between_passes;
  int stops_offered;
  int stops_taken;
  int stops_last_pass;
  int stops_late_error;
  int held_begun;
  int held_overrun;
  int held_cancelled;
  int idle_aborts;
  int settle_waits;
  int late_writes;
  int max_start_latency;
  int max_flush_wait;
  int max_rewind_wait;
  int max_stop_latency;
  int min_done_wait;

  function automatic void fail(string message);
    if (closing_open) closing.failed = 1'b1;
    else if (frames_begun > 0) current.failed = 1'b1;
    else stray_failures++;
    if (error_prints < ERROR_PRINTS) begin
      error_prints++;
      $error("tb_skr_seq: frame %0d, clock %0d: %s", current.id, now, message);
    end
  endfunction

  function automatic void close_frame();
    frame_record_t r;
    r = closing;
    if ((r.seen & r.required) != r.required)
      fail($sformatf("error bits %b, expected at least %b", r.seen, r.required));
    if ((r.seen & ~(r.allowed | r.required)) != '0)
      fail($sformatf("error bits %b, allowed only %b", r.seen, r.allowed));
    if (closing.failed) failed++;
    else passed++;
    closing_open = 1'b0;
  endfunction

  // MONITOR STATE
  bit in_frame;
  longint begin_clock;
  longint done_clock;
  frame_cfg_t frame_cfg;
  logic [AXI_ADDR_W+15:0] ring_current;
  bit clear_expected;
  int clear_seen;
  int cmd_index;
  longint last_handshake;
  longint pass_end;
  bit pass_idle_seen;
  int passes_seen;  // pass starts in the frame
  int merges_seen;  // merge starts in the frame
  bit merge_open;  // from a merge start to the next pass or the frame end
  bit merge_ended;  // the open merge has gone idle with the bus
  bit phase_expected;
  int stops_in_merge;
  bit offer_open;
  stripe_cmd_t offer_cmd;

  // Stop path
  bit stopping;
  longint stop_clock;
  bit stop_risen;
  bit bus_idle_after_stop;
  longint bus_idle_clock;
  int flush_count;
  longint flush_clock;
  bit idle_after_flush;
  int rewind_count;
  longint rewind_clock;

  // Starts
  bit pending_idle;
  longint start_clock;
  bit held_pending;
  longint held_clock;
  bit cancel_expected;

  // DIRECTOR STATE
  int gap;
  bit finished;
  stop_e stop_kind;
  int stop_after;
  int stop_delay;
  bit stop_fired;
  longint stop_armed_clock;
  bit late_error_plan;
  bit late_error_fired;
  bit held_plan;
  int held_after;
  bit held_given;
  bit overrun_plan;
  bit overrun_given;
  int ready_mode;
  logic stage_full_last;
  logic settled_last;
  longint staged_change;  // first clock that sees the latest staged value
  frame_cfg_t staged_ahead;  // staged value of the next clock

  // UNIT MODEL STATE
  longint bus_busy_until;
  longint merge_busy_until;
  longint front_busy_until;
  bit front_hold;

  function automatic void choose_plan();
    int pick;
    pick = random_range(0, 99);
    stop_kind = pick < 40 ? STOP_NONE : pick < 60 ? STOP_ABORT : pick < 72 ? STOP_READ :
        pick < 84 ? STOP_WRITE : pick < 92 ? STOP_ABORT_READ : STOP_READ_WRITE;
    stop_after = chance(15) ? 0 : random_range(0, cmd_total);
    stop_delay = chance(30) ? 0 : random_range(0, 60);
    stop_fired = 1'b0;
    stop_armed_clock = -1;
    late_error_plan = chance(20);
    late_error_fired = 1'b0;
    held_plan = chance(35);
    held_after = random_range(0, cmd_total);
    held_given = 1'b0;
    overrun_plan = chance(40);
    overrun_given = 1'b0;
    ready_mode = random_range(0, 2);
  endfunction

  // MONITOR
  task automatic observe();
    bit handshake;
    logic [NUM_ERR-1:0] cause;
    handshake = cmd_valid && cmd_ready;
    cause = '0;
    cause[ERR_ABORTED] = abort;
    if (err_set[ERR_STAGE_FULL] !== stage_full_last)
      fail("the staging full flag did not pass to o_err_set a clock later");
    if (stage_full) begin
      current.allowed[ERR_STAGE_FULL] = 1'b1;
      closing.allowed[ERR_STAGE_FULL] = 1'b1;
    end
    cause[ERR_AXI_READ]  = rd_error;
    cause[ERR_AXI_WRITE] = wr_error;

    // Frame begin and the register file's capture
    if (frame_begin) begin
      if (in_frame) fail("o_begin while a frame runs");
      else if (held_pending) begin
        if (now != earliest_begin(done_clock + 1))
          fail($sformatf("held start began %0d clocks after o_done", now - done_clock));
        held_pending = 1'b0;
        held_begun++;
      end else if (pending_idle) begin
        if (now != earliest_begin(start_clock + 1))
          fail($sformatf("start began %0d clocks after it was written", now - start_clock));
        if (now > start_clock + 1) settle_waits++;
        if (now - start_clock > max_start_latency) max_start_latency = int'(now - start_clock);
        pending_idle = 1'b0;
      end else fail("o_begin without a pending start");
      if (closing_open && now > closing_until) close_frame();
      frames_begun++;
      current = '{id: frames_begun, failed: 1'b0, required: '0, allowed: '0, seen: '0};
      in_frame = 1'b1;
      begin_clock = now;
      frame_cfg = staged;
      cfg <= staged;
      plan_commands(staged);
      clear_expected = {staged.ring_base, staged.ring_size} != ring_current;
      clear_seen = 0;
      ring_current = {staged.ring_base, staged.ring_size};
      cmd_index = 0;
      last_handshake = now;
      pass_end = now;
      pass_idle_seen = 1'b1;
      passes_seen = 0;
      merges_seen = 0;
      merge_open = 1'b0;
      merge_ended = 1'b0;
      stopping = 1'b0;
      stop_risen = 1'b0;
      bus_idle_after_stop = 1'b0;
      flush_count = 0;
      idle_after_flush = 1'b0;
      rewind_count = 0;
      cancel_expected = 1'b0;
      choose_plan();
    end

    if (ring_clear) begin
      if (!in_frame || now > begin_clock + 1) fail("o_ring_clear outside a frame begin");
      clear_seen++;
    end
    if (in_frame && now == begin_clock + 1 && clear_seen != int'(clear_expected))
      fail($sformatf("o_ring_clear pulsed %0d times, expected %0d", clear_seen, clear_expected));
    if (refuse) fail("o_refuse for a legal start");
    if ((frame_begin || refuse) && !settled_last)
      fail("start decided while a staged write was settling");

    // Stripe commands
    if (cmd_valid) begin
      if (!in_frame) fail("o_cmd_valid outside a frame");
      else if (stopping && now > stop_clock) fail("stripe command offered after the stop");
      else if (cmd_index >= cmd_total) fail("more stripe commands than stripes");
      else begin
        stripe_cmd_t e;
        int o;
        e = expected_cmd[cmd_index];
        o = expected_octave[cmd_index];
        if (offer_open && cmd !== offer_cmd) fail("stripe command changed while waiting for ready");
        if (expected_first[cmd_index] && o > 0 && !pass_idle_seen)
          fail($sformatf("octave %0d offered before the units of octave %0d were idle", o, o - 1));
        if (expected_first[cmd_index] && o > 0 && (merges_seen != o || !merge_ended))
          fail($sformatf(
               "octave %0d offered after %0d merges, the last one ended %b",
               o,
               merges_seen,
               merge_ended
               ));
        if (octave !== 2'(o) || frame_w !== e.frame_w || frame_h !== e.frame_h || bank !== (o != 0))
          fail($sformatf(
               "pass settings octave %0d %0dx%0d bank %0d, expected %0d %0dx%0d",
               octave,
               frame_w,
               frame_h,
               bank,
               o,
               e.frame_w,
               e.frame_h
               ));
        if (base_write !== (o < int'(frame_cfg.octaves) - 1))
          fail($sformatf("o_base_write %b in octave %0d", base_write, o));
        else if (base_write && (base_addr !== frame_cfg.base_addr[o+1] ||
                 base_pitch !== frame_cfg.base_pitch[o+1]))
          fail($sformatf("base buffer %h pitch %0d in octave %0d", base_addr, base_pitch, o));
        if (handshake) begin
          if (cmd !== e)
            fail($sformatf(
                 "command %0d: %s, expected %s", cmd_index, command_text(cmd), command_text(e)));
          if (e.last) begin
            pass_end = now;
            pass_idle_seen = 1'b0;
          end
          cmd_index++;
          last_handshake = now;
        end
      end
    end else if (offer_open && !(stopping && now > stop_clock))
      fail("stripe command withdrawn before ready");
    offer_open = cmd_valid && !cmd_ready;
    offer_cmd  = cmd;
    if (in_frame && now > pass_end && bus_idle && front_idle) pass_idle_seen = 1'b1;

    // Passes and merges
    // The clock that starts the next pass is the merge's last one.
    if (merge && !((merge_open || merge_start) && !stopping))
      fail("o_merge high outside a merge phase");
    if (pass_start) begin
      if (!in_frame && !frame_begin) fail("o_pass_start outside a frame");
      else if (stopping) fail("o_pass_start during the stop path");
      else if (passes_seen != merges_seen) fail("a pass began before the last one merged");
      passes_seen++;
      merge_open = 1'b0;
    end
    if (merge_start) begin
      if (!in_frame) fail("o_merge_start outside a frame");
      else if (stopping) fail("o_merge_start during the stop path");
      else if (!(cmd_index == cmd_total || expected_first[cmd_index]) || !pass_idle_seen)
        fail("o_merge_start before the last stripe of the pass had ended and the units were idle");
      else if (merges_seen + 1 != passes_seen) fail("o_merge_start twice in one pass");
      merges_seen++;
      merge_open  = 1'b1;
      merge_ended = 1'b0;
    end
    if (merge_open && !merge_start && !merge_busy && bus_idle) merge_ended = 1'b1;
    if (merge_open && !stopping && !merge_ended && !merge_start && !merge)
      fail("o_merge low while the merge runs");
    if (merge_phase !== phase_expected)
      fail($sformatf("o_merge_phase %b, expected %b", merge_phase, phase_expected));
    phase_expected = merge_open && in_frame && !done;

    // Stop causes
    if (abort || rd_error || wr_error) begin
      if (in_frame && !stopping) begin
        stopping   = 1'b1;
        stop_clock = now;
        if (cmd_index == 0) stops_before_command++;
        else if (cmd_index > 0 && cmd_index < cmd_total && expected_first[cmd_index] && !cmd_valid)
          stops_between_passes++;
        if (cmd_valid && !cmd_ready) stops_offered++;
        if (handshake) stops_taken++;
        if (cmd_index == cmd_total) stops_last_pass++;
        if (merge_open) stops_in_merge++;
        if (abort && (rd_error || wr_error)) stops_double++;
        else if (abort) stops_abort++;
        else if (rd_error && wr_error) stops_double++;
        else if (rd_error) stops_read++;
        else stops_write++;
        current.required |= cause;
        if (held_pending) begin
          held_pending = 1'b0;
          cancel_expected = 1'b1;
          held_cancelled++;
          current.required |= NUM_ERR'(1 << ERR_HELD_CANCELLED);
        end
      end else if (in_frame) begin
        stops_late_error++;
      end else begin
        idle_aborts++;
      end
      current.allowed |= cause;
    end

    // Stop path
    if (!stopping || !in_frame) begin
      if (stop && now != done_clock + 1) fail("o_stop high outside a stopped frame");
      if (flush) fail("o_flush in a frame that was not stopped");
      if (stop_rewind) fail("o_stop_rewind in a frame that was not stopped");
    end else begin
      if (stop && !stop_risen && now - stop_clock > max_stop_latency)
        max_stop_latency = int'(now - stop_clock);
      if (stop) stop_risen = 1'b1;
      else if (stop_risen && !done) fail("o_stop fell before the frame ended");
      if (now == stop_clock + 1 && !stop_risen)
        fail("o_stop did not rise within a clock of the stop");
      if (bus_idle && now > last_handshake) begin
        if (!bus_idle_after_stop) bus_idle_clock = now;
        bus_idle_after_stop = 1'b1;
      end
      if (flush) begin
        flush_count++;
        if (flush_count > 1) fail("o_flush pulsed twice");
        else if (!bus_idle_after_stop) fail("o_flush before i_bus_idle was high");
        else if (now - bus_idle_clock > max_flush_wait) max_flush_wait = int'(now - bus_idle_clock);
        flush_clock = now;
      end
      if (flush_count > 0 && now > flush_clock && bus_idle && front_idle) idle_after_flush = 1'b1;
      if (stop_rewind) begin
        rewind_count++;
        if (rewind_count > 1) fail("o_stop_rewind pulsed twice");
        else if (flush_count == 0 || now <= flush_clock) fail("o_stop_rewind before o_flush");
        else if (!idle_after_flush)
          fail("o_stop_rewind before both units were idle after the flush");
        else if (now - flush_clock > max_rewind_wait) max_rewind_wait = int'(now - flush_clock);
        rewind_clock = now;
      end
    end

    // Held start
    if (held_pending && now > held_clock && !held) fail("o_held low with a start held");
    if (held && !held_pending && !pending_idle && !frame_begin && !(cancel_expected && in_frame))
      fail("o_held high with no start held");

    // Busy
    if (in_frame && now > begin_clock && !done && !busy) fail("o_busy low during a frame");
    if (!in_frame && !frame_begin && busy) fail("o_busy high with no frame running");

    // Frame end
    if (done) begin
      if (!in_frame) fail("o_done with no frame running");
      else begin
        if (stopping) begin
          if (flush_count != 1)
            fail($sformatf("stopped frame ended after %0d flushes", flush_count));
          if (rewind_count != 1 || rewind_clock >= now)
            fail("stopped frame ended without an earlier rewind");
          else if (now - rewind_clock < min_done_wait) min_done_wait = int'(now - rewind_clock);
          if (!stop_risen) fail("stopped frame ended without o_stop");
          if (cancel_expected && held) fail("o_held still high when the stopped frame ended");
        end else begin
          if (cmd_index != cmd_total)
            fail($sformatf("o_done after %0d of %0d stripes", cmd_index, cmd_total));
          else if (!pass_idle_seen) fail("o_done before the units of the last pass were idle");
          else if (merges_seen != int'(frame_cfg.octaves) || !merge_ended)
            fail($sformatf(
                 "o_done after %0d merges of %0d, the last one ended %b",
                 merges_seen,
                 frame_cfg.octaves,
                 merge_ended
                 ));
          frames_plain++;
        end
        in_frame = 1'b0;
        done_clock = now;
        gap = chance(30) ? 0 : random_range(0, 10);
        closing = current;
        closing_open = 1'b1;
        closing_until = now + 1;
      end
    end
    if (in_frame && now - begin_clock > FRAME_CLOCKS) begin
      fail("watchdog, the frame did not end");
      finished = 1'b1;
    end
    if (now > longint'(frames_wanted) * RUN_CLOCKS_PER_FRAME + 1000) begin
      fail("watchdog, the run did not end");
      finished = 1'b1;
    end
    if (pending_idle && now > earliest_begin(start_clock + 1)) begin
      fail("the start did not begin a frame");
      pending_idle = 1'b0;
    end
    if (held_pending && !in_frame && now > earliest_begin(done_clock + 1)) begin
      fail("the held start did not begin a frame");
      held_pending = 1'b0;
    end

    // Error bits
    if (closing_open && now <= closing_until) closing.seen |= err_set;
    else if (in_frame) current.seen |= err_set;
    else if ((err_set & ERROR_SOURCES) != '0)
      fail($sformatf("error bits %b with no frame running", err_set));
    if (closing_open && now > closing_until) close_frame();
    stage_full_last = stage_full;
    settled_last = staged_settled;
  endtask

  // A pending start that the ring allows is decided once no staged write is
  // settling, and begins in the clock after that decision.
  function automatic longint earliest_begin(longint ready);
    longint settled_from;
    settled_from = staged_change + CFG_SETTLE_CLOCKS + 1;
    return ready > settled_from ? ready : settled_from;
  endfunction

  // DIRECTOR
  // Stimulus is decided for the next clock, from what was seen in this one. A stop or a held start
  // is driven only in a clock in which the frame cannot end, so it never races o_done.
  function automatic bit frame_safe();
    bit units_busy;
    units_busy = !(bus_idle && front_idle) && (now + 1 <= bus_busy_until || now + 1 <= front_busy_until);
    return in_frame && !stopping && (cmd_index < cmd_total || units_busy || (merge_busy && now + 1 <= merge_busy_until));
  endfunction

  task automatic direct();
    bit start_next;
    bit handshake;
    int length;
    logic [15:0] index;
    frame_cfg_t next_staged;
    ranges_t ranges;
    handshake   = cmd_valid && cmd_ready;
    next_staged = staged_ahead;
    start_next  = 1'b0;
    start <= 1'b0;
    abort <= 1'b0;
    rd_error <= 1'b0;
    wr_error <= 1'b0;

    if (!in_frame && !pending_idle && !held_pending && !finished) begin
      if (gap > 0) gap--;
      else if (frames_begun >= frames_wanted) finished = 1'b1;
      else if (chance(8)) begin
        abort <= 1'b1;
        gap = random_range(2, 6);
      end else begin
        // Some starts reuse settings written long before, so they begin at once.
        if (frames_begun == 0 || chance(70)) next_staged = random_cfg(staged_ahead);
        index = 16'(random_range(0, 1));
        rd_index <= index;
        wr_index <= index;
        start <= 1'b1;
        start_next   = 1'b1;
        pending_idle = 1'b1;
        start_clock  = now + 1;
      end
    end

    if (pending_idle && !start_next && chance(15)) begin
      next_staged = random_cfg(staged_ahead);
      late_writes++;
    end

    if (in_frame) begin
      if (chance(2)) next_staged = random_cfg(staged_ahead);

      if (held_plan && !held_given && cmd_index >= held_after && frame_safe()) begin
        start <= 1'b1;
        start_next   = 1'b1;
        held_given   = 1'b1;
        held_pending = 1'b1;
        held_clock   = now + 1;
      end else if (held_pending && overrun_plan && !overrun_given && now > held_clock + 2 && chance(
              10
          ) && frame_safe()) begin
        start <= 1'b1;
        start_next = 1'b1;
        overrun_given = 1'b1;
        held_overrun++;
        current.required |= NUM_ERR'(1 << ERR_START_OVERRUN);
        current.allowed |= NUM_ERR'(1 << ERR_START_OVERRUN);
      end

      if (stop_kind != STOP_NONE && !stop_fired && cmd_index >= stop_after) begin
        if (stop_armed_clock < 0) stop_armed_clock = now;
        if (now >= stop_armed_clock + stop_delay && !start_next && frame_safe()) begin
          abort <= stop_kind inside {STOP_ABORT, STOP_ABORT_READ};
          rd_error <= stop_kind inside {STOP_READ, STOP_ABORT_READ, STOP_READ_WRITE};
          wr_error <= stop_kind inside {STOP_WRITE, STOP_READ_WRITE};
          stop_fired = 1'b1;
        end
      end

      if (stopping && late_error_plan && !late_error_fired && flush_count == 0 && now + 1 <= bus_busy_until &&
          now > stop_clock + 1) begin
        if (chance(50)) rd_error <= 1'b1;
        else wr_error <= 1'b1;
        late_error_fired = 1'b1;
      end
    end

    // Staged settings and their ranges
    // A staged write lands a clock after it is decided, as in the register
    // file, and the settled flag is low in the clock before it lands. Ends are
    // poisoned until the range pipeline has them, a clock before the settled
    // flag, so a start decided too early fails the overlap checks.
    if (staged_ahead != staged) staged_change = now + 1;
    staged <= staged_ahead;
    ranges = ranges_of(staged_ahead);
    staged_settled <= (now + 1 >= staged_change + CFG_SETTLE_CLOCKS) && (next_staged == staged_ahead);
    if (now + 1 >= staged_change + CFG_SETTLE_CLOCKS - 1) begin
      stage_end <= (AXI_ADDR_W + 1)'(ranges.stage_end);
      ring_end  <= (AXI_ADDR_W + 1)'(ranges.ring_end);
      in_end    <= (AXI_ADDR_W + 1)'(ranges.image_end[0]);
      for (int o = 1; o < MAX_OCTAVES; o++) base_end[o] <= (AXI_ADDR_W + 1)'(ranges.image_end[o]);
    end else begin
      stage_end <= '1;
      ring_end  <= '1;
      in_end    <= '1;
      for (int o = 1; o < MAX_OCTAVES; o++) base_end[o] <= '1;
    end
    staged_ahead = next_staged;

    // Unit model
    if (handshake) begin
      length = chance(10) ? random_range(60, 200) : random_range(1, 40);
      if (now + length > bus_busy_until) bus_busy_until = now + length;
      length = random_range(1, 60);
      if (now + length > front_busy_until) front_busy_until = now + length;
    end
    // The front stays busy from the stop until the flush, as a frozen front never drains by itself,
    // and for a few clocks after it, so an early rewind shows.
    if (stopping && now == stop_clock) begin
      if (!bus_idle) bus_busy_until = now + random_range(1, 80);
      front_hold = 1'b1;
    end
    if (flush && front_hold) begin
      front_hold = 1'b0;
      front_busy_until = now + random_range(1, 24);
    end
    // The merge runs for a while after its start and writes the ring, and a stop
    // ends its picks at once.
    if (merge_start) begin
      merge_busy_until = now + random_range(1, 120);
      length = random_range(0, 40);
      if (merge_busy_until + length > bus_busy_until) bus_busy_until = merge_busy_until + length;
    end
    if (stopping && now == stop_clock) merge_busy_until = now;
    merge_busy <= now + 1 <= merge_busy_until;
    stage_full <= in_frame && !stopping && chance(1);
    bus_idle   <= now + 1 > bus_busy_until;
    front_idle <= !front_hold && now + 1 > front_busy_until;
    pair_taken <= !front_idle && chance(40);

    case (ready_mode)
      0: cmd_ready <= 1'b1;
      1: cmd_ready <= chance(50);
      default: cmd_ready <= chance(8);
    endcase
  endtask

  // CLOCKED PROCESS
  always @(posedge clk) begin
    if (rst_n) begin
      observe();
      if (!finished) direct();
    end
    now++;
  end

  // RUN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames_wanted)) frames_wanted = 400;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    repeat (4) void'(random_word());
    now = 0;
    gap = 3;
    done_clock = -10;
    min_done_wait = FRAME_CLOCKS;
    ring_current = '0;
    closing_open = 1'b0;
    current = '{id: 0, failed: 1'b0, required: '0, allowed: '0, seen: '0};
    rst_n = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    rd_error = 1'b0;
    wr_error = 1'b0;
    staged = '0;
    staged_ahead = '0;
    staged_settled = 1'b1;
    settled_last = 1'b1;
    stage_full_last = 1'b0;
    staged_change = -100;
    stage_end = '0;
    ring_end = '0;
    in_end = '0;
    for (int o = 1; o < MAX_OCTAVES; o++) base_end[o] = '0;
    cfg = '0;
    rd_index = '0;
    wr_index = '0;
    cmd_ready = 1'b0;
    bus_idle = 1'b1;
    front_idle = 1'b1;
    pair_taken = 1'b0;
    bus_busy_until = 0;
    merge_busy_until = 0;
    merge_busy = 1'b0;
    stage_full = 1'b0;
    phase_expected = 1'b0;
    front_busy_until = 0;
    front_hold = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (finished);
    repeat (4) @(posedge clk);
    if (closing_open) close_frame();
    if (in_frame || pending_idle || held_pending) begin
      fail("the run ended with a frame open");
      if (in_frame) failed++;
    end
    failed += stray_failures;

    $display(
        "tb_skr_seq: %0d frames, %0d ran to the end, %0d held starts began, %0d overruns, %0d held starts cancelled",
        frames_begun, frames_plain, held_begun, held_overrun, held_cancelled);
    $display(
        "tb_skr_seq: stops %0d abort, %0d read, %0d write, %0d double, %0d later errors, %0d idle aborts",
        stops_abort, stops_read, stops_write, stops_double, stops_late_error, idle_aborts);
    $display(
        "tb_skr_seq: stops %0d before the first command was taken, %0d between passes, %0d in the last pass",
        stops_before_command, stops_between_passes, stops_last_pass);
    $display("tb_skr_seq: stops %0d in a merge phase", stops_in_merge);
    $display("tb_skr_seq: stops %0d with a command offered, %0d in the clock a command was taken",
             stops_offered, stops_taken);
    $display(
        "tb_skr_seq: longest start to begin %0d, stop to o_stop %0d, bus idle to flush %0d, flush to rewind %0d clocks",
        max_start_latency, max_stop_latency, max_flush_wait, max_rewind_wait);
    $display("tb_skr_seq: shortest rewind to done %0d clocks, %0d clocks in all", min_done_wait,
             now);
    $display(
        "tb_skr_seq: %0d starts waited for staged writes to settle, %0d writes while a start was pending",
        settle_waits, late_writes);
    if (frames_plain == 0 || stops_abort == 0 || stops_read == 0 || stops_write == 0 || stops_double == 0 ||
        stops_before_command == 0 || stops_between_passes == 0 || stops_offered == 0 || stops_in_merge == 0 ||
        stops_taken == 0 || stops_last_pass == 0 ||
        stops_late_error == 0 || held_begun == 0 || held_overrun == 0 || held_cancelled == 0 ||
        idle_aborts == 0 || settle_waits == 0 || late_writes == 0) begin
      $error("tb_skr_seq: a scenario was never reached");
      failed++;
    end
    $display("tb_skr_seq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_skr_seq: FAILED");
    $finish;
  end

endmodule
