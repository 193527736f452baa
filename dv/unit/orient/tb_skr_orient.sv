// Orientation unit against the C model, with a behavioural window memory over the model's scale images.
module tb_skr_orient;

  import skr_pkg::*;
  import skr_kp_tables_pkg::ORI_SPACING;
  import skr_kp_tables_pkg::ORI_WEIGHT;
  import skr_unit_pkg::*;

  localparam int POINTS = 11;
  localparam int BINS = 36;
  localparam int HALF = 1 << 19;  // one half in Q.20
  localparam int REQUESTS = 36;
  localparam int WATCHDOG_CLOCKS = 4000;
  localparam int SPLIT_STEP = 1 << 12;  // 1/256 pixel in Q.20
  localparam int SPLIT_OFFSET_S = 442_368;  // scale 11648, spacing index 91

  // EXPECTED EVENTS
  typedef struct {
    bit        drop;
    keypoint_t kp;
    int        angle;
    int        peak;
  } event_t;

  // Histogram classes found by the testbench's own histogram.
  typedef struct {
    int peaks;
    bit plateau;
    bit boundary;     // a local peak at exactly 80 percent of the largest bin
    bit flat;
    int votes;        // cells with a nonzero vote
    int split_votes;  // of those, votes exactly between two bin centres
  } shape_t;

  typedef struct {
    longint   due;
    win_rsp_t rsp;
  } pending_t;

  // SIGNALS
  logic        clk;
  logic        rst_n;
  logic        flush;
  dim_t        frame_w;
  dim_t        frame_h;
  logic        kp_valid;
  logic        kp_ready;
  keypoint_t   kp;
  stored_row_t first_row;
  logic        win_valid;
  logic        win_ready;
  win_req_t    win_req;
  logic        rsp_valid;
  win_rsp_t    rsp;
  logic        job_valid;
  logic        job_ready;
  ori_job_t    job;
  logic        drop_no_peak;
  logic        idle;

  skr_orient u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (flush),
      .i_frame_w     (frame_w),
      .i_frame_h     (frame_h),
      .i_kp_valid    (kp_valid),
      .o_kp_ready    (kp_ready),
      .i_kp          (kp),
      .i_first_row   (first_row),
      .o_win_valid   (win_valid),
      .i_win_ready   (win_ready),
      .o_win_req     (win_req),
      .i_rsp_valid   (rsp_valid),
      .i_rsp         (rsp),
      .o_job_valid   (job_valid),
      .i_job_ready   (job_ready),
      .o_job         (job),
      .o_drop_no_peak(drop_no_peak),
      .o_idle        (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STATE
  string         cases_dir = "dv/tests/cases";
  int            seed = 1;
  int            count = 40;
  int            tries = 300;
  skr_unit_tally tally = new("tb_skr_orient", -1);
  int            width = 0;
  int            height = 0;
  longint        cycle = 0;
  longint        last_progress = 0;

  // Traffic settings of the running phase, in percent
  int            gap_percent = 30;
  int            stall_percent = 25;
  int            job_stall_percent = 30;
  int            latency_min = 1;
  int            latency_max = 12;

  keypoint_t     stimulus                         [$];
  event_t        expected                         [$];
  pending_t      responses                        [$];
  longint        last_due = 0;
  bit            presenting = 0;
  longint        fires = 0;
  longint        start_cycles                     [$];
  longint        responses_sent = 0;
  longint        last_response_cycles             [$];  // last response of each keypoint
  longint        latency_min_seen = 0;
  longint        latency_max_seen = 0;

  // Coverage of the special cases, counted over the run
  int            drops_seen = 0;
  int            plateau_keypoints = 0;
  int            border_keypoints = 0;
  int            boundary_keypoints = 0;
  int            multi_peak_keypoints = 0;
  int            most_peaks = 0;
  int            credit_limit_clocks = 0;
  int            queue_full_clocks = 0;

  // Flush requested by the test and carried out by the driver
  bit        cut_request = 0;
  bit        cut_done = 0;
  bit        cut_busy = 0;  // the unit was busy at the flush

  function automatic void fail(string message);
    tally.fail(message);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // LATTICE SAMPLES FROM THE SPECIFICATION
  function automatic int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int gauss(int level, int x, int y);
    int value = skr_model_gauss(0, level, x, y);
    if (value < 0) fail($sformatf("no scale image sample at (%0d, %0d) level %0d", x, y, level));
    return value;
  endfunction

  function automatic longint sample (int level, longint px, longint py);
    longint qx = (px + 128) >>> 8;
    longint qy = (py + 128) >>> 8;
    int ix = int'(qx >>> 8);
    int iy = int'(qy >>> 8);
    longint fx = qx & 255;
    longint fy = qy & 255;
    int x0 = clamp(ix, 0, width - 1);
    int x1 = clamp(ix + 1, 0, width - 1);
    int y0 = clamp(iy, 0, height - 1);
    int y1 = clamp(iy + 1, 0, height - 1);
    longint top = (256 - fx) * gauss(level, x0, y0) + fx * gauss(level, x1, y0);
    longint bottom = (256 - fx) * gauss(level, x0, y1) + fx * gauss(level, x1, y1);
    return ((256 - fy) * top + fy * bottom + (1 << 13)) >>> 14;
  endfunction

  function automatic win_rsp_t serve(win_req_t request);
    win_rsp_t result;
    for (int point = 0; point < WIN_POINTS; point++) begin
      result[point] = sample_t
          '(sample (int'(request.level), longint'(request.px[point]), longint'(request.py[point])));
    end
    return result;
  endfunction

  // Independent histogram, used to classify keypoints and to cross-check the model.
  function automatic shape_t shape_of(keypoint_t point);
    longint centre_x = (longint'(point.x_fin) <<< 16) + (longint'(point.offset_x) >>> 4);
    longint centre_y = (longint'(point.y_fin) <<< 16) + (longint'(point.offset_y) >>> 4);
    longint step = longint'(ORI_SPACING[(int'(point.scale)+64)>>7]);
    longint lattice[POINTS][POINTS];
    longint hist[BINS];
    longint smooth[BINS];
    longint top = 0;
    shape_t result = '{peaks: 0, plateau: 0, boundary: 0, flat: 1, votes: 0, split_votes: 0};
    for (int j = 0; j < POINTS; j++) begin
      for (int i = 0; i < POINTS; i++) begin
        lattice[j][i] =
            sample (int'(point.level), centre_x + (i - 5) * step, centre_y + (j - 5) * step);
      end
    end
    for (int bin = 0; bin < BINS; bin++) hist[bin] = 0;
    for (int b = 0; b < POINTS - 1; b++) begin
      for (int a = 0; a < POINTS - 1; a++) begin
        int quarter_u = a >= 5 ? a - 5 : 4 - a;
        int quarter_v = b >= 5 ? b - 5 : 4 - b;
        longint weight = longint'(ORI_WEIGHT[5*quarter_v+quarter_u]);
        int du = int'(lattice[b][a+1] + lattice[b+1][a+1] - lattice[b][a] - lattice[b+1][a]);
        int dv = int'(lattice[b+1][a] + lattice[b+1][a+1] - lattice[b][a] - lattice[b][a+1]);
        int magnitude;
        int angle;
        longint vote;
        longint position;
        longint upper;
        skr_model_cordic_vector(du, dv, magnitude, angle);
        vote = (longint'(magnitude) * weight) >>> 16;
        position = longint'(angle) * BINS;
        upper = (vote * (position & 'hFFFF)) >>> 16;
        if (vote != 0) result.votes++;
        if (vote != 0 && (position & 'hFFFF) == 'h8000) result.split_votes++;
        hist[position>>>16] += vote - upper;
        hist[((position>>>16)+1)%BINS] += upper;
      end
    end
    for (int k = 0; k < BINS; k++) begin
      smooth[k] = hist[(k+BINS-1)%BINS] + 2 * hist[k] + hist[(k+1)%BINS];
      if (smooth[k] > top) top = smooth[k];
    end
    for (int k = 0; k < BINS; k++) begin
      if (smooth[k] != smooth[0]) result.flat = 0;
      if (smooth[k] > smooth[(k+BINS-1)%BINS] && smooth[k] >= smooth[(k+1)%BINS] &&
          5 * smooth[k] == 4 * top) begin
        result.boundary = 1;
      end
      if (smooth[k] > smooth[(k+BINS-1)%BINS] && smooth[k] >= smooth[(k+1)%BINS] &&
          5 * smooth[k] >= 4 * top) begin
        result.peaks++;
        if (smooth[k] == smooth[(k+1)%BINS]) result.plateau = 1;
      end
    end
    return result;
  endfunction

  // KEYPOINTS
  function automatic keypoint_t make_keypoint(int x, int y);
    keypoint_t point;
    int offset_x = rand_range(-HALF, HALF);
    int offset_y = rand_range(-HALF, HALF);
    int offset_s = rand_range(-HALF, HALF);
    int level = rand_range(1, 3);
    point.octave    = 2'd0;
    point.level     = 2'(level);
    point.x_det     = dim_t'(clamp(x + rand_range(-1, 1), 0, width - 1));
    point.y_det     = dim_t'(clamp(y + rand_range(-1, 1), 0, height - 1));
    point.x_fin     = dim_t'(x);
    point.y_fin     = dim_t'(y);
    point.offset_x  = offset_t'(offset_x);
    point.offset_y  = offset_t'(offset_y);
    point.offset_s  = offset_t'(offset_s);
    point.x         = 24'(((longint'(x) <<< 20) + offset_x + 128) >>> 8);
    point.y         = 24'(((longint'(y) <<< 20) + offset_y + 128) >>> 8);
    point.scale     = 16'(((longint'(level) <<< 20) + offset_s + 64) >>> 7);
    point.response  = 24'($urandom);
    point.minimum   = 1'($urandom);
    point.relocated = 1'($urandom);
    return point;
  endfunction

  // A level-1 keypoint at spacing index 91, where d_ori is two pixels to
  // within 2/65536. Offsets in whole 1/256 pixels then give every lattice
  // point the same bilinear fractions.
  function automatic keypoint_t make_split_keypoint(int x, int y, int step_x, int step_y);
    keypoint_t point = make_keypoint(x, y);
    int offset_x = step_x * SPLIT_STEP;
    int offset_y = step_y * SPLIT_STEP;
    point.level    = 2'd1;
    point.offset_x = offset_t'(offset_x);
    point.offset_y = offset_t'(offset_y);
    point.offset_s = offset_t'(SPLIT_OFFSET_S);
    point.x        = 24'(((longint'(x) <<< 20) + offset_x + 128) >>> 8);
    point.y        = 24'(((longint'(y) <<< 20) + offset_y + 128) >>> 8);
    point.scale    = 16'(((longint'(1) <<< 20) + SPLIT_OFFSET_S + 64) >>> 7);
    return point;
  endfunction

  // Queues a keypoint and the events that the model predicts for it.
  function automatic void add_keypoint(keypoint_t point);
    int angles[36];
    int peaks;
    shape_t shape;
    peaks = skr_model_orientation(
        0,
        int'(point.x_fin),
        int'(point.y_fin),
        int'(point.level),
        int'(point.offset_x),
        int'(point.offset_y),
        int'(point.offset_s),
        angles
    );
    if (peaks < 0) begin
      fail($sformatf("model refused keypoint (%0d, %0d)", point.x_fin, point.y_fin));
      return;
    end
    shape = shape_of(point);
    if (shape.peaks != peaks) begin
      fail($sformatf(
           "model gives %0d peaks and the testbench histogram %0d at (%0d, %0d)",
           peaks,
           shape.peaks,
           point.x_fin,
           point.y_fin
           ));
    end
    if (shape.plateau) plateau_keypoints++;
    if (shape.boundary) boundary_keypoints++;
    if (peaks > 1) multi_peak_keypoints++;
    if (peaks > most_peaks) most_peaks = peaks;
    stimulus.push_back(point);
    if (peaks == 0) begin
      expected.push_back('{drop: 1, kp: point, angle: 0, peak: 0});
    end
    for (int peak = 0; peak < peaks; peak++) begin
      expected.push_back('{drop: 0, kp: point, angle: angles[peak], peak: peak});
    end
  endfunction

  // Random positions, the frame border and a search for plateau peaks.
  function automatic void build_keypoints(int number, int search);
    int found = 0;
    for (int index = 0; index < number; index++) begin
      add_keypoint(make_keypoint(rand_range(0, width - 1), rand_range(0, height - 1)));
    end
    for (int corner = 0; corner < 4; corner++) begin
      add_keypoint(make_keypoint(corner % 2 ? width - 1 : 0, corner / 2 ? height - 1 : 0));
      border_keypoints++;
    end
    for (int index = 0; index < 4; index++) begin
      add_keypoint(make_keypoint(rand_range(0, 2), rand_range(0, height - 1)));
      add_keypoint(make_keypoint(width - 1 - rand_range(0, 2), rand_range(0, height - 1)));
      add_keypoint(make_keypoint(rand_range(0, width - 1), rand_range(0, 2)));
      add_keypoint(make_keypoint(rand_range(0, width - 1), height - 1 - rand_range(0, 2)));
      border_keypoints += 4;
    end
    for (int attempt = 0; attempt < search && found < 4; attempt++) begin
      keypoint_t point = make_keypoint(rand_range(0, width - 1), rand_range(0, height - 1));
      shape_t shape = shape_of(point);
      if (shape.plateau || shape.boundary) begin
        add_keypoint(point);
        found++;
      end
    end
  endfunction

  // SCENES
  task automatic load_scene(string name);
    scene_cfg_t cfg;
    string error;
    cfg = '{
        cases_dir: cases_dir,
        scene: name,
        settings: "one_octave",
        octaves: 1,
        stripe_w: 64,
        crop_w: 0,
        crop_h: 0,
        desc_en: 0,
        budget_en: 0
    };
    error = model_scene(cfg, width, height);
    if (error != "") fail(error);
    frame_w   = dim_t'(width);
    frame_h   = dim_t'(height);
    first_row = stored_row_t'(rand_range(0, 2047) * 32);
  endtask

  // Runs every queued keypoint through the unit and waits for its events.
  task automatic drain(string name);
    last_progress = cycle;
    while ((stimulus.size() != 0 || expected.size() != 0 || responses.size() != 0 || presenting ||
            !idle) && tally.failed == 0) begin
      @(negedge clk);
      if (cycle - last_progress > WATCHDOG_CLOCKS) begin
        fail($sformatf(
             "%s: no progress for %0d clocks, %0d events outstanding",
             name,
             WATCHDOG_CLOCKS,
             expected.size()
             ));
        break;
      end
    end
  endtask

  // FLUSH
  // The flush is given for one clock in which the driver goes on as usual, so a
  // keypoint, a read and a response may be presented to it and dropped. Jobs and
  // drops of that clock still count. In the next clock the unit must be empty, and
  // every keypoint, read and response of the cut run is forgotten, as the window
  // memory is flushed too.
  task automatic after_flush();
    flush = 1'b0;
    if (!idle || job_valid || win_valid || drop_no_peak || !kp_ready)
      fail("unit not empty in the clock after the flush");
    stimulus.delete();
    expected.delete();
    responses.delete();
    last_response_cycles.delete();
    presenting = 0;
    responses_sent = 0;
    fires = 0;
    last_due = cycle;
    cut_done = 1;
  endtask

  // DRIVERS AND CHECKS
  // Inputs change at the falling edge, and the handshakes that the next rising edge
  // completes are counted here too, because no output depends on an input in the same clock.
  always @(negedge clk) begin
    cycle++;
    if (flush) after_flush();
    else if (cut_request) begin
      cut_request = 0;
      cut_busy = !idle;
      flush = 1'b1;
    end
    if (rst_n) begin

      // Responses in order, one a clock
      if (responses.size() != 0 && responses[0].due <= cycle) begin
        automatic pending_t head = responses.pop_front();
        rsp_valid = 1'b1;
        rsp = head.rsp;
        if (responses_sent % REQUESTS == REQUESTS - 1) last_response_cycles.push_back(cycle);
        responses_sent++;
        last_progress = cycle;
      end else begin
        rsp_valid = 1'b0;
        rsp = 'x;
      end

      // Keypoints
      if (!presenting && stimulus.size() != 0 && rand_range(1, 100) > gap_percent) begin
        kp = stimulus.pop_front();
        presenting = 1;
      end
      kp_valid = presenting;
      if (!presenting) kp = 'x;
      if (presenting && kp_ready) begin
        presenting = 0;
        last_progress = cycle;
      end

      // Window reads
      win_ready = rand_range(1, 100) > stall_percent;
      if (win_valid && win_ready) begin
        automatic longint due = cycle + rand_range(latency_min, latency_max);
        if (win_req.first_row != first_row) begin
          fail($sformatf("read of stripe base %0d, expected %0d", win_req.first_row, first_row));
        end
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        responses.push_back('{due: due, rsp: serve(win_req)});
        if (fires % REQUESTS == 0) start_cycles.push_back(cycle);
        fires++;
      end

      // Back-pressure reached inside the unit
      if (u_dut.u_peak.reserved_r == skr_orient_pkg::JOB_DEPTH) credit_limit_clocks++;
      if (u_dut.kp_full) queue_full_clocks++;

      // Jobs and drops
      job_ready = rand_range(1, 100) > job_stall_percent;
      if (drop_no_peak || (job_valid && job_ready && job.peak == 0)) note_first_event();
      if (drop_no_peak) begin
        drops_seen++;
        last_progress = cycle;
        if (expected.size() == 0) fail("drop without a keypoint");
        else begin
          automatic event_t head = expected.pop_front();
          if (!head.drop)
            fail($sformatf(
                 "drop where peak %0d of (%0d, %0d) was expected",
                 head.peak,
                 head.kp.x_fin,
                 head.kp.y_fin
                 ));
          else tally.pass();
        end
      end
      if (job_valid && job_ready) begin
        last_progress = cycle;
        if (expected.size() == 0) fail("job without a keypoint");
        else begin
          automatic event_t head = expected.pop_front();
          if (head.drop) begin
            fail($sformatf(
                 "job angle %0d where the drop of (%0d, %0d) was expected",
                 job.angle,
                 head.kp.x_fin,
                 head.kp.y_fin
                 ));
          end else if (job.kp !== head.kp || int'(job.angle) != head.angle ||
                       int'(job.peak) != head.peak) begin
            fail($sformatf(
                 "(%0d, %0d) level %0d: got angle %0d peak %0d%s, expected angle %0d peak %0d",
                 head.kp.x_fin,
                 head.kp.y_fin,
                 head.kp.level,
                 job.angle,
                 job.peak,
                 job.kp !== head.kp ? " with wrong keypoint fields" : "",
                 head.angle,
                 head.peak
                 ));
          end else begin
            tally.pass();
          end
        end
      end
    end
  end

  // Clocks from the last response of a keypoint to its first job or drop at the output.
  function automatic void note_first_event();
    longint latency;
    if (last_response_cycles.size() == 0) begin
      fail("output before the last response of its keypoint");
      return;
    end
    latency = cycle - last_response_cycles.pop_front();
    if (latency_min_seen == 0 || latency < latency_min_seen) latency_min_seen = latency;
    if (latency > latency_max_seen) latency_max_seen = latency;
  endfunction

  // Runs the queued keypoints until some events have left and reads are out, then flushes.
  task automatic cut(string name, int events);
    int passed_before = tally.passed;
    last_progress = cycle;
    while ((tally.passed - passed_before < events || responses.size() == 0) && expected.size() != 0 &&
           tally.failed == 0) begin
      @(negedge clk);
      if (cycle - last_progress > WATCHDOG_CLOCKS) begin
        fail($sformatf("%s: no progress for %0d clocks before the flush", name, WATCHDOG_CLOCKS));
        break;
      end
    end
    cut_done = 0;
    cut_request = 1;
    while (!cut_done) @(negedge clk);
    if (!cut_busy) fail($sformatf("%s: the unit was idle at the flush", name));
    $display("tb_skr_orient: %s flushed after %0d events", name, tally.passed - passed_before);
  endtask

  // THROUGHPUT
  // Back-to-back keypoints with no stall and a fixed read latency.
  task automatic measure(int latency, int number);
    real clocks;
    int  first;
    gap_percent = 0;
    stall_percent = 0;
    job_stall_percent = 0;
    latency_min = latency;
    latency_max = latency;
    first = start_cycles.size();
    latency_min_seen = 0;
    latency_max_seen = 0;
    for (int index = 0; index < number; index++) begin
      add_keypoint(make_keypoint(rand_range(8, width - 9), rand_range(8, height - 9)));
    end
    drain($sformatf("throughput, latency %0d", latency));
    if (start_cycles.size() - first != number) begin
      fail($sformatf("%0d keypoints started, %0d expected", start_cycles.size() - first, number));
      return;
    end
    clocks = real'(start_cycles[$] - start_cycles[first]) / real'(number - 1);
    $display(
        "tb_skr_orient: read latency %0d, %0.1f clocks per keypoint at the read port, %0d reads each",
        latency, clocks, REQUESTS);
    $display("tb_skr_orient: %0d to %0d clocks from the last response to the first job or drop",
             latency_min_seen, latency_max_seen);
  endtask

  // TEST
  initial begin
    static
    string
    scenes[$] = '{
        "flat_64x64",
        "checker_64x64",
        "blobs_256x128",
        "corners_128x128",
        "noise_128x128",
        "border_256x64",
        "strokes_256x128"
    };
    void'($value$plusargs("CASES=%s", cases_dir));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("count=%d", count));
    void'($value$plusargs("tries=%d", tries));
    void'($urandom(seed));

    rst_n = 1'b0;
    flush = 1'b0;
    kp_valid = 1'b0;
    win_ready = 1'b0;
    rsp_valid = 1'b0;
    job_ready = 1'b0;
    frame_w = '0;
    frame_h = '0;
    first_row = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    foreach (scenes[index]) begin
      automatic int passed_before = tally.passed;
      load_scene(scenes[index]);
      if (tally.failed != 0) break;
      gap_percent = rand_range(0, 60);
      stall_percent = rand_range(0, 50);
      job_stall_percent = rand_range(0, 60);
      latency_min = rand_range(1, 4);
      latency_max = latency_min + rand_range(0, 20);
      build_keypoints(count, scenes[index] == "flat_64x64" ? 0 : tries);
      drain(scenes[index]);
      $display("tb_skr_orient: %s %0dx%0d, %0d events checked", scenes[index], width, height,
               tally.passed - passed_before);
      if (tally.failed != 0) break;
    end

    // Every anti-diagonal of valley_96x96 is level, so with equal fractions
    // du = dv in every cell. CORDIC gives 45 or 225 degrees for these, where
    // 36 theta is an odd multiple of 2^15 and each vote is split exactly in
    // half between bins 4 and 5 or 22 and 23.
    if (tally.failed == 0) begin
      static
      int
      split_points[][4] = '{
          '{30, 30, 0, 0},
          '{66, 66, 0, 0},
          '{44, 33, 64, -32},
          '{60, 52, -128, 96},
          '{47, 48, 0, 0},
          '{40, 52, 32, 32},
          '{58, 40, -16, 112}
      };
      automatic int passed_before = tally.passed;
      load_scene("valley_96x96");
      gap_percent = 20;
      stall_percent = 20;
      job_stall_percent = 30;
      latency_min = 1;
      latency_max = 8;
      foreach (split_points[index]) begin
        automatic
        keypoint_t
        point = make_split_keypoint(
            split_points[index][0],
            split_points[index][1],
            split_points[index][2],
            split_points[index][3]
        );
        automatic shape_t shape = shape_of(point);
        $display("tb_skr_orient: valley keypoint (%0d, %0d), %0d of %0d votes split, %0d peaks%s",
                 point.x_fin, point.y_fin, shape.split_votes, shape.votes, shape.peaks,
                 shape.plateau ? ", a plateau" : "");
        if (shape.votes == 0 || shape.split_votes != shape.votes)
          fail($sformatf(
               "valley keypoint (%0d, %0d) has votes off the bin boundary", point.x_fin, point.y_fin
               ));
        add_keypoint(point);
      end
      drain("valley_96x96");
      $display("tb_skr_orient: valley_96x96, %0d events checked", tally.passed - passed_before);
    end

    // A flush with keypoints inside, before the next phases run on the flushed unit
    if (tally.failed == 0) begin
      load_scene("blobs_256x128");
      gap_percent = 10;
      stall_percent = 20;
      job_stall_percent = 50;
      latency_min = 1;
      latency_max = 12;
      build_keypoints(count, 0);
      cut("blobs_256x128", 6);
    end

    // Keypoints of four peaks or more under long job stalls fill both queues.
    if (tally.failed == 0) begin
      load_scene("noise_128x128");
      gap_percent = 0;
      stall_percent = 10;
      job_stall_percent = 95;
      latency_min = 1;
      latency_max = 6;
      for (int attempt = 0; attempt < 50 * count && stimulus.size() < count / 2; attempt++) begin
        automatic
        keypoint_t
        point = make_keypoint(
            rand_range(0, width - 1), rand_range(0, height - 1)
        );
        if (shape_of(point).peaks >= 4) add_keypoint(point);
      end
      drain("back-pressure");
      if (credit_limit_clocks == 0) fail("the job queue never filled");
      if (queue_full_clocks == 0) fail("the keypoint queue never filled");
    end

    if (tally.failed == 0) begin
      load_scene("blobs_256x128");
      measure(4, 40);
      measure(12, 40);
    end

    // Anything that leaves the unit from here on is extra.
    job_stall_percent = 0;
    repeat (200) @(negedge clk);
    if (!idle) fail("the unit is not idle at the end");

    if (drops_seen == 0) fail("no keypoint without a peak was run");
    if (plateau_keypoints == 0) fail("no plateau peak was run");
    if (multi_peak_keypoints == 0) fail("no keypoint with several peaks was run");
    $display(
        "tb_skr_orient: %0d drops, %0d plateau keypoints, %0d multi-peak keypoints (at most %0d peaks), %0d border keypoints",
        drops_seen, plateau_keypoints, multi_peak_keypoints, most_peaks, border_keypoints);
    $display("tb_skr_orient: %0d keypoints with a peak at exactly 80 percent", boundary_keypoints);
    $display("tb_skr_orient: job queue full %0d clocks, keypoint queue full %0d clocks",
             credit_limit_clocks, queue_full_clocks);
    tally.report();
    $finish;
  end

endmodule
