// Refiner against the C model: random and directed snapshots, input gaps and output stalls.
module tb_skr_refine;

  import skr_pkg::*;
  import skr_unit_pkg::*;
  import skr_refine_pkg::*;

  localparam int BOX_SIZE = BOX * BOX * BOX;
  localparam int DOG_MAX = 65535;
  localparam int DOG_MIN = -65536;
  localparam int NUM_FIELDS = 9;
  localparam int DRAIN_LIMIT = 20000;
  localparam int WATCHDOG_CLOCKS = 5000;
  localparam int MAX_CLOCKS = 1 << 30;

  // Thresholds, input gaps and output stalls of each phase, in percent.
  localparam int NUM_PHASES = 6;
  localparam int PHASE_CONTRAST[NUM_PHASES] = '{655, 655, 0, 3000, 65535, 1};
  localparam int PHASE_EDGE[NUM_PHASES] = '{160, 160, 0, 144, 255, 16};
  localparam int PHASE_GAPS[NUM_PHASES] = '{0, 30, 10, 50, 20, 70};
  localparam int PHASE_STALLS[NUM_PHASES] = '{0, 30, 60, 20, 80, 10};

  // Model outcomes and field indices.
  localparam int OUT_ACCEPTED = 0;
  localparam int OUT_CONTRAST = 1;
  localparam int OUT_EDGE = 2;
  localparam int OUT_SINGULAR = 3;
  localparam int OUT_UNSTABLE = 4;
  localparam int F_X = 0;
  localparam int F_Y = 1;
  localparam int F_SCALE = 2;
  localparam int F_RESP = 3;
  localparam int F_LEVEL = 4;
  localparam int F_RELOCATED = 5;
  localparam int F_OFFSET = 6;

  // Coverage bins that every run must reach.
  typedef enum int {
    COV_ACCEPTED,
    COV_CONTRAST,
    COV_EDGE,
    COV_SINGULAR_FIRST,
    COV_SINGULAR_SECOND,
    COV_ZERO_HESSIAN,
    COV_NEAR_SINGULAR_BELOW,
    COV_NEAR_SINGULAR_AT,
    COV_NEAR_SINGULAR_ABOVE,
    COV_MOVE_X_UP,
    COV_MOVE_X_DOWN,
    COV_MOVE_Y_UP,
    COV_MOVE_Y_DOWN,
    COV_MOVE_S_UP,
    COV_MOVE_S_DOWN,
    COV_RANGE_LOW,
    COV_RANGE_HIGH,
    COV_SECOND_MOVE,
    COV_CONTRAST_AT,
    COV_CONTRAST_BELOW,
    COV_EDGE_AT,
    COV_EDGE_INSIDE,
    COV_MINIMUM,
    COV_HALF_UP,
    COV_HALF_DOWN,
    NUM_COV
  } cov_e;

  typedef int box_t[BOX_SIZE];

  typedef struct packed {
    cand_t cand;
    logic [31:0] outcome;
    logic [NUM_FIELDS-1:0][31:0] fields;
  } expect_t;

  logic clk;
  logic rst_n;
  logic flush;
  logic [15:0] contrast;
  logic [7:0] edge_ratio;
  logic cand_valid;
  cand_t cand;
  logic cand_ready;
  logic res_valid;
  logic res_ready;
  refine_res_t res;
  logic idle;

  expect_t pending[$];
  expect_t scoreboard[$];
  int cov[NUM_COV];
  int passed;
  int failed;
  int stimulus_errors;
  int seed;
  int count;
  int gap_percent;
  int stall_percent;
  longint unsigned cycle;
  longint unsigned accepts;
  longint unsigned held_clocks;
  logic cand_ready_seen;
  logic cand_ready_prev;
  logic cand_take;
  longint unsigned last_progress;
  longint unsigned accept_cycles[$];
  longint unsigned latency_min;
  longint unsigned latency_max;

  skr_refine u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_contrast  (contrast),
      .i_edge_ratio(edge_ratio),
      .i_cand_valid(cand_valid),
      .i_cand      (cand),
      .o_cand_ready(cand_ready),
      .o_res_valid (res_valid),
      .i_res_ready (res_ready),
      .o_res       (res),
      .o_idle      (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // RANDOM HELPERS
  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic real rand_real(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  function automatic int clamp_dog(longint value);
    if (value > DOG_MAX) return DOG_MAX;
    if (value < DOG_MIN) return DOG_MIN;
    return int'(value);
  endfunction

  function automatic int index_of(int level, int row, int col);
    return BOX * BOX * level + BOX * row + col;
  endfunction

  // SNAPSHOTS
  // Levels outside 0 to 4 read as zero, as the detector writes them.
  function automatic cand_t make_cand(box_t values, int x, int y, int level, int octave);
    /* verilator no_inline_task */
    cand_t item;
    item.octave = 2'(octave);
    item.level = 2'(level);
    item.x = dim_t'(x);
    item.y = dim_t'(y);
    for (int l = 0; l < BOX; l++) begin
      for (int r = 0; r < BOX; r++) begin
        for (int c = 0; c < BOX; c++) begin
          if (level - 2 + l < 0 || level - 2 + l > 4) item.box[l][r][c] = '0;
          else item.box[l][r][c] = dog_t'(clamp_dog(values[index_of(l, r, c)]));
        end
      end
    end
    return item;
  endfunction

  function automatic cand_t place(box_t values, int level);
    /* verilator no_inline_task */
    int octave;
    int width;
    int height;
    octave = rand_range(0, 3);
    width  = int'(MAX_FRAME_W) >> octave;
    height = int'(MAX_FRAME_H) >> octave;
    return make_cand(values, rand_range(5, width - 6), rand_range(5, height - 6), level, octave);
  endfunction

  function automatic int model(cand_t item, int contrast_value, int edge_value,
                               output logic [NUM_FIELDS-1:0][31:0] fields);
    /* verilator no_inline_task */
    box_t values;
    int   result_fields[NUM_FIELDS];
    int   outcome;
    for (int l = 0; l < BOX; l++)
    for (int r = 0; r < BOX; r++)
    for (int c = 0; c < BOX; c++) values[index_of(l, r, c)] = int'(item.box[l][r][c]);
    outcome = skr_model_refine(
        values,
        int'(item.x),
        int'(item.y),
        int'(item.level),
        int'(item.octave),
        contrast_value,
        edge_value,
        result_fields
    );
    for (int index = 0; index < NUM_FIELDS; index++) fields[index] = result_fields[index];
    return outcome;
  endfunction

  // Integer quadratic d0 + a x^2 + b y^2 + c s^2 + e x y + f x s + h y s + g.(x, y, s).
  function automatic box_t quadratic(longint d0, longint a, longint b, longint c, longint e,
                                     longint f, longint h, longint gx, longint gy, longint gs);
    /* verilator no_inline_task */
    box_t   values;
    longint x;
    longint y;
    longint s;
    for (int l = 0; l < BOX; l++) begin
      for (int r = 0; r < BOX; r++) begin
        for (int col = 0; col < BOX; col++) begin
          x = col - 2;
          y = r - 2;
          s = l - 2;
          values[index_of(l, r, col)] = clamp_dog(d0 + a * x * x + b * y * y + c * s * s + e * x * y + f * x * s +
                                                  h * y * s + gx * x + gy * y + gs * s);
        end
      end
    end
    return values;
  endfunction

  // Real-valued peak at offset (ox, oy, os) with curvatures hx, hy, hs and random cross terms.
  function automatic box_t peak(real amplitude, real hx, real hy, real hs, real ox, real oy,
                                real os, real coupling, real noise);
    /* verilator no_inline_task */
    box_t values;
    real  dx;
    real  dy;
    real  ds;
    real  cxy;
    real  cxs;
    real  cys;
    real  value;
    cxy = rand_real(-coupling, coupling) * $sqrt(hx * hy);
    cxs = rand_real(-coupling, coupling) * $sqrt(hx * hs);
    cys = rand_real(-coupling, coupling) * $sqrt(hy * hs);
    for (int l = 0; l < BOX; l++) begin
      for (int r = 0; r < BOX; r++) begin
        for (int c = 0; c < BOX; c++) begin
          dx = real'(c - 2) - ox;
          dy = real'(r - 2) - oy;
          ds = real'(l - 2) - os;
          value = amplitude - (amplitude >= 0 ? 1.0 : -1.0) * 0.5 * (hx * dx * dx + hy * dy * dy + hs * ds * ds +
                                                             2.0 * (cxy * dx * dy + cxs * dx * ds + cys * dy * ds));
          value = value + rand_real(-noise, noise);
          values[index_of(l, r, c)] = clamp_dog(longint'($floor(value + 0.5)));
        end
      end
    end
    return values;
  endfunction

  function automatic box_t uniform(int low, int high);
    /* verilator no_inline_task */
    box_t values;
    for (int index = 0; index < BOX_SIZE; index++) values[index] = rand_range(low, high);
    return values;
  endfunction

  // RANDOM FAMILIES
  function automatic cand_t random_cand();
    /* verilator no_inline_task */
    real scale;
    real limit;
    real amplitude;
    real stretch;
    int  range;
    int  level;
    level = rand_range(1, 3);
    case ($urandom_range(
        9
    ))
      0, 1, 2: begin
        scale = $pow(10.0, rand_real(0.0, 4.0));
        limit = rand_real(0.2, 1.6);
        amplitude = rand_real(-60000.0, 60000.0);
        return place(
            peak(
                amplitude,
                scale * rand_real(
                    0.3, 1.0
                ),
                scale * rand_real(
                    0.3, 1.0
                ),
                scale * rand_real(
                    0.3, 1.0
                ),
                rand_real(
                    -limit, limit
                ),
                rand_real(
                    -limit, limit
                ),
                rand_real(
                    -limit, limit
                ),
                rand_real(
                    0.0, 0.5
                ),
                rand_real(
                    0.0, scale * 0.2)
            ),
            level
        );
      end
      3: begin
        scale = $pow(10.0, rand_real(0.5, 3.5));
        stretch = $pow(10.0, rand_real(0.0, 1.8));
        amplitude = rand_real(-60000.0, 60000.0);
        return place(
            peak(
                amplitude,
                scale,
                scale * stretch,
                scale * rand_real(
                    0.5, 2.0
                ),
                rand_real(
                    -0.4, 0.4
                ),
                rand_real(
                    -0.4, 0.4
                ),
                rand_real(
                    -0.4, 0.4
                ),
                rand_real(
                    0.0, 0.9
                ),
                0.0
            ),
            level
        );
      end
      4, 5: return place(uniform(DOG_MIN, DOG_MAX), level);
      6, 7: begin
        range = rand_range(1, 2000);
        return place(uniform(-range, range), level);
      end
      8: begin
        amplitude = rand_real(-65000.0, 65000.0);
        return place(
            peak(
                amplitude,
                1e5,
                1e5,
                1e5,
                rand_real(
                    -1.0, 1.0
                ),
                rand_real(
                    -1.0, 1.0
                ),
                rand_real(
                    -1.0, 1.0
                ),
                rand_real(
                    0.0, 0.3
                ),
                0.0
            ),
            level
        );
      end
      default: begin
        scale = $pow(10.0, rand_real(-1.0, 1.5));
        return place(
            peak(
                rand_real(
                    -3000.0, 3000.0
                ),
                scale,
                scale,
                scale,
                rand_real(
                    -0.7, 0.7
                ),
                rand_real(
                    -0.7, 0.7
                ),
                rand_real(
                    -0.7, 0.7
                ),
                0.2,
                0.5
            ),
            level
        );
      end
    endcase
  endfunction

  // QUEUEING
  task automatic add(cand_t item, output int outcome, output logic [NUM_FIELDS-1:0][31:0] fields);
    expect_t entry;
    entry.cand = item;
    outcome = model(item, int'(contrast), int'(edge_ratio), fields);
    entry.outcome = outcome;
    entry.fields = fields;
    pending.push_back(entry);
    classify(entry);
  endtask

  task automatic add_only(cand_t item);
    int outcome;
    logic [NUM_FIELDS-1:0][31:0] fields;
    add(item, outcome, fields);
  endtask

  task automatic stimulus_check(bit condition, string what);
    if (!condition) begin
      stimulus_errors++;
      $display("FAIL directed case did not reach its target: %s", what);
    end
  endtask

  // Final integer position from the Q12.12 field and the offset.
  function automatic int fit_position(int field, int offset, int octave);
    /* verilator no_inline_task */
    longint numerator;
    numerator = (longint'(field) <<< 8) - (longint'(offset) <<< octave);
    return int'((numerator + (longint'(1) <<< (19 + octave))) >>> (20 + octave));
  endfunction

  task automatic classify(expect_t entry);
    int outcome;
    int relocated;
    int move;
    outcome   = int'(entry.outcome);
    relocated = int'(entry.fields[F_RELOCATED]);
    if (outcome <= OUT_EDGE && entry.cand.box[2][2][2] < 0) cov[COV_MINIMUM]++;
    case (outcome)
      OUT_ACCEPTED: cov[COV_ACCEPTED]++;
      OUT_CONTRAST: cov[COV_CONTRAST]++;
      OUT_EDGE: cov[COV_EDGE]++;
      OUT_SINGULAR: begin
        if (relocated != 0) cov[COV_SINGULAR_SECOND]++;
        else cov[COV_SINGULAR_FIRST]++;
      end
      default: begin
        if (relocated != 0 && entry.cand.level == 2) cov[COV_SECOND_MOVE]++;
      end
    endcase
    if (outcome <= OUT_EDGE && relocated != 0) begin
      move = fit_position(int'(entry.fields[F_X]), int'(entry.fields[F_OFFSET]),
                          int'(entry.cand.octave)) - int'(entry.cand.x);
      if (move > 0) cov[COV_MOVE_X_UP]++;
      if (move < 0) cov[COV_MOVE_X_DOWN]++;
      move = fit_position(int'(entry.fields[F_Y]), int'(entry.fields[F_OFFSET+1]),
                          int'(entry.cand.octave)) - int'(entry.cand.y);
      if (move > 0) cov[COV_MOVE_Y_UP]++;
      if (move < 0) cov[COV_MOVE_Y_DOWN]++;
      move = int'(entry.fields[F_LEVEL]) - int'(entry.cand.level);
      if (move > 0) cov[COV_MOVE_S_UP]++;
      if (move < 0) cov[COV_MOVE_S_DOWN]++;
    end
  endtask

  // DIRECTED CASES
  task automatic directed_zero_hessian();
    int outcome;
    logic [NUM_FIELDS-1:0][31:0] fields;
    box_t values;
    int value;
    value = (cov[COV_ZERO_HESSIAN] == 0) ? 0 : rand_range(DOG_MIN, DOG_MAX);
    for (int index = 0; index < BOX_SIZE; index++) values[index] = value;
    add(place(values, rand_range(1, 3)), outcome, fields);
    stimulus_check(outcome == OUT_SINGULAR, "zero Hessian");
    if (outcome == OUT_SINGULAR) cov[COV_ZERO_HESSIAN]++;
  endtask

  // K' = [[a, u, 0], [u, b, 0], [0, 0, 1]] at block exponent 3 with |det| = (|a|^3 >> 20) + delta.
  task automatic directed_near_singular(int delta);
    int outcome;
    logic [NUM_FIELDS-1:0][31:0] fields;
    longint a;
    longint b;
    longint u;
    longint limit;
    longint target;
    longint low;
    longint high;
    longint d0;
    longint corner[8];
    bit found;
    box_t values;
    found = 1'b0;
    for (int attempt = 0; attempt < 200 && !found; attempt++) begin
      a = -(16384 + longint'($urandom_range(16383)));
      limit = (-a * -a * -a) >>> 20;
      target = limit + delta;
      for (u = 0; u <= -a / 4 && !found; u++) begin
        if ((u * u - target) % a == 0) begin
          b = (u * u - target) / a;
          if (b > a && b < -a) begin
            corner = '{0, a, b, 1, a + b + 2 * u, a + b - 2 * u, a + 1, b + 1};
            low = corner[0];
            high = corner[0];
            foreach (corner[index]) begin
              if (corner[index] < low) low = corner[index];
              if (corner[index] > high) high = corner[index];
            end
            if (high - low <= longint'(DOG_MAX)) found = 1'b1;
          end
        end
      end
      if (found) u--;
    end
    stimulus_check(found, $sformatf("near-singular Hessian with delta %0d", delta));
    if (!found) return;
    d0 = -(low + high) / 2;
    values = uniform(-1000, 1000);
    for (int l = 1; l <= 3; l++) begin
      for (int r = 1; r <= 3; r++) begin
        for (int c = 1; c <= 3; c++) begin
          longint x;
          longint y;
          longint s;
          x = c - 2;
          y = r - 2;
          s = l - 2;
          values[index_of(l, r, c)] = int'(d0 + a * x * x + b * y * y + s * s + 2 * u * x * y);
        end
      end
    end
    add(place(values, 2), outcome, fields);
    if (delta <= 0) begin
      stimulus_check(outcome == OUT_SINGULAR && fields[F_RELOCATED] == 0, $sformatf(
                     "singular first fit at delta %0d", delta));
      if (outcome == OUT_SINGULAR) cov[delta==0?COV_NEAR_SINGULAR_AT : COV_NEAR_SINGULAR_BELOW]++;
    end else begin
      stimulus_check(!(outcome == OUT_SINGULAR && fields[F_RELOCATED] == 0),
                     "regular first fit above the limit");
      if (!(outcome == OUT_SINGULAR && fields[F_RELOCATED] == 0)) cov[COV_NEAR_SINGULAR_ABOVE]++;
    end
  endtask

  // Symmetric peaks give o = 0, so resp = 64 D exactly.
  task automatic directed_contrast();
    int outcome;
    logic [NUM_FIELDS-1:0][31:0] fields;
    int limit;
    int sign;
    int a;
    limit = int'(contrast);
    sign = $urandom_range(1) ? 1 : -1;
    a = rand_range(1, 40);
    add(place(
        quadratic(
            sign * limit,
            -sign * a,
            -sign * (a + rand_range(
                0, 3
            )),
            -sign * rand_range(
                1, 40
            ),
            0,
            0,
            0,
            0,
            0,
            0
        ),
        rand_range(
            1, 3)
        ), outcome, fields);
    stimulus_check(outcome != OUT_CONTRAST, "contrast at the limit passes");
    if (outcome != OUT_CONTRAST) cov[COV_CONTRAST_AT]++;
    if (limit == 0) return;
    add(place(
        quadratic(
            sign * (limit - 1), -sign * a, -sign * a, -sign * rand_range(1, 40), 0, 0, 0, 0, 0, 0
        ),
        rand_range(
            1, 3)
        ), outcome, fields);
    stimulus_check(outcome == OUT_CONTRAST, "contrast one below the limit fails");
    if (outcome == OUT_CONTRAST) cov[COV_CONTRAST_BELOW]++;
  endtask

  // A random fit moved by a constant so that resp lands just above or just below 64 T_c.
  task automatic directed_contrast_shift();
    int outcome;
    logic [NUM_FIELDS-1:0][31:0] fields;
    cand_t item;
    box_t values;
    int resp;
    int shift;
    int side;
    bit fits;
    for (int attempt = 0; attempt < 20; attempt++) begin
      item = random_cand();
      outcome = model(item, 0, int'(edge_ratio), fields);
      if (outcome == OUT_ACCEPTED || outcome == OUT_EDGE) begin
        resp = int'(fields[F_RESP]);
        side = $urandom_range(1);
        if (resp >= 0) shift = int'(contrast) - (resp >>> 6) - side;
        else shift = -int'(contrast) - (resp >>> 6) - 1 + 2 * side;
        fits = 1'b1;
        for (int l = 0; l < BOX; l++) begin
          for (int r = 0; r < BOX; r++) begin
            for (int c = 0; c < BOX; c++) begin
              values[index_of(l, r, c)] = int'(item.box[l][r][c]) + shift;
              if (values[index_of(l, r, c)] > DOG_MAX || values[index_of(l, r, c)] < DOG_MIN)
                fits = 1'b0;
            end
          end
        end
        if (fits) begin
          add(make_cand(values, int'(item.x), int'(item.y), int'(item.level), int'(item.octave)),
              outcome, fields);
          stimulus_check(
              (outcome == OUT_CONTRAST) == (side == 1 && contrast != 0), $sformatf(
              "shifted response %0d against %0d", int'(fields[F_RESP]), 64 * int'(contrast)));
          return;
        end
      end
    end
  endtask

  // Spatial curvatures 16 t and E t meet the edge limit exactly.
  task automatic directed_edge();
    int outcome;
    logic [NUM_FIELDS-1:0][31:0] fields;
    int sign;
    int peak_value;
    int t;
    int ratio;
    ratio = int'(edge_ratio);
    if (ratio == 0 || ratio == 16) return;
    sign = $urandom_range(1) ? 1 : -1;
    t = rand_range(1, 8);
    peak_value = sign * ((int'(contrast) + 100 > DOG_MAX) ? DOG_MAX : int'(contrast) + 100);
    add(place(
        quadratic(
            peak_value, -sign * 16 * t, -sign * ratio * t, -sign * 16 * t, 0, 0, 0, 0, 0, 0
        ),
        rand_range(
            1, 3)
        ), outcome, fields);
    stimulus_check(outcome == OUT_EDGE, "edge ratio at the limit fails");
    if (outcome == OUT_EDGE) cov[COV_EDGE_AT]++;
    add(place(
        quadratic(
            peak_value,
            -sign * 16 * t,
            -sign * (ratio * t + (ratio > 16 ? -1 : 1)),
            -sign * 16 * t,
            0,
            0,
            0,
            0,
            0,
            0
        ),
        rand_range(
            1, 3)
        ), outcome, fields);
    stimulus_check(outcome == OUT_ACCEPTED, "edge ratio just inside the limit passes");
    if (outcome == OUT_ACCEPTED) cov[COV_EDGE_INSIDE]++;
  endtask

  // A clean peak 0.8 samples away along one axis, so the first fit moves and the second settles.
  task automatic directed_move(int axis, int direction, int level);
    int outcome;
    logic [NUM_FIELDS-1:0][31:0] fields;
    real offset[3];
    real amplitude;
    cand_t item;
    offset = '{0.0, 0.0, 0.0};
    offset[axis] = 0.8 * real'(direction);
    amplitude = ($urandom_range(1) ? 1.0 : -1.0) * rand_real(real'(contrast) + 2000.0, 60000.0);
    if (amplitude > 65000.0) amplitude = 65000.0;
    if (amplitude < -65000.0) amplitude = -65000.0;
    item = place(peak(amplitude, 1500.0, 1500.0, 1500.0, offset[0], offset[1], offset[2], 0.0, 0.0),
                 level);
    add(item, outcome, fields);
    if (axis == 2 && (level + direction < 1 || level + direction > 3)) begin
      stimulus_check(outcome == OUT_UNSTABLE && fields[F_RELOCATED] == 1,
                     "level move out of range");
      if (outcome == OUT_UNSTABLE && fields[F_RELOCATED] == 1)
        cov[direction<0?COV_RANGE_LOW : COV_RANGE_HIGH]++;
    end else begin
      stimulus_check(outcome <= OUT_EDGE && fields[F_RELOCATED] == 1, "relocated fit settles");
    end
  endtask

  // D = d0 + a (x^2 - x) puts the peak exactly half a sample away, which must not move.
  task automatic directed_half(int axis, int direction);
    int outcome;
    logic [NUM_FIELDS-1:0][31:0] fields;
    longint curve[3];
    longint slope[3];
    for (int attempt = 0; attempt < 50; attempt++) begin
      curve = '{
          -longint'(rand_range(1, 3000)),
          -longint'(rand_range(1, 3000)),
          -longint'(rand_range(1, 3000))
      };
      slope = '{0, 0, 0};
      slope[axis] = -direction * curve[axis];
      add(place(
          quadratic(30000, curve[0], curve[1], curve[2], 0, 0, 0, slope[0], slope[1], slope[2]), 2),
          outcome, fields);
      if (outcome != OUT_SINGULAR && fields[F_RELOCATED] == 0 &&
          int'(fields[F_OFFSET+axis]) == direction * int'(MOVE_LIMIT)) begin
        cov[direction>0?COV_HALF_UP : COV_HALF_DOWN]++;
        return;
      end
    end
    stimulus_check(1'b0, "offset of exactly one half");
  endtask

  // The 3 x 3 x 3 cube around a neighbour is flat, so a second fit there has K = 0.
  task automatic directed_flat_second();
    int outcome;
    logic [NUM_FIELDS-1:0][31:0] fields;
    box_t values;
    int move[3];
    int level;
    int value;
    int spread;
    for (int attempt = 0; attempt < 400; attempt++) begin
      level = 2;
      do begin
        move = '{rand_range(-1, 1), rand_range(-1, 1), rand_range(-1, 1)};
      end while (move[0] == 0 && move[1] == 0 && move[2] == 0);
      value  = rand_range(-20000, 20000);
      spread = rand_range(10, 5000);
      values = uniform(value - spread, value + spread);
      for (int l = 1 + move[2]; l <= 3 + move[2]; l++)
      for (int r = 1 + move[1]; r <= 3 + move[1]; r++)
      for (int c = 1 + move[0]; c <= 3 + move[0]; c++) values[index_of(l, r, c)] = value;
      if (model(
              place(values, level), int'(contrast), int'(edge_ratio), fields
          ) == OUT_SINGULAR && fields[F_RELOCATED] == 1) begin
        add(place(values, level), outcome, fields);
        return;
      end
    end
    stimulus_check(1'b0, "singular second fit");
  endtask

  task automatic build_phase(int total);
    for (int index = 0; index < total; index++) begin
      case ($urandom_range(
          19
      ))
        0: directed_zero_hessian();
        1: directed_near_singular(rand_range(-1, 1));
        2: directed_contrast();
        3: directed_contrast_shift();
        4: directed_edge();
        5: directed_move(rand_range(0, 2), $urandom_range(1) ? 1 : -1, rand_range(1, 3));
        6: if ($urandom_range(3) == 0) directed_flat_second();
        7: directed_half(rand_range(0, 2), $urandom_range(1) ? 1 : -1);
        default: add_only(random_cand());
      endcase
    end

    // Every directed kind at least once a phase.
    directed_zero_hessian();
    for (int delta = -1; delta <= 1; delta++) directed_near_singular(delta);
    directed_contrast();
    directed_contrast_shift();
    directed_edge();
    for (int axis = 0; axis < 3; axis++) begin
      directed_move(axis, 1, 2);
      directed_move(axis, -1, 2);
    end
    directed_move(2, -1, 1);
    directed_move(2, 1, 3);
    directed_flat_second();
    directed_half(rand_range(0, 2), 1);
    directed_half(rand_range(0, 2), -1);
  endtask

  // Every candidate moves within the level range, so second fits are decided back to back.
  task automatic build_moves(int total);
    for (int index = 0; index < total; index++) begin
      directed_move(rand_range(0, 2), $urandom_range(1) ? 1 : -1, 2);
    end
  endtask

  // DRIVER
  task automatic drive_phase(int max_clocks);
    expect_t entry;
    int clocks;
    clocks = 0;
    while (pending.size() != 0 && clocks < max_clocks) begin
      @(negedge clk);
      clocks++;
      if (!cand_valid || cand_ready_seen) begin
        if ($urandom_range(99) < gap_percent) begin
          cand_valid = 1'b0;
        end else begin
          entry = pending.pop_front();
          cand_valid = 1'b1;
          cand = entry.cand;
          scoreboard.push_back(entry);
        end
      end
    end
    if (clocks >= max_clocks) return;
    do @(negedge clk); while (cand_valid && !cand_ready_seen);
    cand_valid = 1'b0;
  endtask

  // The handshake is sampled on the rising edge and read by the driver after it. A
  // candidate passes in the clock after a ready, as the candidate queue registers it.
  assign cand_take = cand_valid && cand_ready_prev;

  always @(posedge clk) begin
    cand_ready_prev <= rst_n && !flush && cand_ready;
    cand_ready_seen <= cand_take;
    if (rst_n && cand_take) begin
      accepts++;
      accept_cycles.push_back(cycle);
    end
    if (rst_n && cand_valid && !cand_take) held_clocks++;
  end

  always @(negedge clk) begin
    res_ready <= ($urandom_range(99) >= stall_percent);
  end

  // MONITOR
  function automatic int check_result(refine_res_t actual, expect_t entry);
    /* verilator no_inline_task */
    int errors;
    int outcome;
    int octave;
    keypoint_t kp;
    kp = actual.kp;
    outcome = int'(entry.outcome);
    octave = int'(entry.cand.octave);
    errors = 0;
    if (int'(actual.outcome) != outcome) errors++;
    if (kp.relocated != entry.fields[F_RELOCATED][0]) errors++;
    if (kp.minimum != entry.cand.box[2][2][2][DOG_W-1]) errors++;
    if (kp.octave != entry.cand.octave || actual.level_det != entry.cand.level) errors++;
    if (kp.x_det != entry.cand.x || kp.y_det != entry.cand.y) errors++;
    if (outcome <= OUT_EDGE) begin
      if ({8'd0, kp.x} != entry.fields[F_X] || {8'd0, kp.y} != entry.fields[F_Y]) errors++;
      if ({16'd0, kp.scale} != entry.fields[F_SCALE]) errors++;
      if (int'($signed(kp.response)) != int'(entry.fields[F_RESP])) errors++;
      if (int'(kp.level) != int'(entry.fields[F_LEVEL])) errors++;
      if (int'(kp.offset_x) != int'(entry.fields[F_OFFSET])) errors++;
      if (int'(kp.offset_y) != int'(entry.fields[F_OFFSET+1])) errors++;
      if (int'(kp.offset_s) != int'(entry.fields[F_OFFSET+2])) errors++;
      if (int'(kp.x_fin) != fit_position(
              int'(entry.fields[F_X]), int'(entry.fields[F_OFFSET]), octave
          ))
        errors++;
      if (int'(kp.y_fin) != fit_position(
              int'(entry.fields[F_Y]), int'(entry.fields[F_OFFSET+1]), octave
          ))
        errors++;
    end
    return errors;
  endfunction

  always @(posedge clk) begin
    expect_t entry;
    longint unsigned latency;
    if (rst_n && res_valid && res_ready) begin
      last_progress <= cycle;
      if (scoreboard.size() == 0) begin
        failed++;
        $display("FAIL result without a candidate: outcome %0d", res.outcome);
      end else begin
        entry = scoreboard.pop_front();
        if (accept_cycles.size() != 0) begin
          latency = cycle - accept_cycles.pop_front();
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
        if (check_result(res, entry) == 0) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 20) begin
            $display("FAIL candidate x %0d y %0d level %0d octave %0d", entry.cand.x, entry.cand.y,
                     entry.cand.level, entry.cand.octave);
            $display(
                "  got outcome %0d relocated %0d x %0d y %0d scale %0d resp %0d level %0d offsets %0d %0d %0d",
                res.outcome, res.kp.relocated, res.kp.x, res.kp.y, res.kp.scale,
                $signed(res.kp.response), res.kp.level, res.kp.offset_x, res.kp.offset_y,
                res.kp.offset_s);
            $display(
                "  expected outcome %0d relocated %0d x %0d y %0d scale %0d resp %0d level %0d offsets %0d %0d %0d",
                entry.outcome, entry.fields[F_RELOCATED], entry.fields[F_X], entry.fields[F_Y],
                entry.fields[F_SCALE], int'(entry.fields[F_RESP]), entry.fields[F_LEVEL],
                int'(entry.fields[F_OFFSET]), int'(entry.fields[F_OFFSET+1]),
                int'(entry.fields[F_OFFSET+2]));
          end
        end
      end
    end
  end

  // WATCHDOG
  // A run that stops making progress with work outstanding ends as a failure.
  always @(posedge clk) begin
    if (rst_n && cand_take) last_progress <= cycle;
    if (rst_n && (cand_valid || scoreboard.size() != 0) && cycle - last_progress > WATCHDOG_CLOCKS) begin
      failed++;
      $display("FAIL no progress for %0d clocks with %0d results outstanding", WATCHDOG_CLOCKS,
               scoreboard.size());
      report();
    end
  end

  task automatic report();
    if (scoreboard.size() != 0) begin
      failed += scoreboard.size();
      $display("FAIL %0d candidates without a result", scoreboard.size());
    end
    for (int index = 0; index < NUM_COV; index++) begin
      cov_e bin;
      bin = cov_e'(index);
      $display("cover %s %0d", bin.name(), cov[index]);
      if (cov[index] == 0) begin
        failed++;
        $display("FAIL cover point %s never reached", bin.name());
      end
    end
    failed += stimulus_errors;
    $display("tb_skr_refine: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $error("tb_skr_refine: FAILED");
    $finish;
  endtask

  // PHASES
  task automatic run_phase(int contrast_value, int edge_value, int gaps, int stalls, int total,
                           bit moves_only = 1'b0);
    int drain;
    longint unsigned start_cycle;
    longint unsigned start_accepts;
    longint unsigned start_held;
    int relocated;
    contrast = 16'(contrast_value);
    edge_ratio = 8'(edge_value);
    gap_percent = gaps;
    stall_percent = stalls;
    if (moves_only) build_moves(total);
    else build_phase(total);
    relocated = 0;
    foreach (pending[index]) if (pending[index].fields[F_RELOCATED] != 0) relocated++;
    start_cycle = cycle;
    start_accepts = accepts;
    start_held = held_clocks;
    drive_phase(MAX_CLOCKS);
    drain = 0;
    while ((scoreboard.size() != 0 || !idle) && drain < DRAIN_LIMIT) begin
      @(posedge clk);
      drain++;
    end
    $display(
        "phase T_c %0d E %0d gaps %0d%% stalls %0d%%: %0d candidates, %0d clocks, %0d held clocks, %0d relocated",
        contrast_value, edge_value, gaps, stalls, accepts - start_accepts, cycle - start_cycle,
        held_clocks - start_held, relocated);

    // Without gaps or stalls, only second fits may hold a candidate back.
    if (gaps == 0 && stalls == 0 && held_clocks - start_held > longint'(relocated)) begin
      failed++;
      $display("FAIL %0d held clocks for %0d relocations", held_clocks - start_held, relocated);
    end

    // Every second fit decided before the last acceptance holds the input for one clock,
    // and at most one per slot is decided after it.
    if (moves_only && held_clocks - start_held + NUM_SLOTS < longint'(relocated)) begin
      failed++;
      $display("FAIL %0d held clocks for %0d back-to-back relocations", held_clocks - start_held,
               relocated);
    end
    repeat (3) @(posedge clk);
  endtask

  // FLUSH UNDER TRAFFIC
  // Everything inside is dropped in one clock, with a candidate at the input and results
  // waiting, and the next candidates must give the model's results.
  task automatic flush_phase();
    int drain;
    int passed_before;
    int dropped;
    contrast = 16'd655;
    edge_ratio = 8'd160;
    gap_percent = 10;
    stall_percent = 50;
    build_phase(200);
    drive_phase(rand_range(20, 150));
    dropped = scoreboard.size();
    if (idle || dropped == 0) begin
      failed++;
      $display("FAIL refiner empty when the flush was given");
    end
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    cand_valid = 1'b0;
    pending.delete();
    scoreboard.delete();
    accept_cycles.delete();
    passed_before = passed;
    if (!idle || res_valid || !cand_ready) begin
      failed++;
      $display("FAIL refiner not empty in the clock after the flush");
    end
    build_phase(100);
    drive_phase(MAX_CLOCKS);
    drain = 0;
    while ((scoreboard.size() != 0 || !idle) && drain < DRAIN_LIMIT) begin
      @(posedge clk);
      drain++;
    end
    $display("flush under traffic: %0d candidates inside dropped, %0d results after the flush",
             dropped, passed - passed_before);
  endtask

  // RESET UNDER TRAFFIC
  // Everything inside is dropped, and a candidate waits at the input in the first clock after reset.
  task automatic reset_phase();
    int drain;
    int passed_before;
    expect_t entry;
    contrast = 16'd655;
    edge_ratio = 8'd160;
    gap_percent = 10;
    stall_percent = 50;
    build_phase(200);
    drive_phase(rand_range(20, 150));
    @(negedge clk);
    rst_n = 1'b0;
    cand_valid = 1'b0;
    repeat (2) @(negedge clk);
    pending.delete();
    scoreboard.delete();
    accept_cycles.delete();
    passed_before = passed;
    if (!idle || res_valid) begin
      failed++;
      $display("FAIL refiner not empty in reset");
    end
    build_phase(100);
    entry = pending.pop_front();
    cand = entry.cand;
    cand_valid = 1'b1;
    scoreboard.push_back(entry);
    rst_n = 1'b1;
    @(negedge clk);
    if (!cand_ready_prev || cand_ready_seen) begin
      failed++;
      $display("FAIL no ready in the first clock after reset");
    end
    @(negedge clk);
    if (!cand_ready_seen) begin
      failed++;
      $display("FAIL candidate refused in the second clock after reset");
    end
    cand_valid = 1'b0;
    drive_phase(MAX_CLOCKS);
    drain = 0;
    while ((scoreboard.size() != 0 || !idle) && drain < DRAIN_LIMIT) begin
      @(posedge clk);
      drain++;
    end
    $display("reset under traffic: %0d results after reset", passed - passed_before);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 6000;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    stimulus_errors = 0;
    cycle = 0;
    last_progress = 0;
    latency_min = '1;
    latency_max = 0;
    accepts = 0;
    held_clocks = 0;
    foreach (cov[index]) cov[index] = 0;
    cand_valid = 1'b0;
    cand = '0;
    contrast = '0;
    edge_ratio = '0;
    gap_percent = 0;
    stall_percent = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      run_phase(PHASE_CONTRAST[phase], PHASE_EDGE[phase], PHASE_GAPS[phase], PHASE_STALLS[phase],
                count / NUM_PHASES);
    end
    run_phase(655, 160, 0, 0, 4 * NUM_SLOTS, 1'b1);
    flush_phase();
    reset_phase();
    $display("latency from acceptance to result: %0d to %0d clocks", latency_min, latency_max);
    report();
  end

endmodule
