// Unit testbench of skr_desc against the C model, with a window responder written from the specification.
module tb_skr_desc;
  import skr_pkg::*;
  import skr_unit_pkg::*;

  // C MODEL
  localparam int HALF_Q20 = 1 << 19;
  localparam int GROUPS_PER_JOB = 81;
  localparam longint WATCHDOG_IDLE = 20000;

  typedef byte unsigned record_bytes_t[REC_BYTES];

  typedef struct {
    ori_job_t      job;
    record_bytes_t bytes;
    string         name;
    longint        accepted;
  } expect_t;

  typedef struct {
    longint   due;
    win_rsp_t rsp;
  } pending_t;

  // Lattice of a job in Q.16 octave pixels.
  typedef struct {
    longint x;
    longint y;
    longint ux;
    longint uy;
    int     level;
  } lattice_geometry_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic flush = 1'b0;
  dim_t frame_w;
  dim_t frame_h;
  logic job_valid;
  logic job_ready;
  ori_job_t job;
  stored_row_t first_row;
  logic win_valid;
  logic win_ready;
  win_req_t win_req;
  logic rsp_valid;
  win_rsp_t rsp;
  logic rec_valid;
  logic rec_ready;
  record_t rec;
  logic idle;

  always #5 clk = ~clk;

  skr_desc u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_frame_w  (frame_w),
      .i_frame_h  (frame_h),
      .i_job_valid(job_valid),
      .o_job_ready(job_ready),
      .i_job      (job),
      .i_first_row(first_row),
      .o_win_valid(win_valid),
      .i_win_ready(win_ready),
      .o_win_req  (win_req),
      .i_rsp_valid(rsp_valid),
      .i_rsp      (rsp),
      .o_rec_valid(rec_valid),
      .i_rec_ready(rec_ready),
      .o_rec      (rec),
      .o_idle     (idle)
  );

  // TEST STATE
  string cases_dir = "dv/tests/cases";
  skr_unit_tally tally = new("tb_skr_desc", 30, 0);
  longint cycle = 0;
  longint last_activity = 0;
  ori_job_t jobs[$];
  string job_names[$];
  expect_t expected[$];
  pending_t pending[$];
  lattice_geometry_t lattices[$];
  int request_group = 0;
  longint requests = 0;
  longint responses = 0;
  longint first_request = -1;
  longint last_request = -1;
  int win_stall_percent = 0;
  int rec_stall_percent = 0;
  int job_gap_percent = 0;
  int rec_burst_permille = 0;
  int rec_hold = 0;
  int latency_min = 1;
  int latency_max = 1;
  int scene_w = 0;
  longint latency_min_seen = 1 << 30;
  int scene_h = 0;

  function automatic void fail(string message);
    tally.fail(message);
  endfunction

  // SCENE AND MODEL
  task automatic load_scene(input string scene, output bit ok);
    scene_cfg_t cfg;
    string error;
    ok = 0;
    cfg = '{
        cases_dir: cases_dir,
        scene: scene,
        settings: "one_octave",
        octaves: 1,
        stripe_w: 64,
        crop_w: 0,
        crop_h: 0,
        desc_en: 1,
        budget_en: 1
    };
    error = model_scene(cfg, scene_w, scene_h);
    if (error != "") begin
      fail(error);
      return;
    end
    if (skr_model_gauss(0, 1, scene_w - 1, scene_h - 1) < 0) begin
      fail({"model has no scale images for ", scene});
      return;
    end
    first_row = stored_row_t'($urandom_range(2047, 0) * 32);
    ok = 1;
  endtask

  // JOBS
  // Header fields follow the refiner's rules for keypoint fields, octave 0 of the model.
  function automatic ori_job_t make_job(int xf, int yf, int kf, int ox, int oy, int os, int angle,
                                        int peak, bit minimum, bit relocated, int octave);
    ori_job_t value = '0;
    longint   fx = (longint'(xf) <<< 20) + longint'(ox);
    longint   fy = (longint'(yf) <<< 20) + longint'(oy);
    value.kp.octave = 2'(octave);
    value.kp.level = 2'(kf);
    value.kp.x_det = dim_t'(xf);
    value.kp.y_det = dim_t'(yf);
    value.kp.x_fin = dim_t'(xf);
    value.kp.y_fin = dim_t'(yf);
    value.kp.offset_x = offset_t'(ox);
    value.kp.offset_y = offset_t'(oy);
    value.kp.offset_s = offset_t'(os);
    value.kp.x = 24'(((fx <<< octave) + 128) >>> 8);
    value.kp.y = 24'(((fy <<< octave) + 128) >>> 8);
    value.kp.scale = 16'(((longint'(kf) <<< 20) + longint'(os) + 64) >>> 7);
    value.kp.response = 24'($urandom());
    value.kp.minimum = minimum;
    value.kp.relocated = relocated;
    value.angle = 16'(angle);
    value.peak = 8'(peak);
    return value;
  endfunction

  function automatic int random_offset();
    case ($urandom_range(
        9, 0
    ))
      0: return HALF_Q20;
      1: return -HALF_Q20;
      default: return $urandom_range(2 * HALF_Q20, 0) - HALF_Q20;
    endcase
  endfunction

  function automatic void add_job(ori_job_t value, string name);
    jobs.push_back(value);
    job_names.push_back(name);
  endfunction

  function automatic void add_random_jobs(int count);
    for (int index = 0; index < count; index++) begin
      int x = $urandom_range(scene_w - 1, 0);
      int y = $urandom_range(scene_h - 1, 0);
      int level = $urandom_range(3, 1);
      int angle = $urandom_range(65535, 0);
      int peak = $urandom_range(3, 0);
      int octave = $urandom_range(3, 0);
      bit minimum = 1'($urandom_range(1, 0));
      bit relocated = 1'($urandom_range(1, 0));
      add_job(make_job(
              x,
              y,
              level,
              random_offset(),
              random_offset(),
              random_offset(),
              angle,
              peak,
              minimum,
              relocated,
              octave
              ), "random");
    end
  endfunction

  function automatic void add_angle_jobs();
    int angles[] = '{
        0,
        16384,
        32768,
        49152,
        1,
        65535,
        65534,
        2,
        16383,
        16385,
        32767,
        32769,
        49151,
        49153,
        8192,
        24576,
        40960,
        57344
    };
    foreach (angles[index]) begin
      add_job(make_job(
              $urandom_range(
                  scene_w - 12, 11
              ),
              $urandom_range(
                  scene_h - 12, 11
              ),
              $urandom_range(
                  3, 1
              ),
              random_offset(),
              random_offset(),
              random_offset(),
              angles[index],
              0,
              0,
              0,
              0
              ), $sformatf("angle %0d", angles[index]));
    end
  endfunction

  // Corners and edge midpoints with extreme offsets and both ends of the scale range.
  function automatic void add_border_jobs();
    int xs[] = '{0, scene_w - 1, scene_w / 2};
    int ys[] = '{0, scene_h - 1, scene_h / 2};
    foreach (xs[x_index]) begin
      foreach (ys[y_index]) begin
        bit big_scale = 1'($urandom_range(1, 0));
        add_job(make_job(
                xs[x_index],
                ys[y_index],
                big_scale ? 3 : 1,
                xs[x_index] == 0 ? -HALF_Q20 : HALF_Q20,
                ys[y_index] == 0 ? -HALF_Q20 : HALF_Q20,
                big_scale ? HALF_Q20 : -HALF_Q20,
                $urandom_range(
                    65535, 0
                ),
                1,
                1,
                1,
                0
                ), "border");
      end
    end
  endfunction

  // LATTICE OF THE SPECIFICATION
  // The spacing table is recomputed from its definition, round(1.2 2^(j / 192) 2^16).
  function automatic lattice_geometry_t lattice_of(ori_job_t value);
    lattice_geometry_t lattice;
    int cs;
    int sn;
    int index = (int'(value.kp.scale) + 64) >>> 7;
    longint spacing = longint'($floor(1.2 * $pow(2.0, real'(index) / 192.0) * 65536.0 + 0.5));
    skr_model_cordic_rotate(int'(value.angle), cs, sn);
    lattice.x = (longint'(value.kp.x_fin) <<< 16) + (longint'(value.kp.offset_x) >>> 4);
    lattice.y = (longint'(value.kp.y_fin) <<< 16) + (longint'(value.kp.offset_y) >>> 4);
    lattice.ux = (longint'(cs) * spacing) >>> 16;
    lattice.uy = (longint'(sn) * spacing) >>> 16;
    lattice.level = int'(value.kp.level);
    return lattice;
  endfunction

  // Point (i, j), with reads past point 16 folded back onto the group's own points.
  function automatic void check_point(lattice_geometry_t lattice, int i, int j, lattice_t px,
                                      lattice_t py, int point);
    longint x;
    longint y;
    if (i > 16) i = 16;
    if (j > 16) j = 16;
    x = lattice.x + (i - 8) * lattice.ux - (j - 8) * lattice.uy;
    y = lattice.y + (i - 8) * lattice.uy + (j - 8) * lattice.ux;
    if (longint'(px) != x || longint'(py) != y) begin
      fail($sformatf(
           "read point %0d of lattice point (%0d, %0d) is (%0d, %0d), expected (%0d, %0d)",
           point,
           i,
           j,
           px,
           py,
           x,
           y
           ));
    end
  endfunction

  // EXPECTED RECORD
  // Header bytes are laid out here from the interface specification, not from rec_hdr_t.
  function automatic void put_bytes(ref record_bytes_t bytes, input int first, input int count,
                                    input longint value);
    for (int index = 0; index < count; index++) bytes[first+index] = 8'(value >> (8 * index));
  endfunction

  function automatic expect_t expect_of(ori_job_t value, string name);
    expect_t entry;
    byte unsigned desc[DESC_BYTES];
    int status;
    keypoint_t kp = value.kp;
    entry.job  = value;
    entry.name = name;
    put_bytes(entry.bytes, 0, 3, longint'(kp.x));
    put_bytes(entry.bytes, 3, 3, longint'(kp.y));
    put_bytes(entry.bytes, 6, 2, longint'(kp.scale));
    put_bytes(entry.bytes, 8, 2, longint'(value.angle));
    put_bytes(entry.bytes, 10, 3, longint'(kp.response));
    entry.bytes[13] = 8'({kp.level, kp.octave});
    entry.bytes[14] = value.peak;
    entry.bytes[15] = 8'({kp.relocated, kp.minimum, 1'b0});
    status = skr_model_descriptor(
        0,
        int'(kp.x_fin),
        int'(kp.y_fin),
        int'(kp.level),
        int'(kp.offset_x),
        int'(kp.offset_y),
        int'(kp.offset_s),
        int'(value.angle),
        desc
    );
    if (status != 0) fail($sformatf("model refused a descriptor job (%0s)", name));
    for (int index = 0; index < DESC_BYTES; index++) entry.bytes[HDR_BYTES+index] = desc[index];
    return entry;
  endfunction

  // JOB DRIVER
  // Handshakes are decided on the clock edge from the values before it. A job
  // taken in the clock of a flush is dropped with the rest.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      job_valid <= 1'b0;
      job       <= '0;
    end else begin
      automatic bit taken = job_valid && job_ready && jobs.size() > 0;
      if (taken) begin
        automatic expect_t entry = expect_of(jobs[0], job_names[0]);
        entry.accepted = cycle;
        expected.push_back(entry);
        lattices.push_back(lattice_of(jobs[0]));
        void'(jobs.pop_front());
        void'(job_names.pop_front());
        last_activity <= cycle;
      end
      if (job_valid && !taken) begin
        job_valid <= 1'b1;
      end else if (jobs.size() > 0 && $urandom_range(99, 0) >= job_gap_percent) begin
        job_valid <= 1'b1;
        job       <= jobs[0];
      end else begin
        job_valid <= 1'b0;
        job       <= ori_job_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      end
    end
  end

  task automatic drive_jobs();
    last_activity = cycle;
    while (jobs.size() > 0 && cycle - last_activity < WATCHDOG_IDLE) @(posedge clk);
    if (jobs.size() > 0) begin
      fail($sformatf("%0d jobs never taken", jobs.size()));
      jobs.delete();
      job_names.delete();
    end
  endtask

  // WINDOW RESPONDER
  function automatic int clamp_index(longint index, int size);
    if (index < 0) return 0;
    if (index > longint'(size - 1)) return size - 1;
    return int'(index);
  endfunction

  // Bilinear sample of the lattice sampling section over the model's scale image.
  function automatic sample_t lattice_sample(int level, lattice_t px, lattice_t py);
    longint qx = (longint'(px) + 128) >>> 8;
    longint qy = (longint'(py) + 128) >>> 8;
    longint ix = qx >>> 8;
    longint iy = qy >>> 8;
    longint fx = qx & 255;
    longint fy = qy & 255;
    int x0 = clamp_index(ix, scene_w);
    int x1 = clamp_index(ix + 1, scene_w);
    int y0 = clamp_index(iy, scene_h);
    int y1 = clamp_index(iy + 1, scene_h);
    longint top = (256 - fx) * skr_model_gauss(
        0, level, x0, y0
    ) + fx * skr_model_gauss(
        0, level, x1, y0
    );
    longint bottom = (256 - fx) * skr_model_gauss(
        0, level, x0, y1
    ) + fx * skr_model_gauss(
        0, level, x1, y1
    );
    return sample_t'(((256 - fy) * top + fy * bottom + (1 << 13)) >>> 14);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      win_ready <= 1'b0;
      rsp_valid <= 1'b0;
      rec_ready <= 1'b0;
      pending.delete();
      lattices.delete();
      request_group = 0;
    end else if (flush) begin
      // The window memory is flushed too, so no response of the cut jobs comes.
      rsp_valid <= 1'b0;
      pending.delete();
      lattices.delete();
      request_group = 0;
    end else begin
      if (win_valid && win_ready) begin
        automatic pending_t entry;
        automatic longint   due = cycle + longint'($urandom_range(latency_max, latency_min));
        if (pending.size() > 0 && due <= pending[$].due) due = pending[$].due + 1;
        if (lattices.size() == 0) begin
          fail("window read without a job");
        end else begin
          automatic int gi = request_group % 9;
          automatic int gj = request_group / 9;
          if (int'(win_req.level) != lattices[0].level) fail("window read of the wrong level");
          if (win_req.first_row != first_row) fail("window read of the wrong stripe base");
          check_point(lattices[0], 2 * gi, 2 * gj, win_req.px[0], win_req.py[0], 0);
          check_point(lattices[0], 2 * gi + 1, 2 * gj, win_req.px[1], win_req.py[1], 1);
          check_point(lattices[0], 2 * gi, 2 * gj + 1, win_req.px[2], win_req.py[2], 2);
          check_point(lattices[0], 2 * gi + 1, 2 * gj + 1, win_req.px[3], win_req.py[3], 3);
          request_group++;
          if (request_group == GROUPS_PER_JOB) begin
            request_group = 0;
            void'(lattices.pop_front());
          end
        end
        for (int point = 0; point < WIN_POINTS; point++) begin
          entry.rsp[point] =
              lattice_sample(int'(win_req.level), win_req.px[point], win_req.py[point]);
        end
        entry.due = due;
        pending.push_back(entry);
        requests++;
        if (first_request < 0) first_request = cycle;
        last_request  = cycle;
        last_activity = cycle;
      end
      win_ready <= $urandom_range(99, 0) >= win_stall_percent;
      if (pending.size() > 0 && pending[0].due <= cycle) begin
        rsp_valid <= 1'b1;
        rsp       <= pending[0].rsp;
        void'(pending.pop_front());
        responses++;
      end else begin
        rsp_valid <= 1'b0;
        rsp       <= win_rsp_t'({$urandom(), $urandom(), $urandom()});
      end
      // A long hold of the record port backs the normalization up into the reads.
      if (rec_hold > 0) begin
        rec_hold--;
        rec_ready <= 1'b0;
      end else if ($urandom_range(999, 0) < rec_burst_permille) begin
        rec_hold = $urandom_range(400, 50);
        rec_ready <= 1'b0;
      end else begin
        rec_ready <= $urandom_range(99, 0) >= rec_stall_percent;
      end
    end
  end

  // RECORD CHECK
  always @(posedge clk) begin
    if (rst_n && rec_valid && rec_ready) begin
      last_activity <= cycle;
      if (expected.size() == 0) begin
        fail("record without a job");
      end else begin
        automatic expect_t entry = expected.pop_front();
        automatic int header_errors = 0;
        automatic int desc_errors = 0;
        for (int index = 0; index < REC_BYTES; index++) begin
          if (rec[8*index+:8] !== entry.bytes[index]) begin
            if (index < HDR_BYTES) header_errors++;
            else desc_errors++;
          end
        end
        latency_min_seen = entry.accepted < 0 ? latency_min_seen
            : (cycle - entry.accepted < latency_min_seen ? cycle - entry.accepted : latency_min_seen);
        if (header_errors == 0 && desc_errors == 0) begin
          tally.pass();
        end else begin
          fail($sformatf(
               "%0s job at (%0d, %0d) level %0d angle %0d: %0d header and %0d descriptor bytes differ",
               entry.name,
               entry.job.kp.x_fin,
               entry.job.kp.y_fin,
               entry.job.kp.level,
               entry.job.angle,
               header_errors,
               desc_errors
               ));
          if (tally.failed <= 3) begin
            for (int index = 0; index < REC_BYTES; index++) begin
              if (rec[8*index+:8] !== entry.bytes[index]) begin
                $display("tb_skr_desc:   byte %0d is %0d, expected %0d", index, rec[8*index+:8],
                         entry.bytes[index]);
              end
            end
          end
        end
      end
    end
  end

  // SCENE RUN
  task automatic wait_drained(string scene);
    last_activity = cycle;
    while ((expected.size() > 0 || !idle || pending.size() > 0)
           && cycle - last_activity < WATCHDOG_IDLE) begin
      @(posedge clk);
    end
    if (expected.size() > 0) begin
      fail($sformatf("%0s: %0d records missing", scene, expected.size()));
      expected.delete();
    end
    if (!idle) fail($sformatf("%0s: unit not idle after its last record", scene));
  endtask

  task automatic run_scene(string scene, int random_jobs, bit flat);
    bit ok;
    int passed_before = tally.passed;
    longint requests_before = requests;
    load_scene(scene, ok);
    if (!ok) return;
    frame_w = dim_t'(scene_w);
    frame_h = dim_t'(scene_h);
    win_stall_percent = $urandom_range(3, 0) * 15;
    rec_stall_percent = $urandom_range(3, 0) * 20;
    job_gap_percent = $urandom_range(2, 0) * 30;
    rec_burst_permille = $urandom_range(1, 0) * 5;
    latency_min = $urandom_range(4, 1);
    latency_max = latency_min +
        ($urandom_range(3, 0) == 0 ? $urandom_range(80, 20) : $urandom_range(12, 0));
    add_angle_jobs();
    add_border_jobs();
    add_random_jobs(random_jobs);
    if (flat) begin
      foreach (jobs[index]) begin
        automatic expect_t entry = expect_of(jobs[index], "flat");
        for (int byte_index = HDR_BYTES; byte_index < REC_BYTES; byte_index++) begin
          if (entry.bytes[byte_index] != 0) begin
            fail("model gives a nonzero descriptor on the flat frame");
            break;
          end
        end
      end
    end
    begin
      automatic int count = jobs.size();
      drive_jobs();
      wait_drained(scene);
      if (requests - requests_before != longint'(count) * GROUPS_PER_JOB) begin
        fail($sformatf(
             "%0s: %0d window reads for %0d jobs", scene, requests - requests_before, count));
      end
      $display(
          "tb_skr_desc: %0s %0dx%0d, %0d jobs, %0d matched, stalls %0d%% read %0d%% record, %0d record holds a thousand clocks, latency %0d to %0d",
          scene, scene_w, scene_h, count, tally.passed - passed_before, win_stall_percent,
          rec_stall_percent, rec_burst_permille, latency_min, latency_max);
    end
  endtask

  // Jobs of a scene under stalls, left running until several are in flight.
  task automatic start_jobs_in_flight(string scene, output bit ok);
    load_scene(scene, ok);
    if (!ok) return;
    frame_w = dim_t'(scene_w);
    frame_h = dim_t'(scene_h);
    win_stall_percent = 15;
    rec_stall_percent = 40;
    rec_burst_permille = 5;
    job_gap_percent = 0;
    latency_min = 1;
    latency_max = 8;
    add_random_jobs(6);
    repeat (200 + $urandom_range(150, 0)) @(posedge clk);
  endtask

  // A reset among jobs in flight, then jobs that must come out whole.
  task automatic run_reset(string scene);
    bit ok;
    start_jobs_in_flight(scene, ok);
    if (!ok) return;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    jobs.delete();
    job_names.delete();
    expected.delete();
    rst_n <= 1'b1;
    @(posedge clk);
    add_random_jobs(6);
    drive_jobs();
    wait_drained({scene, " after reset"});
    $display("tb_skr_desc: %0s reset among jobs in flight, %0d checked so far", scene,
             tally.passed);
  endtask

  // A flush among jobs in flight. Records taken in its clock still count, and the
  // unit must be empty in the next clock and give whole records after it.
  task automatic run_flush(string scene);
    bit ok;
    bit busy;
    start_jobs_in_flight(scene, ok);
    if (!ok) return;
    busy = !idle;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    @(negedge clk);
    if (!busy) fail($sformatf("%0s: unit idle when the flush was given", scene));
    if (!idle || rec_valid || win_valid)
      fail($sformatf("%0s: unit not empty after the flush", scene));
    jobs.delete();
    job_names.delete();
    expected.delete();
    @(posedge clk);
    add_random_jobs(6);
    drive_jobs();
    wait_drained({scene, " after a flush"});
    $display("tb_skr_desc: %0s flush among jobs in flight, %0d checked so far", scene, tally.passed);
  endtask

  // The record port held long enough to fill every store, so the reads must wait.
  task automatic run_backpressure(string scene);
    bit ok;
    load_scene(scene, ok);
    if (!ok) return;
    frame_w = dim_t'(scene_w);
    frame_h = dim_t'(scene_h);
    win_stall_percent = 0;
    rec_stall_percent = 0;
    rec_burst_permille = 0;
    job_gap_percent = 0;
    latency_min = 1;
    latency_max = 3;
    rec_hold = 3000;
    add_random_jobs(14);
    drive_jobs();
    wait_drained({scene, " behind a held record port"});
    $display("tb_skr_desc: %0s behind a held record port, %0d checked so far", scene, tally.passed);
  endtask

  // Jobs back to back with no stall, to measure clocks per job at the read port.
  task automatic run_throughput(string scene, int count);
    bit ok;
    load_scene(scene, ok);
    if (!ok) return;
    frame_w = dim_t'(scene_w);
    frame_h = dim_t'(scene_h);
    win_stall_percent = 0;
    rec_stall_percent = 0;
    rec_burst_permille = 0;
    job_gap_percent = 0;
    latency_min = 2;
    latency_max = 2;
    add_random_jobs(count);
    latency_min_seen = 1 << 30;
    first_request = -1;
    requests = 0;
    drive_jobs();
    wait_drained(scene);
    if (requests == longint'(count) * GROUPS_PER_JOB && count > 1) begin
      $display("tb_skr_desc: clocks per job at the read port: %0.2f over %0d jobs",
               real'(last_request - first_request + 1) / real'(count), count);
      $display("tb_skr_desc: clocks from job to record: %0d at least", latency_min_seen);
    end else begin
      fail("throughput run did not issue every read");
    end
  endtask

  initial begin
    int seed;
    int random_jobs;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("JOBS=%d", random_jobs)) random_jobs = 40;
    void'($value$plusargs("CASES=%s", cases_dir));
    void'($urandom(seed));
    rst_n     = 1'b0;
    frame_w   = '0;
    frame_h   = '0;
    first_row = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_scene("checker_64x64", random_jobs, 0);
    run_scene("blobs_256x128", random_jobs, 0);
    run_scene("noise_128x128", random_jobs, 0);
    run_scene("mixed_rot30_256x256", random_jobs, 0);
    run_scene("flat_64x64", random_jobs / 4, 1);
    run_flush("noise_128x128");
    run_reset("blobs_256x128");
    run_backpressure("mixed_rot30_256x256");
    run_throughput("noise_128x128", 24);

    if (tally.passed == 0) fail("no record was checked");
    tally.report();
    if (tally.failed != 0) $error("tb_skr_desc: FAILED");
    $finish;
  end

endmodule
