// Matcher PE array against exact distances and the tie rule, over jobs of one or more passes.
module tb_skr_match_array #(
    parameter int unsigned NUM_PE = 64,
    parameter int unsigned NUM_SLOTS = 8
);

  import skr_match_pkg::*;

  // BUILD
  localparam int PES = int'(NUM_PE);
  localparam int SLOTS = int'(NUM_SLOTS);
  localparam int PASS_QUERIES = PES * SLOTS;
  localparam int DESC_W = DESC_BYTES * 8;
  localparam int BEAT_W = AXI_DATA_W;
  localparam int BEAT_WORDS = BEAT_W / 32;
  localparam int ENTRIES_MAX = 32;
  localparam int MAP_MAX = (1 << MAP_COUNT_W) - 1;  // 131,071 entries
  localparam int LONG_COPIES = 8;  // queries of the long map with copies among its entries
  localparam int LONG_LOW = 100;  // byte limit of its queries, far from its all-255 entries
  localparam dist_t DIST_MAX = dist_t'(DESC_BYTES * 255 * 255);
  localparam int TIE_STEP = 3;  // byte change of a tie variant
  localparam int LONG_PAUSE = PES;  // held longer, an output outlasts the chain and its queue
  localparam int STALL_LIMIT = 5000;  // clocks without a beat, write or drained result
  localparam int REPORT_LIMIT = 30;

  typedef logic [DESC_W-1:0] desc_t;

  typedef enum int {
    DATA_RANDOM,
    DATA_TIES,
    DATA_MATCH,
    DATA_EXTREME,
    DATA_MIXED,
    DATA_LONG
  } data_e;

  typedef enum int {
    BUBBLE_NONE,
    BUBBLE_LIGHT,
    BUBBLE_HEAVY,
    BUBBLE_BURST
  } bubble_e;

  typedef enum int {
    READY_FREE,
    READY_RANDOM,
    READY_SLOW,
    READY_PAUSES
  } ready_e;

  typedef enum int {
    FLUSH_NONE,
    FLUSH_LOAD,
    FLUSH_RUN,
    FLUSH_DRAIN
  } flush_e;

  typedef struct {
    string name;
    int queries;  // Q of the job
    int entries;  // N
    data_e data;
    bubble_e bubbles;
    bit write_gaps;
    bit eager;  // each load and run as early as the sequencer may start it
    ready_e ready;
    flush_e flush;
    int flush_pass;
    int flush_wait;  // clocks from the last beat to a flush in a drain, random if negative
    bit flush_streaming;  // a flush in a drain waits for the pass's results to stream instead
  } plan_t;

  typedef struct {
    nn_t  nn;
    logic last;
    int   job;
    int   pass;
    int   query;
  } expect_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // RANDOM NUMBERS
  // The testbench keeps its own generator, so both simulators see the same
  // stimulus for a seed. It sits in a class, so that Verilator does not inline
  // it at every call.
  class random_source;
    longint unsigned state;

    function new(int seed);
      state = 64'h2545_F491_4F6C_DD1D ^ longint'(seed);
      repeat (4) void'(word());
    endfunction

    function int unsigned word();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[31:0] ^ state[63:32];
    endfunction

    function int range(int low, int high);
      return low + int'(word() % unsigned'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function logic [BEAT_W-1:0] beat();
      logic [BEAT_W-1:0] value;
      for (int index = 0; index < BEAT_WORDS; index++) value[32*index+:32] = word();
      return value;
    endfunction

    function desc_t desc();
      desc_t value;
      for (int index = 0; index < DESC_W / 32; index++) value[32*index+:32] = word();
      return value;
    endfunction

    // Inputs of a clock without valid
    function bcast_t idle_bcast();
      logic [2*BEAT_W-1:0] noise = {beat(), beat()};
      bcast_t idle = noise[$bits(bcast_t)-1:0];
      idle.valid = 1'b0;
      return idle;
    endfunction

    function store_wr_t idle_store();
      logic [3*BEAT_W-1:0] noise = {beat(), beat(), beat()};
      store_wr_t idle = noise[$bits(store_wr_t)-1:0];
      idle.valid = 1'b0;
      return idle;
    endfunction
  endclass

  // DRAIN READY
  // Free, random, one clock in a slow period, or mostly free with pauses of which
  // a third outlast the chain.
  class ready_source;
    random_source rng;
    ready_e       mode;
    int           percent;
    int           period;
    int           count;
    int           pause_left;

    function new(random_source rng);
      this.rng = rng;
      set(READY_FREE);
    endfunction

    function void set(ready_e mode);
      this.mode = mode;
      percent = rng.range(30, 90);
      period = rng.range(8, 32);
      count = 0;
      pause_left = 0;
    endfunction

    function logic next();
      case (mode)
        READY_FREE:   return 1'b1;
        READY_RANDOM: return rng.chance(percent);
        READY_SLOW: begin
          count++;
          if (count < period) return 1'b0;
          count = 0;
          return 1'b1;
        end
        default: begin
          if (pause_left > 0) begin
            pause_left--;
            return 1'b0;
          end
          if (!rng.chance(3)) return 1'b1;
          pause_left = rng.chance(30) ? rng.range(LONG_PAUSE + 1, 8 * PES + 200) : rng.range(0, 6);
          return 1'b0;
        end
      endcase
    endfunction
  endclass

  random_source rng;
  ready_source  ready;

  // DUT
  bcast_t       bcast;
  store_wr_t    store_wr;
  logic         flush;
  logic         drain_ready;
  logic         drain_valid;
  drain_t       drain;
  logic         drain_taken;

  skr_match_array #(
      .NUM_PE   (NUM_PE),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_array (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush      (flush),
      .i_bcast      (bcast),
      .i_store_wr   (store_wr),
      .o_drain_valid(drain_valid),
      .o_drain      (drain),
      .i_drain_ready(drain_ready),
      .o_drain_taken(drain_taken)
  );

  // TALLY
  int passed = 0;
  int failed = 0;

  function automatic void fail(string message);
    failed++;
    if (failed <= REPORT_LIMIT) $error("tb_skr_match_array: %s", message);
  endfunction

  // RUN SETTINGS
  int seed;
  int jobs_wanted;
  bit long_map_wanted;
  plan_t plans[$];

  // COVER POINTS
  int cover_bubbles = 0;  // bubble clocks inside runs
  int cover_full_rate_runs = 0;
  int cover_fresh_full_rate = 0;  // entry 1 right after entry 0 on the one slot row
  int cover_slot_full_rate = 0;  // any entry right after the one before on the one slot row
  int cover_write_gaps = 0;
  int cover_load_after_run = 0;  // store write in the clock after a last beat
  int cover_run_after_taken = 0;  // first beat in the clock after o_drain_taken
  int cover_run_after_load = 0;  // first beat in the clock after the last store write
  int cover_tie_best = 0;  // d equal to d1
  int cover_tie_second = 0;  // d equal to d2 and not below d1
  int cover_zero_dist = 0;
  int cover_max_dist = 0;
  int cover_long_pauses = 0;
  int cover_overlap = 0;  // a pass ends while an earlier one still drains
  int cover_odd_loads = 0;
  int cover_queries_one = 0;
  int cover_queries_pe_below = 0;
  int cover_queries_pe = 0;
  int cover_queries_pe_above = 0;
  int cover_queries_full = 0;
  int cover_entries_two = 0;
  int cover_rows_one = 0;
  int cover_rows_full = 0;
  int cover_flush_load = 0;
  int cover_flush_run = 0;
  int cover_flush_drain = 0;
  int cover_flush_pending = 0;  // results or a drain taken still owed at a flush
  int cover_flush_after_last = 0;  // flush in the clock after a last beat
  int cover_flush_handshake = 0;  // flush in a clock with valid and ready, which it wins
  int cover_load_after_flush = 0;  // store write in the clock after a flush
  int cover_wide_index = 0;  // best or second index above 16 bits

  // REFERENCE
  // Entry m is entry_desc[m], except in the long map, where a few entries hold
  // copies of queries and every other one is all 255.
  desc_t entry_desc[ENTRIES_MAX];
  desc_t query_desc[PASS_QUERIES];
  desc_t tie_base;
  int entry_descs;
  bit long_map;
  int long_copy[int];  // entry index to its entry_desc

  function automatic int desc_index(int entry);
    if (!long_map) return entry;
    return long_copy.exists(entry) ? long_copy[entry] : 0;
  endfunction

  function automatic dist_t distance(desc_t query, desc_t entry);
    int sum = 0;
    for (int k = 0; k < DESC_BYTES; k++) begin
      int difference = int'(query[8*k+:8]) - int'(entry[8*k+:8]);
      sum += difference * difference;
    end
    return dist_t'(sum);
  endfunction

  // Best and second of one query over entries 0 to N - 1, in index order.
  function automatic nn_t nearest(desc_t query, int entries);
    dist_t desc_dist[ENTRIES_MAX];
    nn_t   nn;
    for (int index = 0; index < entry_descs; index++) begin
      desc_dist[index] = distance(query, entry_desc[index]);
    end
    nn.best_index = '0;
    nn.best_dist = DIST_EMPTY;
    nn.second_index = '0;
    nn.second_dist = DIST_EMPTY;
    for (int m = 0; m < entries; m++) begin
      dist_t d = desc_dist[desc_index(m)];
      if (m > 0 && d == nn.best_dist) cover_tie_best++;
      else if (m > 1 && d > nn.best_dist && d == nn.second_dist) cover_tie_second++;
      if (d == 0) cover_zero_dist++;
      if (d == DIST_MAX) cover_max_dist++;
      if (d < nn.best_dist) begin
        nn.second_index = nn.best_index;
        nn.second_dist = nn.best_dist;
        nn.best_index = entry_index_t'(m);
        nn.best_dist = d;
      end else if (d < nn.second_dist) begin
        nn.second_index = entry_index_t'(m);
        nn.second_dist  = d;
      end
    end
    return nn;
  endfunction

  // DATA SETS
  function automatic desc_t filled_desc(logic [7:0] value);
    return {DESC_BYTES{value}};
  endfunction

  // The tie base with one byte moved up or down, so variants lie at equal distances.
  function automatic desc_t tie_variant();
    desc_t desc = tie_base;
    int k;
    if (rng.chance(25)) return desc;
    k = rng.range(0, DESC_BYTES - 1);
    if (rng.chance(50)) desc[8*k+:8] = desc[8*k+:8] + 8'(TIE_STEP);
    else desc[8*k+:8] = desc[8*k+:8] - 8'(TIE_STEP);
    return desc;
  endfunction

  function automatic desc_t low_desc();
    desc_t desc;
    for (int k = 0; k < DESC_BYTES; k++) desc[8*k+:8] = 8'(rng.range(0, LONG_LOW));
    return desc;
  endfunction

  // Copies of the first queries at both sides of index 65,536 and at the last
  // indices, some of them twice, so best and second both need all 17 bits.
  function automatic void make_long_map();
    long_copy.delete();
    entry_descs   = LONG_COPIES + 2;
    entry_desc[0] = filled_desc(8'hFF);
    entry_desc[1] = rng.desc();
    for (int copy = 0; copy < LONG_COPIES; copy++) entry_desc[2+copy] = low_desc();
    long_copy[1] = 1;
    long_copy[65535] = 2;
    long_copy[MAP_MAX-2] = 2;
    long_copy[65536] = 3;
    long_copy[MAP_MAX-1] = 3;
    for (int copy = 2; copy < LONG_COPIES; copy++) begin
      int entry;
      int copies = rng.chance(50) ? 2 : 1;
      repeat (copies) begin
        do entry = rng.range(65537, MAP_MAX - 3); while (long_copy.exists(entry));
        long_copy[entry] = 2 + copy;
      end
    end
  endfunction

  function automatic void make_entries(plan_t plan);
    for (int k = 0; k < DESC_BYTES; k++) tie_base[8*k+:8] = 8'(rng.range(TIE_STEP, 255 - TIE_STEP));
    long_map = plan.data == DATA_LONG;
    if (long_map) begin
      make_long_map();
      return;
    end
    entry_descs = plan.entries;
    for (int m = 0; m < plan.entries; m++) begin
      int pick = rng.range(0, 99);
      bit copy = m > 0 && pick < 25;
      case (plan.data)
        DATA_RANDOM: entry_desc[m] = rng.desc();
        DATA_TIES: entry_desc[m] = copy ? entry_desc[rng.range(0, m-1)] : tie_variant();
        DATA_MATCH: entry_desc[m] = copy ? entry_desc[rng.range(0, m-1)] : rng.desc();
        DATA_EXTREME: entry_desc[m] = filled_desc(8'hFF);
        default: begin
          if (copy) entry_desc[m] = entry_desc[rng.range(0, m-1)];
          else if (pick < 45) entry_desc[m] = rng.desc();
          else if (pick < 60) entry_desc[m] = filled_desc(8'hFF);
          else if (pick < 70) entry_desc[m] = filled_desc(8'h00);
          else entry_desc[m] = tie_variant();
        end
      endcase
    end
  endfunction

  function automatic desc_t make_query(plan_t plan, int query);
    int pick = rng.range(0, 99);
    case (plan.data)
      DATA_LONG: return query < LONG_COPIES ? entry_desc[2+query] : low_desc();
      DATA_RANDOM: return rng.desc();
      DATA_TIES: return tie_variant();
      DATA_MATCH: return pick < 60 ? entry_desc[rng.range(0, plan.entries-1)] : rng.desc();
      DATA_EXTREME: return filled_desc(8'h00);
      default: begin
        if (pick < 25) return rng.desc();
        if (pick < 40) return filled_desc(8'h00);
        if (pick < 50) return filled_desc(8'hFF);
        if (pick < 75) return entry_desc[rng.range(0, plan.entries-1)];
        return tie_variant();
      end
    endcase
  endfunction

  // STIMULUS
  // Every input comes from a flop. Callers set the next values, and tick()
  // drives them for one clock and returns right after its closing edge with the
  // outputs of that clock, so the next values can answer them at once. A clock
  // without valid carries random fields, since a bubble carries nothing.
  bcast_t    bcast_next;
  store_wr_t store_next;
  logic      flush_next;
  longint    clocks = 0;
  int        quiet = 0;
  int        job_taken;  // drain taken pulses of the running job
  int        job_drained;  // results of the running job taken from the array

  task automatic tick();
    if (bcast_next.valid || store_next.valid) quiet = 0;
    bcast <= bcast_next;
    store_wr <= store_next;
    flush <= flush_next;
    drain_ready <= ready.next();
    bcast_next = rng.idle_bcast();
    store_next = rng.idle_store();
    flush_next = 1'b0;

    // Outputs as they were before the edge
    @(posedge clk);
    clocks++;
    quiet++;
    if (drain_taken === 1'b1) begin
      job_taken++;
      quiet = 0;
    end
    if (drain_valid === 1'b1 && drain_ready === 1'b1 && flush !== 1'b1) begin
      job_drained++;
      quiet = 0;
    end
  endtask

  task automatic idle(int count);
    repeat (count) tick();
  endtask

  task automatic flush_array();
    flush_next = 1'b1;
    tick();
  endtask

  // LOAD
  // Beat b of pass query j goes to word (j div P) x 8 + b of pair (j mod P) div 2,
  // the even query in the low half. An odd last query has a zero partner.
  task automatic load_pass(int queries, bit gaps, int stop_after, output bit stopped);
    int writes = 0;
    logic [BEAT_W-1:0] odd_beat;
    stopped = 1'b0;
    if (queries % 2 == 1) cover_odd_loads++;
    for (int even = 0; even < queries; even += 2) begin
      for (int beat = 0; beat < DESC_BEATS; beat++) begin
        if (writes == stop_after) begin
          stopped = 1'b1;
          return;
        end
        if (gaps && rng.chance(25)) begin
          cover_write_gaps++;
          idle(rng.chance(10) ? rng.range(4, 30) : rng.range(1, 3));
        end
        store_next.valid = 1'b1;
        store_next.pair = PAIR_W'((even % PES) / 2);
        store_next.addr = STORE_ADDR_W'((even / PES) * DESC_BEATS + beat);
        store_next.data[BEAT_W-1:0] = query_desc[even][BEAT_W*beat+:BEAT_W];
        odd_beat = even + 1 < queries ? query_desc[even+1][BEAT_W*beat+:BEAT_W] : '0;
        store_next.data[2*BEAT_W-1:BEAT_W] = odd_beat;
        tick();
        writes++;
      end
    end
  endtask

  // RUN
  // Beats in the order entry, slot, beat, with bubbles between them by the plan.
  expect_t run_expect[$];  // results of the running pass, handed to the monitor at its last beat

  task automatic run_pass(int queries, int rows, int entries, bubble_e bubbles, int stop_after,
                          output bit stopped);
    int beats = 0;
    int gaps = 0;
    stopped = 1'b0;
    for (int entry = 0; entry < entries; entry++) begin
      for (int slot = 0; slot < rows; slot++) begin
        for (int beat = 0; beat < DESC_BEATS; beat++) begin
          int bubble_count = 0;
          if (beats == stop_after) begin
            stopped = 1'b1;
            return;
          end
          case (bubbles)
            BUBBLE_LIGHT: bubble_count = rng.chance(10) ? rng.range(1, 2) : 0;
            BUBBLE_HEAVY: bubble_count = rng.chance(40) ? rng.range(1, 4) : 0;
            BUBBLE_BURST: bubble_count = rng.chance(3) ? rng.range(5, 40) : 0;
            default: bubble_count = 0;
          endcase
          if (beats > 0) begin
            cover_bubbles += bubble_count;
            gaps += bubble_count;
          end
          idle(bubble_count);
          bcast_next.valid = 1'b1;
          bcast_next.data = entry_desc[desc_index(entry)][BEAT_W*beat+:BEAT_W];
          bcast_next.entry = entry_index_t'(entry);
          bcast_next.slot = SLOT_W'(slot);
          bcast_next.beat = BEAT_INDEX_W'(beat);
          bcast_next.first = entry == 0;
          bcast_next.last = entry == entries - 1 && slot == rows - 1 && beat == DESC_BEATS - 1;
          bcast_next.rows = ROWS_W'(rows);
          bcast_next.queries = PASS_QUERIES_W'(queries);
          tick();
          beats++;
        end
      end
    end
    if (gaps == 0) cover_full_rate_runs++;
  endtask

  // JOBS
  // Passes of P x S queries with the rest in the last one. Load p starts after
  // run p - 1 has broadcast its last beat, and run p after o_drain_taken of
  // pass p - 1. A normal job ends once every result has drained, with a flush
  // as at the end of every job. A planned flush ends it early instead.
  int jobs_done = 0;
  int passes_done = 0;

  function automatic void count_shape(int queries, int rows, int entries);
    if (queries == 1) cover_queries_one++;
    if (queries == PES - 1) cover_queries_pe_below++;
    if (queries == PES) cover_queries_pe++;
    if (queries == PES + 1) cover_queries_pe_above++;
    if (queries == PASS_QUERIES) cover_queries_full++;
    if (entries == 2) cover_entries_two++;
    if (rows == 1) cover_rows_one++;
    if (rows == SLOTS) cover_rows_full++;
  endfunction

  task automatic run_job(plan_t plan);
    int passes = (plan.queries + PASS_QUERIES - 1) / PASS_QUERIES;
    int results_due = 0;
    bit stopped;
    ready.set(plan.ready);
    job_taken   = 0;
    job_drained = 0;
    make_entries(plan);
    for (int pass = 0; pass < passes; pass++) begin
      int queries = pass < passes - 1 ? PASS_QUERIES : plan.queries - pass * PASS_QUERIES;
      int rows = (queries + PES - 1) / PES;
      int stop_at;
      expect_t results[$];

      for (int query = 0; query < queries; query++) begin
        expect_t result;
        query_desc[query] = make_query(plan, query);
        result.nn = nearest(query_desc[query], plan.entries);
        if (result.nn.best_index > 16'hFFFF || result.nn.second_index > 16'hFFFF)
          cover_wide_index++;
        result.last  = query == queries - 1;
        result.job   = jobs_done;
        result.pass  = pass;
        result.query = query;
        results.push_back(result);
      end

      // Load
      if (!plan.eager && rng.chance(50)) idle(rng.chance(20) ? rng.range(10, 60) : rng.range(1, 4));
      stop_at = plan.flush == FLUSH_LOAD && plan.flush_pass == pass ?
          rng.range(0, ((queries + 1) / 2) * DESC_BEATS - 1) : -1;
      load_pass(queries, plan.write_gaps, stop_at, stopped);
      if (stopped) begin
        idle(rng.range(0, 5));
        cover_flush_load++;
        flush_array();
        jobs_done++;
        return;
      end

      // Run
      while (job_taken < pass) tick();
      if (!plan.eager && rng.chance(50)) idle(rng.range(1, 6));
      run_expect = results;
      stop_at = plan.flush == FLUSH_RUN && plan.flush_pass == pass ?
          rng.range(1, plan.entries * rows * DESC_BEATS - 1) : -1;
      run_pass(queries, rows, plan.entries, plan.bubbles, stop_at, stopped);
      if (stopped) begin
        idle(rng.range(0, 12));
        cover_flush_run++;
        flush_array();
        jobs_done++;
        return;
      end
      count_shape(queries, rows, plan.entries);
      passes_done++;
      results_due += queries;

      if (plan.flush == FLUSH_DRAIN && plan.flush_pass == pass) begin
        if (plan.flush_streaming) while (job_drained < results_due - queries + 2) tick();
        else if (plan.flush_wait >= 0) idle(plan.flush_wait);
        else idle(rng.chance(30) ? rng.range(0, 2) : rng.range(3, 3 * PES));
        cover_flush_drain++;
        flush_array();
        jobs_done++;
        return;
      end
    end

    // Every result and drain taken, then the flush of the job's end
    while (job_drained < results_due || job_taken < passes) tick();
    idle(rng.chance(50) ? rng.range(PES, 2 * PES + 8) : rng.range(0, 4));
    flush_array();
    idle(rng.range(1, 8));
    jobs_done++;
  endtask

  function automatic plan_t random_plan(int number);
    plan_t plan;
    int pick = rng.range(0, 99);
    int shapes[5] = '{1, PES - 1, PES, PES + 1, PASS_QUERIES};
    plan.name = $sformatf("random job %0d", number);
    plan.queries = pick < 35 ? rng.range(1, PES + 1) :
        pick < 60 ? rng.range(1, PASS_QUERIES) : pick < 78 ? shapes[rng.range(0, 4)] :
        pick < 94 ? PASS_QUERIES + rng.range(1, PES + 1) : 2 * PASS_QUERIES + rng.range(1, 3);
    if (plan.queries < 1) plan.queries = 1;
    plan.entries = rng.chance(20) ? 2 :
        plan.queries > 2 * PES || rng.chance(70) ? rng.range(3, 8) : rng.range(9, ENTRIES_MAX);
    plan.data = data_e'(rng.range(0, int'(DATA_MIXED)));
    plan.bubbles = bubble_e'(rng.range(0, 3));
    plan.write_gaps = rng.chance(50);
    plan.eager = rng.chance(30);
    plan.ready = ready_e'(rng.range(0, 3));
    pick = rng.range(0, 99);
    if (pick < 80) plan.flush = FLUSH_NONE;
    else if (pick < 85) plan.flush = FLUSH_LOAD;
    else if (pick < 93) plan.flush = FLUSH_RUN;
    else plan.flush = FLUSH_DRAIN;
    plan.flush_pass = rng.range(0, (plan.queries - 1) / PASS_QUERIES);
    plan.flush_wait = -1;
    plan.flush_streaming = 0;
    return plan;
  endfunction

  // MONITOR
  // Checks every result taken from the array in order, the last flag, and one
  // drain taken per pass after its last beat. Outputs are read at the clock
  // edge, and the inputs of the same clock are applied after them.
  expect_t expected                [$];

  int      taken_owed = 0;
  int      held = 0;
  logic    last_beat_before = 1'b0;
  logic    taken_before = 1'b0;
  logic    write_before = 1'b0;
  logic    flush_before = 1'b0;
  bcast_t  bcast_before;

  function automatic string nn_text(nn_t nn, logic last);
    return $sformatf(
        "best %0d at %0d, second %0d at %0d, last %0b",
        nn.best_index,
        nn.best_dist,
        nn.second_index,
        nn.second_dist,
        last
    );
  endfunction

  function automatic void check_drain();
    expect_t want;
    string   where;
    string   seen_text;
    string   want_text;
    if ($isunknown(drain_valid)) begin
      fail($sformatf("o_drain_valid unknown at clock %0d", clocks));
      return;
    end
    if (drain_valid !== 1'b1) return;
    if (expected.size() == 0) begin
      fail($sformatf(
           "result offered with none owed at clock %0d: %s", clocks, nn_text(drain.nn, drain.last)
           ));
      return;
    end
    if (drain_ready !== 1'b1 || flush === 1'b1) return;
    want = expected.pop_front();
    if (drain === {want.nn, want.last}) begin
      passed++;
      return;
    end
    where = $sformatf("%s (job %0d), pass %0d, query %0d", plans[want.job].name, want.job,
                      want.pass, want.query);
    seen_text = nn_text(drain.nn, drain.last);
    want_text = nn_text(want.nn, want.last);
    fail($sformatf("%s at clock %0d: %s, expected %s", where, clocks, seen_text, want_text));
  endfunction

  function automatic void check_taken();
    if ($isunknown(drain_taken)) begin
      fail($sformatf("o_drain_taken unknown at clock %0d", clocks));
      return;
    end
    if (drain_taken !== 1'b1) return;
    if (taken_owed == 0) fail($sformatf("o_drain_taken with no pass owed at clock %0d", clocks));
    else taken_owed--;
  endfunction

  function automatic void monitor_clock();
    check_drain();
    check_taken();

    // Pauses that hold a result
    if (drain_ready === 1'b0 && drain_valid === 1'b1) begin
      held++;
      if (held == LONG_PAUSE + 1) cover_long_pauses++;
    end else if (drain_ready === 1'b1) held = 0;

    // Inputs of this clock
    if (store_wr.valid && last_beat_before) cover_load_after_run++;
    if (bcast.valid && bcast.first && bcast.slot == 0 && bcast.beat == 0 && taken_before)
      cover_run_after_taken++;
    if (bcast.valid && bcast_before.valid && bcast.rows == 1 && bcast.beat == 0 &&
        bcast_before.beat == DESC_BEATS - 1) begin
      cover_slot_full_rate++;
      if (bcast.entry == 1) cover_fresh_full_rate++;
    end
    if (store_wr.valid && flush_before) cover_load_after_flush++;
    if (flush) begin
      if (expected.size() > 0 || taken_owed > 0) cover_flush_pending++;
      if (last_beat_before) cover_flush_after_last++;
      if (drain_valid === 1'b1 && drain_ready === 1'b1) cover_flush_handshake++;
      expected.delete();
      taken_owed = 0;
    end
    if (bcast.valid && bcast.last) begin
      if (expected.size() > 0) cover_overlap++;
      foreach (run_expect[index]) expected.push_back(run_expect[index]);
      taken_owed++;
    end
    if (bcast.valid && bcast.first && bcast.slot == 0 && bcast.beat == 0 && write_before)
      cover_run_after_load++;
    last_beat_before = bcast.valid && bcast.last;
    write_before = store_wr.valid;
    flush_before = flush;
    taken_before = drain_taken === 1'b1;
    bcast_before = bcast;
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) monitor_clock();
    if (quiet > STALL_LIMIT) begin
      fail($sformatf("no beat, write or result for %0d clocks, at clock %0d", STALL_LIMIT, clocks));
      finish_run();
    end
    if (failed > REPORT_LIMIT) begin
      $display("tb_skr_match_array: more than %0d failures, run ended at clock %0d", REPORT_LIMIT,
               clocks);
      finish_run();
    end
  end

  // REPORT
  function automatic void finish_run();
    int covers[string];
    covers["bubbles"] = cover_bubbles;
    covers["full-rate runs"] = cover_full_rate_runs;
    covers["fresh updates at full rate"] = cover_fresh_full_rate;
    covers["slot updates at full rate"] = cover_slot_full_rate;
    covers["write gaps"] = cover_write_gaps;
    covers["loads right after a run"] = cover_load_after_run;
    covers["runs right after a drain taken"] = cover_run_after_taken;
    covers["runs right after a load"] = cover_run_after_load;
    covers["ties with d1"] = cover_tie_best;
    covers["ties with d2"] = cover_tie_second;
    covers["zero distances"] = cover_zero_dist;
    covers["largest distances"] = cover_max_dist;
    covers["pauses longer than the chain"] = cover_long_pauses;
    covers["passes ended while another drains"] = cover_overlap;
    covers["loads with a zero partner"] = cover_odd_loads;
    covers["passes of 1 query"] = cover_queries_one;
    covers["passes of P - 1 queries"] = cover_queries_pe_below;
    covers["passes of P queries"] = cover_queries_pe;
    if (SLOTS > 1) covers["passes of P + 1 queries"] = cover_queries_pe_above;
    covers["passes of P x S queries"] = cover_queries_full;
    covers["passes of 2 entries"] = cover_entries_two;
    covers["passes of one slot row"] = cover_rows_one;
    covers["passes of S slot rows"] = cover_rows_full;
    covers["flushes in a load"] = cover_flush_load;
    covers["flushes in a run"] = cover_flush_run;
    covers["flushes in a drain"] = cover_flush_drain;
    covers["flushes with results owed"] = cover_flush_pending;
    covers["flushes right after a last beat"] = cover_flush_after_last;
    covers["flushes with a handshake"] = cover_flush_handshake;
    covers["loads right after a flush"] = cover_load_after_flush;
    if (long_map_wanted) covers["indices above 16 bits"] = cover_wide_index;
    $display("tb_skr_match_array: %0d x %0d build, %0d jobs, %0d passes, %0d clocks", PES, SLOTS,
             jobs_done, passes_done, clocks);
    foreach (covers[name]) begin
      $display("tb_skr_match_array: cover %s: %0d", name, covers[name]);
      if (covers[name] == 0) fail($sformatf("cover point never reached: %s", name));
    end
    if (expected.size() > 0) fail($sformatf("%0d results never drained", expected.size()));
    $display("tb_skr_match_array: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_skr_match_array: FAILED");
    $finish;
  endfunction

  // DIRECTED JOBS
  // Without bubbles, write gaps or pauses, and each load and run as early as the
  // sequencer may start it, unless a job says otherwise.
  function automatic plan_t directed(string name, int queries, int entries, data_e data);
    plan_t plan;
    plan.name = name;
    plan.queries = queries;
    plan.entries = entries;
    plan.data = data;
    plan.bubbles = BUBBLE_NONE;
    plan.write_gaps = 0;
    plan.eager = 1;
    plan.ready = READY_FREE;
    plan.flush = FLUSH_NONE;
    plan.flush_pass = 0;
    plan.flush_wait = -1;
    plan.flush_streaming = 0;
    return plan;
  endfunction

  // Bubbles, write gaps, loads and runs that start late, and the given drain ready
  function automatic plan_t uneven(plan_t plan, ready_e ready, bubble_e bubbles);
    plan.ready = ready;
    plan.bubbles = bubbles;
    plan.write_gaps = 1;
    plan.eager = 0;
    return plan;
  endfunction

  // MAIN
  initial begin
    plan_t plan;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs_wanted)) jobs_wanted = 20;
    long_map_wanted = $test$plusargs("long_map");
    rng = new(seed);
    ready = new(rng);

    // Directed jobs, then the longest map where asked for, then random jobs
    plans.push_back(directed("one query, two entries", 1, 2, DATA_RANDOM));
    plan = directed("P - 1 queries", PES - 1, 3, DATA_RANDOM);
    plans.push_back(uneven(plan, READY_RANDOM, BUBBLE_LIGHT));
    plans.push_back(directed("P queries at full rate", PES, 12, DATA_TIES));
    plan = directed("P + 1 queries equal to entries", PES + 1, 5, DATA_MATCH);
    plans.push_back(uneven(plan, READY_PAUSES, BUBBLE_HEAVY));
    plans.push_back(directed("full pass at full rate", PASS_QUERIES, 3, DATA_TIES));
    plan = directed("largest distance", PES + 1, 3, DATA_EXTREME);
    plans.push_back(uneven(plan, READY_FREE, BUBBLE_LIGHT));
    plan =
        directed("second pass ends while the first drains", PASS_QUERIES + PES + 1, 2, DATA_MIXED);
    plan.ready = READY_SLOW;
    plans.push_back(plan);
    plan = directed("flush in a run", PES + 1, 6, DATA_RANDOM);
    plan = uneven(plan, READY_RANDOM, BUBBLE_LIGHT);
    plan.flush = FLUSH_RUN;
    plans.push_back(plan);
    plan = directed("queries after a flush in a run", 3, 2, DATA_MATCH);
    plan.bubbles = BUBBLE_HEAVY;
    plans.push_back(plan);
    plan = directed("flush in a slow drain", PASS_QUERIES, 2, DATA_MIXED);
    plan.ready = READY_SLOW;
    plan.flush = FLUSH_DRAIN;
    plans.push_back(plan);
    plan = directed("queries after a flush in a drain", PES, 4, DATA_TIES);
    plans.push_back(uneven(plan, READY_PAUSES, BUBBLE_BURST));
    plan = directed("flush while results stream", PASS_QUERIES, 2, DATA_RANDOM);
    plan.flush = FLUSH_DRAIN;
    plan.flush_streaming = 1;
    plans.push_back(plan);
    plan = directed("flush right after the last beat", PES + 1, 3, DATA_MATCH);
    plan.bubbles = BUBBLE_LIGHT;
    plan.flush = FLUSH_DRAIN;
    plan.flush_wait = 0;
    plans.push_back(plan);
    plan = directed("flush in a load", PES + 1, 2, DATA_RANDOM);
    plan = uneven(plan, READY_FREE, BUBBLE_NONE);
    plan.flush = FLUSH_LOAD;
    plans.push_back(plan);
    plan = directed("flush in the second run", PASS_QUERIES + 1, 2, DATA_RANDOM);
    plan = uneven(plan, READY_PAUSES, BUBBLE_LIGHT);
    plan.flush = FLUSH_RUN;
    plan.flush_pass = 1;
    plans.push_back(plan);
    plans.push_back(directed("queries after a flush in the second run", PES - 1, 2, DATA_MIXED));
    if (long_map_wanted) plans.push_back(directed("longest map", PES, MAP_MAX, DATA_LONG));
    for (int number = 0; number < jobs_wanted; number++) plans.push_back(random_plan(number));

    // Reset with idle inputs
    rst_n = 1'b0;
    bcast = rng.idle_bcast();
    store_wr = rng.idle_store();
    flush = 1'b0;
    drain_ready = 1'b0;
    bcast_next = rng.idle_bcast();
    store_next = rng.idle_store();
    flush_next = 1'b0;
    bcast_before = bcast;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    idle(3);

    foreach (plans[index]) run_job(plans[index]);

    // Nothing more may come out after the last flush
    ready.set(READY_FREE);
    idle(4 * PES + 50);
    finish_run();
  end

endmodule
