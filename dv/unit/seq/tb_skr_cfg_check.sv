// Range pipeline and start checks against a model of the check table, for both record sizes.
module tb_skr_cfg_check;

  import skr_pkg::*;

  localparam int NUM_BUILDS = 2;  // 0 with the descriptor, 1 header only
  localparam int END_W = AXI_ADDR_W + 1;
  localparam longint unsigned ADDR_SPACE = 64'd1 << AXI_ADDR_W;
  localparam int ERROR_PRINTS = 40;
  localparam int MAX_PITCH = 24'hFF_FFF0;

  typedef enum int {
    PLACE_FREE,
    PLACE_AFTER,  // stage starts at the first aligned byte past the other range
    PLACE_INTO_END,  // stage starts in the last 16 bytes of the other range
    PLACE_BEFORE,  // stage ends where the other range starts
    PLACE_INTO_START,  // stage ends 16 bytes into the other range
    PLACE_SAME_START,
    PLACE_TOP  // stage runs past the top of the address space
  } place_e;

  typedef struct {
    longint unsigned stage_end;
    longint unsigned ring_end;
    longint unsigned image_end[MAX_OCTAVES];  // input, then base buffers
  } ranges_t;

  // SIGNALS
  logic clk;
  logic rst_n;
  frame_cfg_t staged;
  logic staged_write;
  logic format_ok;
  logic [NUM_BANKS-1:0] kernels_ok;
  addr_t ring_base;
  logic [15:0] ring_size;
  logic [15:0] rd_index;
  logic [15:0] wr_index;

  logic [NUM_BUILDS-1:0] settled;
  logic [NUM_BUILDS-1:0][END_W-1:0] stage_end;
  logic [NUM_BUILDS-1:0][END_W-1:0] ring_end;
  logic [NUM_BUILDS-1:0][END_W-1:0] in_end;
  logic [NUM_BUILDS-1:0][MAX_OCTAVES-1:1][END_W-1:0] base_end;
  logic [NUM_BUILDS-1:0] ring_same;
  cfg_code_e code[NUM_BUILDS];

  for (genvar build = 0; build < NUM_BUILDS; build++) begin : g_build
    logic [END_W-1:0] base_end_list[MAX_OCTAVES-1:1];

    skr_cfg_ranges #(
        .DESC_EN(build == 0)
    ) u_ranges (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_staged      (staged),
        .i_staged_write(staged_write),
        .o_settled     (settled[build]),
        .o_stage_end   (stage_end[build]),
        .o_ring_end    (ring_end[build]),
        .o_in_end      (in_end[build]),
        .o_base_end    (base_end_list)
    );

    skr_cfg_check u_check (
        .i_staged    (staged),
        .i_format_ok (format_ok),
        .i_kernels_ok(kernels_ok),
        .i_ring_base (ring_base),
        .i_ring_size (ring_size),
        .i_rd_index  (rd_index),
        .i_wr_index  (wr_index),
        .i_stage_end (stage_end[build]),
        .i_ring_end  (ring_end[build]),
        .i_in_end    (in_end[build]),
        .i_base_end  (base_end_list),
        .o_ring_same (ring_same[build]),
        .o_code      (code[build])
    );

    for (genvar octave = 1; octave < MAX_OCTAVES; octave++) begin : g_octave
      assign base_end[build][octave] = base_end_list[octave];
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // RANDOM NUMBERS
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

  function automatic frame_cfg_t random_bits();
    logic [511:0] bits;
    for (int lsb = 0; lsb < 512; lsb += 32) bits[lsb+:32] = random_word();
    return frame_cfg_t'(bits[$bits(frame_cfg_t)-1:0]);
  endfunction

  // MODEL
  function automatic int record_bytes(int build);
    return build == 0 ? REC_BYTES : HDR_BYTES;
  endfunction

  function automatic ranges_t ranges_of(frame_cfg_t c, int build);
    ranges_t r;
    longint unsigned capacity;
    capacity = (c.stage_size > STAGE_MAX_RECORDS) ? STAGE_MAX_RECORDS : c.stage_size;
    r.stage_end = c.stage_base + capacity * record_bytes(build);
    r.ring_end = c.ring_base + longint'(c.ring_size) * record_bytes(build);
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

  function automatic bit aligned(longint unsigned value);
    return value % 16 == 0;
  endfunction

  // The check table in its order, with the live inputs of the current clock.
  function automatic int expected_code(frame_cfg_t c, int build);
    ranges_t r;
    int row_bytes;
    bit same;
    r = ranges_of(c, build);
    row_bytes = c.fmt10 ? 2 * c.frame_w : c.frame_w;
    same = c.ring_base == ring_base && c.ring_size == ring_size;
    if (c.frame_w % 16 != 0 || c.frame_w < MIN_FRAME_W || c.frame_w > MAX_FRAME_W) return 1;
    if (c.frame_h % 8 != 0 || c.frame_h < MIN_FRAME_H || c.frame_h > MAX_FRAME_H) return 2;
    if (!format_ok) return 3;
    if (c.octaves < 1 || c.octaves > MAX_OCTAVES) return 4;
    if (c.stripe_w % 64 != 0 || c.stripe_w < 64 || c.stripe_w > MAX_STRIPE_W) return 5;
    if (!aligned(c.in_addr) || !aligned(c.in_pitch) || c.in_pitch < row_bytes) return 6;
    for (int o = 1; o < int'(c.octaves); o++)
    if (!aligned(
            c.base_addr[o]
        ) || !aligned(
            c.base_pitch[o]
        ) || c.base_pitch[o] < 2 * (c.frame_w >> o))
      return 7;
    if (!aligned(c.ring_base)) return 8;
    if (c.ring_size < 2) return 9;
    if (same && (rd_index >= c.ring_size || wr_index >= c.ring_size)) return 10;
    if (!kernels_ok[0]) return 11;
    if (c.octaves > 1 && !kernels_ok[1]) return 12;
    if (!aligned(c.stage_base) || c.stage_size < 1) return 13;
    if (overlaps(c.stage_base, r.stage_end, c.ring_base, r.ring_end)) return 14;
    for (int o = 1; o < int'(c.octaves); o++)
    if (overlaps(c.stage_base, r.stage_end, c.base_addr[o], r.image_end[o])) return 15;
    if (overlaps(c.stage_base, r.stage_end, c.in_addr, r.image_end[0])) return 16;
    return 0;
  endfunction

  // RESULTS
  longint now;
  int failed;
  int error_prints;
  int episodes_wanted;
  int episodes;
  int episode_failed;
  int passed;
  longint compares;
  longint last_write;
  int code_seen[NUM_BUILDS][17];
  int touch_seen[3];  // ring, base, input
  int overlap_seen[3];
  int capped_seen;
  int top_seen;
  int unused_base_seen;
  int double_seen[3];  // ring and base, ring and input, base and input
  bit ends_known;  // the range pipeline has been flushed since reset
  int resets;

  function automatic void fail(string message);
    episode_failed = 1;
    if (error_prints < ERROR_PRINTS) begin
      error_prints++;
      $error("tb_skr_cfg_check: episode %0d, clock %0d: %s", episodes, now, message);
    end
  endfunction

  // STIMULUS
  function automatic int row_pitch(int row_bytes);
    int pitch;
    pitch = ((row_bytes + 15) / 16) * 16;
    if (chance(10)) return MAX_PITCH;
    if (chance(50)) return pitch;
    return pitch + 16 * random_range(1, 64);
  endfunction

  function automatic frame_cfg_t legal_cfg();
    frame_cfg_t c;
    c = '0;
    case (random_range(
        0, 3
    ))
      0: c.frame_w = dim_t'(MIN_FRAME_W);
      1: c.frame_w = dim_t'(MAX_FRAME_W);
      default: c.frame_w = dim_t'(16 * random_range(4, 240));
    endcase
    case (random_range(
        0, 3
    ))
      0: c.frame_h = dim_t'(MIN_FRAME_H);
      1: c.frame_h = dim_t'(MAX_FRAME_H);
      default: c.frame_h = dim_t'(8 * random_range(8, 270));
    endcase
    c.fmt10 = chance(50);
    c.octaves = 3'(random_range(1, MAX_OCTAVES));
    c.stripe_w = 10'(64 * random_range(1, 8));
    c.in_addr = random_addr();
    c.in_pitch = 24'(row_pitch(c.fmt10 ? 2 * c.frame_w : c.frame_w));
    for (int o = 1; o < MAX_OCTAVES; o++) begin
      c.base_addr[o]  = random_addr();
      c.base_pitch[o] = 24'(row_pitch(2 * (c.frame_w >> o)));
    end
    c.contrast = 16'(random_word());
    c.edge_ratio = 8'(random_word());
    c.budget = 4'(random_word());
    c.ring_base = random_addr();
    c.ring_size = 16'(chance(20) ? 65535 : random_range(2, 5000));
    c.stage_base = random_addr();
    c.stage_size = 16'(chance(25) ? random_range(STAGE_MAX_RECORDS, 65535) : random_range(1, 5000));
    return c;
  endfunction

  // Places the staging range against [other_start, other_end) as the placement asks.
  function automatic addr_t place_stage(frame_cfg_t c, place_e place, longint unsigned other_start,
                                        longint unsigned other_end);
    longint unsigned bytes;
    bytes = ranges_of(c, 0).stage_end - c.stage_base;
    case (place)
      PLACE_AFTER: return addr_t'(((other_end + 15) / 16) * 16);
      PLACE_INTO_END: return addr_t'(((other_end - 1) / 16) * 16);
      PLACE_BEFORE: return addr_t'(other_start - bytes);
      PLACE_INTO_START: return addr_t'(other_start - bytes + 16);
      PLACE_SAME_START: return addr_t'(other_start);
      PLACE_TOP: return addr_t'(ADDR_SPACE - 16 * random_range(1, 64));
      default: return c.stage_base;
    endcase
  endfunction

  // The live inputs for a settings set, mostly legal.
  task automatic choose_live(frame_cfg_t c, int target);
    logic [15:0] in_ring;
    logic [15:0] past_ring;
    format_ok  <= target != 3 || chance(20);
    kernels_ok <= {target != 12 || chance(20), target != 11 || chance(20)};
    if ((target == 10 || chance(50)) && c.ring_size >= 2) begin
      ring_base <= c.ring_base;
      ring_size <= c.ring_size;
      in_ring   = 16'(random_range(0, int'(c.ring_size) - 1));
      past_ring = chance(50) ? c.ring_size : 16'(random_range(int'(c.ring_size), 65535));
      if (target == 10 && chance(50)) begin
        rd_index <= past_ring;
        wr_index <= in_ring;
      end else if (target == 10) begin
        rd_index <= in_ring;
        wr_index <= past_ring;
      end else begin
        rd_index <= in_ring;
        wr_index <= 16'(random_range(0, int'(c.ring_size) - 1));
      end
    end else begin
      ring_base <= random_addr();
      ring_size <= 16'(random_word());
      rd_index  <= 16'(random_word());
      wr_index  <= 16'(random_word());
    end
  endtask

  // A settings set aimed at one code of the table, with its placement noted.
  function automatic frame_cfg_t aimed_cfg(int target, output place_e place, output int kind,
                                           output int o);
    frame_cfg_t c;
    ranges_t r;
    c = legal_cfg();
    place = PLACE_FREE;
    kind = -1;
    o = 0;
    case (target)
      1:
      c.frame_w = chance(50) ? dim_t'(random_word()) : dim_t'(chance(50) ? 48 : MAX_FRAME_W + 16);
      2: c.frame_h = chance(50) ? dim_t'(random_word()) : dim_t'(chance(50) ? 56 : MAX_FRAME_H + 8);
      4: c.octaves = chance(50) ? 3'd0 : 3'(random_range(5, 7));
      5: c.stripe_w = chance(50) ? 10'(random_word()) : 10'(chance(50) ? 0 : 576);
      6: begin
        case (random_range(
            0, 2
        ))
          0: c.in_addr[3:0] = 4'(random_range(1, 15));
          1: c.in_pitch[3:0] = 4'(random_range(1, 15));
          default: c.in_pitch = 24'(((c.fmt10 ? 2 * c.frame_w : c.frame_w) / 16 - 1) * 16);
        endcase
      end
      7: begin
        if (c.octaves < 2) c.octaves = 3'(random_range(2, MAX_OCTAVES));
        o = random_range(1, int'(c.octaves) - 1);
        case (random_range(
            0, 2
        ))
          0: c.base_addr[o][3:0] = 4'(random_range(1, 15));
          1: c.base_pitch[o][3:0] = 4'(random_range(1, 15));
          default: c.base_pitch[o] = 24'(2 * (c.frame_w >> o) - 16);
        endcase
      end
      8: c.ring_base[3:0] = 4'(random_range(1, 15));
      9: c.ring_size = 16'(random_range(0, 1));
      12: if (c.octaves < 2) c.octaves = 3'(random_range(2, MAX_OCTAVES));
      13: begin
        if (chance(50)) c.stage_base[3:0] = 4'(random_range(1, 15));
        else c.stage_size = '0;
      end
      default: ;
    endcase

    // Staging placement against the ring, a base buffer or the input
    if (target >= 14 || (target == 0 && chance(50))) begin
      place = place_e'(random_range(int'(PLACE_AFTER), int'(PLACE_TOP)));
      kind  = target == 14 ? 0 : target == 15 ? 1 : target == 16 ? 2 : random_range(0, 2);
      if (kind == 1 && c.octaves < 2 && chance(80)) c.octaves = 3'(random_range(2, MAX_OCTAVES));
      o = (kind == 1) ? random_range(1, MAX_OCTAVES - 1) : 0;
      r = ranges_of(c, 0);
      case (kind)
        0: c.stage_base = place_stage(c, place, c.ring_base, r.ring_end);
        1: c.stage_base = place_stage(c, place, c.base_addr[o], r.image_end[o]);
        default: c.stage_base = place_stage(c, place, c.in_addr, r.image_end[0]);
      endcase
      // A second range over the staging range, for the order of codes 14 to 16
      if (chance(35) && place != PLACE_TOP) begin
        int second;
        int second_octave;
        second = (kind + random_range(1, 2)) % 3;
        second_octave = random_range(1, MAX_OCTAVES - 1);
        case (second)
          0: c.ring_base = c.stage_base;
          1: if (second_octave < int'(c.octaves)) c.base_addr[second_octave] = c.stage_base;
          default: c.in_addr = c.stage_base;
        endcase
      end
      if (place == PLACE_TOP) begin
        case (kind)
          0: c.ring_base = addr_t'(16 * random_range(0, 4096));
          1: c.base_addr[o] = addr_t'(16 * random_range(0, 4096));
          default: c.in_addr = addr_t'(16 * random_range(0, 4096));
        endcase
      end
    end
    return c;
  endfunction

  // Notes which boundary cases an episode reached, from the model alone.
  function automatic void note_cases(frame_cfg_t c, place_e place, int kind, int o);
    ranges_t r;
    longint unsigned other_start;
    longint unsigned other_end;
    int expected;
    int pair_code;
    r = ranges_of(c, 0);
    expected = expected_code(c, 0);
    if (c.stage_size > STAGE_MAX_RECORDS) capped_seen++;
    if (r.stage_end > ADDR_SPACE && expected == 0) top_seen++;
    if (expected >= int'(CFG_STAGE_RING) || expected == 0) begin
      bit [2:0] hit;
      hit[0] = overlaps(c.stage_base, r.stage_end, c.ring_base, r.ring_end);
      hit[2] = overlaps(c.stage_base, r.stage_end, c.in_addr, r.image_end[0]);
      hit[1] = 1'b0;
      for (int octave = 1; octave < int'(c.octaves); octave++)
      if (overlaps(c.stage_base, r.stage_end, c.base_addr[octave], r.image_end[octave]))
        hit[1] = 1'b1;
      if (hit[0] && hit[1]) double_seen[0]++;
      if (hit[0] && hit[2]) double_seen[1]++;
      if (hit[1] && hit[2]) double_seen[2]++;
    end
    if (kind < 0) return;
    if (kind == 1 && o >= int'(c.octaves)) begin
      if (overlaps(c.stage_base, r.stage_end, c.base_addr[o], r.image_end[o]) && expected == 0)
        unused_base_seen++;
      return;
    end
    other_start = kind == 0 ? c.ring_base : kind == 1 ? c.base_addr[o] : c.in_addr;
    other_end   = kind == 0 ? r.ring_end : r.image_end[kind==1?o : 0];
    pair_code   = int'(CFG_STAGE_RING) + kind;
    if ((r.stage_end == other_start || c.stage_base == other_end) &&
        (expected == 0 || expected > pair_code))
      touch_seen[kind]++;
    if ((place == PLACE_INTO_START || place == PLACE_INTO_END) && expected == pair_code &&
        (r.stage_end == other_start + 16 || c.stage_base + 16 >= other_end))
      overlap_seen[kind]++;
  endfunction

  // CHECKS
  task automatic observe();
    bit expect_settled;
    expect_settled = now - last_write > CFG_SETTLE_CLOCKS;
    for (int build = 0; build < NUM_BUILDS; build++) begin
      if (settled[build] !== expect_settled)
        fail($sformatf("build %0d settled %b, expected %b", build, settled[build], expect_settled));
      if (expect_settled) begin
        ranges_t r;
        int expected;
        r = ranges_of(staged, build);
        expected = expected_code(staged, build);
        compares++;
        if (int'(code[build]) != expected) begin
          fail($sformatf("build %0d code %0d, expected %0d", build, code[build], expected));
        end else code_seen[build][expected]++;
        if (ring_same[build] !== (staged.ring_base == ring_base && staged.ring_size == ring_size))
          fail($sformatf("build %0d ring_same %b", build, ring_same[build]));
        if (!ends_known) continue;
        if (stage_end[build] !== END_W'(r.stage_end))
          fail($sformatf("build %0d stage end %h, expected %h", build, stage_end[build], r.stage_end
               ));
        if (ring_end[build] !== END_W'(r.ring_end))
          fail($sformatf("build %0d ring end %h, expected %h", build, ring_end[build], r.ring_end));
        if (staged.frame_h >= 1 && in_end[build] !== END_W'(r.image_end[0]))
          fail($sformatf("build %0d input end %h, expected %h", build, in_end[build], r.image_end[0]
               ));
        for (int o = 1; o < MAX_OCTAVES; o++) begin
          if ((staged.frame_h >> o) >= 1 && base_end[build][o] !== END_W'(r.image_end[o]))
            fail($sformatf(
                 "build %0d base %0d end %h, expected %h",
                 build,
                 o,
                 base_end[build][o],
                 r.image_end[o]
                 ));
        end
      end
    end
  endtask

  // The write pulse is driven once a clock from a request, because two
  // nonblocking writes of one signal in one time step are ordered differently
  // by the two simulators.
  bit write_request;

  task automatic tick();
    staged_write <= write_request;
    write_request = 1'b0;
    @(posedge clk);
    if (rst_n) observe();
    now++;
  endtask

  // One staged write: the pulse in this clock and the value from the next, as the register file does.
  task automatic write(frame_cfg_t value);
    write_request = 1'b1;
    tick();
    staged <= value;
    last_write = now - 1;
    ends_known = 1'b1;
  endtask

  task automatic episode();
    frame_cfg_t target_cfg;
    place_e place;
    int kind;
    int octave;
    int target;
    int writes;
    target = random_range(0, 16);
    target_cfg = aimed_cfg(target, place, kind, octave);
    note_cases(target_cfg, place, kind, octave);
    writes = random_range(1, 4);
    for (int index = 0; index < writes; index++) begin
      write(index == writes - 1 ? target_cfg : (chance(50) ? random_bits() : legal_cfg()));
      repeat (random_range(0, 5)) tick();
    end
    choose_live(target_cfg, target);
    repeat (random_range(CFG_SETTLE_CLOCKS, CFG_SETTLE_CLOCKS + 6)) tick();
    if (chance(30)) begin
      choose_live(target_cfg, random_range(0, 16));
      repeat (random_range(1, 3)) tick();
    end

    // Reset now and then, which must leave the ranges of the cleared settings
    if (chance(2)) begin
      rst_n <= 1'b0;
      repeat (random_range(1, 2)) tick();
      rst_n  <= 1'b1;
      staged <= '0;
      last_write = -100;
      ends_known = 1'b0;
      resets++;
      repeat (2) tick();
    end
    if (episode_failed) failed++;
    else passed++;
    episode_failed = 0;
    episodes++;
  endtask

  // RUN
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("episodes=%d", episodes_wanted)) episodes_wanted = 4000;
    rng_state = 64'h5851_F42D_4C95_7F2D ^ longint'(seed);
    repeat (4) void'(random_word());
    now = 0;
    last_write = -100;
    ends_known = 1'b0;
    rst_n = 1'b0;
    staged = '0;
    staged_write = 1'b0;
    write_request = 1'b0;
    format_ok = 1'b1;
    kernels_ok = '1;
    ring_base = '0;
    ring_size = '0;
    rd_index = '0;
    wr_index = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Cleared settings fail the width check at once, with no wait after reset.
    tick();
    tick();
    if (code[0] != CFG_FRAME_W || settled !== '1) fail("after reset, expected settled with code 1");

    while (episodes < episodes_wanted) episode();

    $display("tb_skr_cfg_check: %0d episodes, %0d settled clocks compared, %0d resets", episodes,
             compares, resets);
    for (int build = 0; build < NUM_BUILDS; build++) begin
      string line;
      line = "";
      for (int c = 0; c <= 16; c++) line = {line, $sformatf(" %0d", code_seen[build][c])};
      $display("tb_skr_cfg_check: build %0d codes 0 to 16 seen:%s", build, line);
    end
    $display(
        "tb_skr_cfg_check: touching ranges ring %0d base %0d input %0d, overlap by 16 bytes ring %0d base %0d input %0d",
        touch_seen[0], touch_seen[1], touch_seen[2], overlap_seen[0], overlap_seen[1],
        overlap_seen[2]);
    $display(
        "tb_skr_cfg_check: %0d capped staging sizes, %0d staging ranges past the address top, %0d unused base placements",
        capped_seen, top_seen, unused_base_seen);
    $display(
        "tb_skr_cfg_check: staging over two ranges at once: ring and base %0d, ring and input %0d, base and input %0d",
        double_seen[0], double_seen[1], double_seen[2]);
    for (int build = 0; build < NUM_BUILDS; build++)
    for (int c = 0; c <= 16; c++)
    if (code_seen[build][c] == 0) begin
      $error("tb_skr_cfg_check: build %0d never gave code %0d", build, c);
      failed++;
    end
    for (int k = 0; k < 3; k++)
    if (touch_seen[k] == 0 || overlap_seen[k] == 0) begin
      $error("tb_skr_cfg_check: a boundary case of range kind %0d was never reached", k);
      failed++;
    end
    if (capped_seen == 0 || top_seen == 0 || unused_base_seen == 0 || resets == 0 ||
        double_seen[0] == 0 || double_seen[1] == 0 || double_seen[2] == 0) begin
      $error("tb_skr_cfg_check: a scenario was never reached");
      failed++;
    end
    $display("tb_skr_cfg_check: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_skr_cfg_check: FAILED");
    $finish;
  end

endmodule
