// Window memory against the model's scale images, with a streamed stripe sequence and two random readers.
module tb_skr_window;

  import skr_pkg::*;
  import skr_window_pkg::*;
  import skr_unit_pkg::*;

  localparam int NUM_PORTS = 2;
  localparam int PORT_DESC = 0;
  localparam int PORT_ORI = 1;
  localparam int REACH = 34;  // rows a job may need on either side of its own
  localparam int MAX_RADIUS = 28;  // group origin around the job centre, pixels
  localparam int MAX_READS = 64;
  localparam int ONE = 1 << 16;
  localparam int WATCHDOG_CLOCKS = 20000;
  localparam int NEWEST_DELAY = 16;  // clocks from a pair's last pixel to o_newest_row
  localparam int CUT_READS = 4;  // reads inside when the flush is given
  localparam real PI = 3.14159265358979;

  // SIGNALS
  logic                        clk;
  logic                        rst_n;
  logic                        flush;
  dim_t                        frame_w;
  dim_t                        frame_h;
  logic                        freeze;
  logic                        other_req;
  logic                        g_valid;
  gauss_pair_t                 g;
  row_count_t                  oldest_row;
  logic                        freeze_req;
  row_count_t                  newest_row;
  row_count_t                  first_row;
  logic        [NUM_PORTS-1:0] ready;
  logic        [NUM_PORTS-1:0] req_valid;
  win_req_t    [NUM_PORTS-1:0] req;
  logic        [NUM_PORTS-1:0] rsp_valid;
  win_rsp_t    [NUM_PORTS-1:0] rsp;
  logic                        idle;

  skr_freeze #(
      .NUM_REQ   (2),
      .NUM_COPIES(1)
  ) u_freeze (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_req   ({other_req, freeze_req}),
      .o_freeze(freeze)
  );

  skr_window u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .i_frame_w       (frame_w),
      .i_frame_h       (frame_h),
      .i_freeze        (freeze),
      .i_g_valid       (g_valid),
      .i_g             (g),
      .i_oldest_row    (oldest_row),
      .o_freeze_req    (freeze_req),
      .o_newest_row    (newest_row),
      .o_first_row     (first_row),
      .o_desc_ready    (ready[PORT_DESC]),
      .i_desc_valid    (req_valid[PORT_DESC]),
      .i_desc_req      (req[PORT_DESC]),
      .o_desc_rsp_valid(rsp_valid[PORT_DESC]),
      .o_desc_rsp      (rsp[PORT_DESC]),
      .o_ori_ready     (ready[PORT_ORI]),
      .i_ori_valid     (req_valid[PORT_ORI]),
      .i_ori_req       (req[PORT_ORI]),
      .o_ori_rsp_valid (rsp_valid[PORT_ORI]),
      .o_ori_rsp       (rsp[PORT_ORI]),
      .o_idle          (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // TYPES
  // A job stands for one keypoint: reads around a centre, in one stripe, on one port.
  typedef struct {
    int       port;
    int       reserve;           // counter value of the lowest row the job may read
    int       need;              // counter value of the highest row it reads
    int       count;
    int       issued;
    int       answered;
    win_req_t reads[MAX_READS];
  } job_t;

  typedef struct {
    int       job;
    longint   accepted;
    win_rsp_t samples;
  } expect_t;

  // STATE
  string cases_dir = "dv/tests/cases";
  int seed = 1;
  skr_unit_tally tally = new("tb_skr_window");
  longint cycle = 0;
  longint last_progress = 0;

  // Running pass
  int octave = 0;
  int width = 0;
  int height = 0;
  int stripe_w = 64;
  int num_stripes = 0;
  int image[NUM_SCALES][];

  // Traffic, in percent
  int bubble_percent = 20;
  int freeze_percent = 5;
  int gap_percent = 30;
  int job_percent = 25;
  int edge_percent = 30;
  int repeat_percent = 10;
  int reads_min = 4;
  int reads_max = 12;
  bit hammer = 0;  // every read covers all 16 banks

  // Stream cursor and row counter of the testbench
  bit streaming = 0;
  int stripe = 0;
  int row = 0;
  int pair = 0;
  int row_pairs = 0;
  int stripe_x0 = 0;
  int stripe_xe = 0;
  int expected_first_row = 0;  // counter value of row 0 of the next stripe
  int stripe_first_row = 0;
  int stripe_rows_done = 0;
  int fed_row = -1;  // counter value of the newest row pair fed completely
  longint fed_cycle = 0;
  int taken_row = 0;  // stripe row of the newest pair taken
  bit stripe_begun = 0;

  // Jobs and reads
  job_t jobs[$];
  int job_base = 0;  // index of jobs[0]
  int port_job[NUM_PORTS];
  int port_next_read[NUM_PORTS];
  bit presenting[NUM_PORTS];
  int presenting_job[NUM_PORTS];
  expect_t expected[NUM_PORTS][$];
  int port_queue[NUM_PORTS][$];  // job indices in creation order

  // Measures
  longint reads_accepted = 0;
  longint request_clocks = 0;  // clocks with a request at either port
  longint stream_request_clocks = 0;  // the same while pairs stream
  longint stream_reads = 0;
  longint stream_held_clocks = 0;
  longint busy_clocks = 0;  // clocks in which a request was taken
  longint held_clocks = 0;  // clocks in which the bank stage waited for a write
  longint freeze_req_clocks = 0;
  longint pairs_taken = 0;
  longint stream_clocks = 0;
  longint latency_min = 0;
  longint latency_max = 0;
  int odd_copies = 0;
  int clamped_reads = 0;
  int repeated_reads = 0;
  int newest_prev = -1;

  // Flush requested by the test and carried out by the driver
  bit cut_request = 0;
  bit cut_done = 0;
  int cut_reads = 0;  // reads inside at the flush

  function automatic void fail(string message);
    tally.fail(message);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Modular row counter difference, as the window compares them.
  function automatic int row_diff(int a, int b);
    logic signed [ROW_COUNT_W-1:0] difference = ROW_COUNT_W'(a - b);
    return int'(difference);
  endfunction

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // SCALE IMAGES
  function automatic int gauss(int scale, int x, int y);
    return image[scale][y*width+x];
  endfunction

  // Columns outside the octave carry a fixed pattern, which a clamped read never sees.
  function automatic int stream_pixel(int scale, int x, int y);
    if (x >= 0 && x < width) return gauss(scale, x, y);
    return ((x * 7919 + y * 104729 + scale * 15485863) ^ 'h5A5A) & 'hFFFF;
  endfunction

  // LATTICE SAMPLES FROM THE SPECIFICATION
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

  function automatic win_rsp_t expect_of(win_req_t request);
    win_rsp_t result;
    for (int point = 0; point < WIN_POINTS; point++) begin
      result[point] = sample_t
          '(sample (int'(request.level), longint'(request.px[point]), longint'(request.py[point])));
    end
    return result;
  endfunction

  function automatic int row_of(lattice_t position);
    return int'(((longint'(position) + 128) >>> 8) >>> 8);
  endfunction

  // JOBS
  // Two spacings of 1.909 pixels at 45 degrees from just below an odd pixel
  // span 6 x 6 pixels from an odd corner, which is 4 x 4 quads.
  function automatic win_req_t make_wide_read(int level, int centre_x, int centre_y);
    win_req_t request;
    int corner_x = (centre_x | 1) * ONE + 62259;
    int corner_y = (centre_y | 1) * ONE + 62259;
    int step = 125121;
    request.level = 2'(level);
    request.px[0] = lattice_t'(corner_x + step);
    request.py[0] = lattice_t'(corner_y);
    request.px[1] = lattice_t'(corner_x + 2 * step);
    request.py[1] = lattice_t'(corner_y + step);
    request.px[2] = lattice_t'(corner_x);
    request.py[2] = lattice_t'(corner_y + step);
    request.px[3] = lattice_t'(corner_x + step);
    request.py[3] = lattice_t'(corner_y + 2 * step);
    return request;
  endfunction

  function automatic win_req_t make_read(int level, int centre_x, int centre_y, int radius);
    win_req_t request;
    int origin_x = centre_x * ONE + rand_range(-radius * ONE, radius * ONE);
    int origin_y = centre_y * ONE + rand_range(-radius * ONE, radius * ONE);
    int spacing = rand_range(39322, 176947);  // 0.6 to 2.7 pixels
    real angle = real'($urandom_range(65535)) * 2.0 * PI / 65536.0;
    int step_c = $rtoi($floor(real'(spacing) * $cos(angle) + 0.5));
    int step_s = $rtoi($floor(real'(spacing) * $sin(angle) + 0.5));
    request.level = 2'(level);
    request.px[0] = lattice_t'(origin_x);
    request.py[0] = lattice_t'(origin_y);
    request.px[1] = lattice_t'(origin_x + step_c);
    request.py[1] = lattice_t'(origin_y + step_s);
    request.px[2] = lattice_t'(origin_x - step_s);
    request.py[2] = lattice_t'(origin_y + step_c);
    request.px[3] = lattice_t'(origin_x + step_c - step_s);
    request.py[3] = lattice_t'(origin_y + step_s + step_c);
    if (rand_range(1, 100) <= repeat_percent) begin
      case (rand_range(
          0, 2
      ))
        0: begin
          request.px[1] = request.px[0];
          request.py[1] = request.py[0];
        end
        1: begin
          request.px[3] = request.px[2];
          request.py[3] = request.py[2];
        end
        default: begin
          for (int point = 1; point < WIN_POINTS; point++) begin
            request.px[point] = request.px[0];
            request.py[point] = request.py[0];
          end
        end
      endcase
      repeated_reads++;
    end
    return request;
  endfunction

  // A job detected at stripe row y reads rows y - REACH to y + REACH at most.
  function automatic void add_job(int centre_y, int x0, int xe);
    job_t job;
    int   centre_x;
    int   radius = rand_range(2, MAX_RADIUS);
    int   level = rand_range(1, 3);
    int   low = height;
    int   high = 0;
    if (rand_range(1, 100) <= edge_percent && (x0 == 0 || xe == width)) begin
      centre_x = (x0 == 0 && (xe != width || rand_range(0, 1) == 0)) ? rand_range(0, 3) :
          width - 1 - rand_range(0, 3);
    end else begin
      centre_x = rand_range(x0, xe - 1);
    end
    job.port = rand_range(0, NUM_PORTS - 1);
    job.count = rand_range(reads_min, reads_max);
    job.issued = 0;
    job.answered = 0;
    for (int index = 0; index < job.count; index++) begin
      bit outside = 0;
      job.reads[index] = hammer ? make_wide_read(level, centre_x, centre_y) :
          make_read(level, centre_x, centre_y, radius);
      job.reads[index].first_row = row_count_t'(stripe_first_row);
      for (int point = 0; point < WIN_POINTS; point++) begin
        int row_low = row_of(job.reads[index].py[point]);
        int col_low = row_of(job.reads[index].px[point]);
        if (row_low < 0 || row_low + 1 > height - 1 || col_low < 0 || col_low + 1 > width - 1)
          outside = 1;
        low  = clamp(row_low, 0, height - 1) < low ? clamp(row_low, 0, height - 1) : low;
        high = clamp(row_low + 1, 0, height - 1) > high ? clamp(row_low + 1, 0, height - 1) : high;
      end
      if (outside) clamped_reads++;
    end
    job.reserve = stripe_first_row + clamp(centre_y - REACH, 0, height - 1);
    job.need = stripe_first_row + high;
    if (low < centre_y - REACH || high > centre_y + REACH) begin
      fail($sformatf("job at row %0d reads rows %0d to %0d, beyond its reach", centre_y, low, high
           ));
    end
    port_queue[job.port].push_back(job_base + jobs.size());
    jobs.push_back(job);
  endfunction

  // Lowest row any unfinished or future job may read.
  function automatic int oldest_needed();
    int oldest = stripe_first_row + clamp(taken_row - REACH - 2, 0, height - 1);
    foreach (jobs[index]) begin
      if (jobs[index].answered < jobs[index].count && row_diff(jobs[index].reserve, oldest) < 0)
        oldest = jobs[index].reserve;
    end
    return oldest;
  endfunction

  // SCENES
  task automatic load_frame(string name, string settings, int octaves, int crop_w, int crop_h);
    scene_cfg_t cfg;
    string error;
    cfg = '{
        cases_dir: cases_dir,
        scene: name,
        settings: settings,
        octaves: octaves,
        stripe_w: stripe_w,
        crop_w: crop_w,
        crop_h: crop_h,
        desc_en: 0,
        budget_en: 0
    };
    error = model_scene(cfg, width, height);
    if (error != "") fail(error);
  endtask

  // Caches the scale images of one octave of the last model run.
  task automatic select_octave(int index);
    octave = index;
    width  = 0;
    height = 0;
    while (skr_model_gauss(octave, 0, width, 0) >= 0) width++;
    while (skr_model_gauss(octave, 0, 0, height) >= 0) height++;
    for (int scale = 0; scale < NUM_SCALES; scale++) begin
      image[scale] = new[width * height];
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++)
        image[scale][y*width+x] = skr_model_gauss(octave, scale, x, y);
      end
    end
    num_stripes = (width + stripe_w - 1) / stripe_w;
  endtask

  // STREAM
  function automatic gauss_pair_t stream_pair();
    gauss_pair_t value;
    int column = stripe_x0 - GAUSS_MARGIN + 2 * pair;
    value.sos = (row == 0 && pair == 0);
    value.eos = (row == height - 1 && pair == row_pairs - 1);
    value.sol = (pair == 0);
    value.eol = (pair == row_pairs - 1);
    value.x0  = dim_t'(stripe_x0);
    value.xe  = dim_t'(stripe_xe);
    value.row = row_t'(row);
    value.col = col_t'(column);
    for (int scale = 0; scale < NUM_SCALES; scale++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        value.g[scale][lane] = pix_t'(stream_pixel(scale, column + lane, row));
      end
    end
    return value;
  endfunction

  function automatic void start_stripe(int index);
    stripe = index;
    stripe_x0 = index * stripe_w;
    stripe_xe = (index + 1) * stripe_w < width ? (index + 1) * stripe_w : width;
    row_pairs = (stripe_xe - stripe_x0 + 2 * GAUSS_MARGIN) / 2;
    row = 0;
    pair = 0;
    stripe_begun = 0;
  endfunction

  function automatic void advance_cursor();
    pair++;
    if (pair == row_pairs) begin
      pair = 0;
      row++;
      if (row == height) begin
        if (stripe + 1 < num_stripes) start_stripe(stripe + 1);
        else streaming = 0;
      end
    end
  endfunction

  // Bookkeeping of a pair that the window took.
  function automatic void note_taken(gauss_pair_t value);
    int y = int'(value.row);
    pairs_taken++;
    if (value.sos) begin
      stripe_first_row = expected_first_row;
      expected_first_row = ((stripe_first_row + height + 31) / 32) * 32;
      stripe_begun = 1;
    end
    taken_row = y;
    if (value.eol) begin
      if (y % 2 == 1 || y == height - 1) fed_cycle = cycle;
      if (y % 2 == 1) fed_row = stripe_first_row + y;
      if (y == height - 1 && y % 2 == 0) begin
        fed_row = stripe_first_row + y + 1;
        odd_copies++;
      end
      if (rand_range(1, 100) <= job_percent) add_job(y, int'(value.x0), int'(value.xe));
      if (rand_range(1, 100) <= job_percent / 2) add_job(y, int'(value.x0), int'(value.xe));
    end
  endfunction

  // DRIVERS AND CHECKS
  bit took_pair;
  bit stream_moved;
  gauss_pair_t taken_pair;
  bit [NUM_PORTS-1:0] took_req;
  bit any_request;

  // Handshakes are sampled before the clock edge updates the window.
  always @(posedge clk) begin
    took_pair = rst_n && !flush && g_valid && !freeze;
    stream_moved = rst_n && !freeze;
    taken_pair = g;
    any_request = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      took_req[port] = rst_n && !flush && req_valid[port] && ready[port];
      if (req_valid[port]) any_request = 1;
    end
    if (rst_n) begin
      if (any_request) request_clocks++;
      if (took_req != 0) busy_clocks++;
      if (u_dut.hold) held_clocks++;
      if (streaming && any_request) begin
        stream_request_clocks++;
        if (took_req != 0) stream_reads++;
        if (u_dut.hold) stream_held_clocks++;
      end
      if (freeze_req) freeze_req_clocks++;
      if (streaming) stream_clocks++;

      // Responses
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rsp_valid[port]) begin
          last_progress = cycle;
          if (expected[port].size() == 0) begin
            fail($sformatf("response on port %0d without a request", port));
          end else begin
            automatic expect_t head = expected[port].pop_front();
            automatic longint  latency = cycle - head.accepted;
            if (latency_min == 0 || latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
            if (rsp[port] !== head.samples) begin
              fail($sformatf(
                   "port %0d job %0d: got %h %h %h %h, expected %h %h %h %h",
                   port,
                   head.job,
                   rsp[port][0],
                   rsp[port][1],
                   rsp[port][2],
                   rsp[port][3],
                   head.samples[0],
                   head.samples[1],
                   head.samples[2],
                   head.samples[3]
                   ));
            end else begin
              tally.pass();
            end
            jobs[head.job-job_base].answered++;
          end
        end
      end

      // Row counter
      if (row_diff(int'(newest_row), newest_prev) < 0 && newest_prev >= 0)
        fail($sformatf("newest row went back from %0d to %0d", newest_prev, newest_row));
      if (fed_row >= 0 && row_diff(int'(newest_row), fed_row) > 0 && newest_row != 16'hFFFF)
        fail($sformatf("newest row %0d ahead of the rows fed (%0d)", newest_row, fed_row));
      if (newest_row != 16'hFFFF) newest_prev = int'(newest_row);
      if (fed_row >= 0 && cycle - fed_cycle > NEWEST_DELAY && int'(newest_row) != fed_row)
        fail($sformatf(
             "newest row %0d still behind row %0d after %0d clocks",
             newest_row,
             fed_row,
             NEWEST_DELAY
             ));
    end
  end

  // The flush is given for one clock with a pair and reads presented, which it
  // drops. Responses in that clock are still checked. In the next clock every
  // read and pair of the cut pass is forgotten, and the stored-row counter is
  // back at its value after reset.
  task automatic flush_clock();
    flush = 1'b1;
    cut_reads = expected[0].size() + expected[1].size();
  endtask

  task automatic after_flush();
    flush = 1'b0;
    if (!idle || rsp_valid != '0 || freeze_req || newest_row != 16'hFFFF || first_row != '0)
      fail("window not empty in the clock after the flush");
    streaming = 0;
    jobs.delete();
    for (int port = 0; port < NUM_PORTS; port++) begin
      expected[port].delete();
      port_queue[port].delete();
      presenting[port] = 0;
    end
    g_valid = 1'b0;
    req_valid = '0;
    expected_first_row = 0;
    stripe_first_row = 0;
    stripe_begun = 0;
    taken_row = 0;
    fed_row = -1;
    newest_prev = -1;
    cut_done = 1;
  endtask

  always @(negedge clk) begin
    cycle++;
    if (flush) after_flush();
    else if (cut_request && expected[0].size() + expected[1].size() >= CUT_READS) begin
      cut_request = 0;
      flush_clock();
    end
    if (rst_n) begin

      // Pairs taken, then the next payload or a bubble
      if (took_pair) begin
        note_taken(taken_pair);
        last_progress = cycle;
      end
      if (stripe_begun && int'(first_row) != stripe_first_row) begin
        fail($sformatf("first row %0d, expected %0d", first_row, stripe_first_row));
      end
      if (stream_moved) begin
        if (streaming && rand_range(1, 100) > bubble_percent) begin
          g_valid = 1'b1;
          g = stream_pair();
          advance_cursor();
        end else begin
          g_valid = 1'b0;
          g = 'x;
        end
      end
      other_req = rand_range(1, 100) <= freeze_percent;

      // Reads taken, then the next request of each port
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (took_req[port]) begin
          automatic int   index = presenting_job[port];
          automatic job_t job = jobs[index-job_base];
          expected[port].push_back('{job: index, accepted: cycle,
                                   samples: expect_of(job.reads[job.issued])});
          jobs[index-job_base].issued++;
          reads_accepted++;
          presenting[port] = 0;
          last_progress = cycle;
        end
      end

      // Finished jobs leave from the front
      while (jobs.size() != 0 && jobs[0].answered == jobs[0].count) begin
        automatic int port = jobs[0].port;
        void'(jobs.pop_front());
        job_base++;
        if (port_queue[port].size() != 0 && port_queue[port][0] == job_base - 1)
          void'(port_queue[port].pop_front());
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        while (port_queue[port].size() != 0 && port_queue[port][0] < job_base)
        void'(port_queue[port].pop_front());
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!presenting[port]) begin
          req_valid[port] = 1'b0;
          req[port] = 'x;
          for (int position = 0; position < port_queue[port].size(); position++) begin
            automatic int   index = port_queue[port][position];
            automatic job_t job = jobs[index-job_base];
            if (job.issued == job.count) continue;
            if (newest_row != 16'hFFFF && row_diff(
                    int'(newest_row), job.need
                ) >= 0 && rand_range(
                    1, 100
                ) > gap_percent) begin
              presenting[port] = 1;
              presenting_job[port] = index;
              req_valid[port] = 1'b1;
              req[port] = job.reads[job.issued];
            end
            break;
          end
        end
      end

      oldest_row = row_count_t'(oldest_needed());
    end
  end

  // Runs one octave of the last model run through the window.
  task automatic run_pass(string name);
    int passed_before = tally.passed;
    longint clocks_before = cycle;
    select_octave(octave);
    frame_w = dim_t'(width);
    frame_h = dim_t'(height);
    start_stripe(0);
    streaming = 1;
    last_progress = cycle;
    while ((streaming || jobs.size() != 0 || expected[0].size() != 0 || expected[1].size() != 0)
           && tally.failed == 0) begin
      @(negedge clk);
      if (cycle - last_progress > WATCHDOG_CLOCKS) begin
        fail($sformatf(
             "%s: no progress for %0d clocks, %0d jobs left", name, WATCHDOG_CLOCKS, jobs.size()));
        break;
      end
    end
    repeat (20) @(negedge clk);
    if (!idle) fail($sformatf("%s: the window is not idle at the end", name));
    if (fed_row >= 0 && int'(newest_row) != fed_row)
      fail($sformatf("%s: newest row %0d, %0d fed", name, newest_row, fed_row));
    $display(
        "tb_skr_window: %s octave %0d, %0dx%0d, %0d stripes, %0d samples checked in %0d clocks",
        name, octave, width, height, num_stripes, tally.passed - passed_before,
        cycle - clocks_before);
  endtask

  // Runs part of an octave and then flushes once several reads are inside.
  task automatic cut_pass(string name, int cut_pairs);
    longint pairs_before = pairs_taken;
    select_octave(octave);
    frame_w = dim_t'(width);
    frame_h = dim_t'(height);
    start_stripe(0);
    streaming = 1;
    last_progress = cycle;
    while (streaming && tally.failed == 0 && pairs_taken - pairs_before < cut_pairs) begin
      @(negedge clk);
      if (cycle - last_progress > WATCHDOG_CLOCKS) begin
        fail($sformatf("%s: no progress for %0d clocks before the flush", name, WATCHDOG_CLOCKS));
        break;
      end
    end
    cut_done = 0;
    cut_request = 1;
    while (!cut_done && streaming && tally.failed == 0) @(negedge clk);
    if (!cut_done) fail($sformatf("%s: the pass ended before the flush", name));
    repeat (4) @(negedge clk);
    $display("tb_skr_window: %s flushed after %0d pairs with %0d reads inside", name,
             pairs_taken - pairs_before, cut_reads);
  endtask

  // TEST
  initial begin
    real reads_per_clock;
    real held_share;
    void'($value$plusargs("CASES=%s", cases_dir));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    rst_n = 1'b0;
    flush = 1'b0;
    g_valid = 1'b0;
    other_req = 1'b0;
    oldest_row = '0;
    req_valid = '0;
    frame_w = '0;
    frame_h = '0;
    for (int port = 0; port < NUM_PORTS; port++) presenting[port] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Narrow last stripe, random bubbles, freezes and read gaps
    stripe_w = 64;
    load_frame("blobs_256x128", "one_octave", 1, 208, 120);
    octave = 0;
    if (tally.failed == 0) run_pass("blobs_208x120");

    // A flush in mid-stream, then the next passes from a window just flushed
    if (tally.failed == 0) cut_pass("blobs_208x120", 2000);

    // Octave 3 has stripes of 27 rows, so the last row of each is copied, and octave 2
    // has stripes of 54 rows. Both skip counter values at every stripe start.
    if (tally.failed == 0) begin
      stripe_w = 64;
      load_frame("cloud_1024x256", "one_octave", 4, 1024, 216);
      octave = 3;
      bubble_percent = 10;
      job_percent = 60;
      run_pass("cloud_1024x216");
      if (odd_copies == 0) fail("no stripe of odd height was run");
      octave = 2;
      if (tally.failed == 0) run_pass("cloud_1024x216");
    end

    // Slow readers, so the retention freeze holds the stream
    if (tally.failed == 0) begin
      stripe_w = 128;
      load_frame("noise_128x128", "one_octave", 1, 0, 0);
      octave = 0;
      bubble_percent = 5;
      freeze_percent = 2;
      gap_percent = 85;
      job_percent = 100;
      reads_min = 20;
      reads_max = 40;
      run_pass("noise_128x128");
      if (freeze_req_clocks == 0) fail("the retention freeze was never raised");
    end

    // Throughput: a full stream and readers that never pause
    if (tally.failed == 0) begin
      stripe_w = 64;
      load_frame("blobs_256x128", "one_octave", 1, 0, 0);
      octave = 0;
      bubble_percent = 0;
      freeze_percent = 0;
      gap_percent = 0;
      job_percent = 100;
      reads_min = 36;
      reads_max = 36;
      stream_request_clocks = 0;
      stream_reads = 0;
      stream_held_clocks = 0;
      run_pass("throughput blobs_256x128");
      reads_per_clock = real'(stream_reads) / real'(stream_request_clocks);
      held_share = real'(stream_held_clocks) / real'(stream_request_clocks);
      $display(
          "tb_skr_window: throughput %0.3f reads per clock, bank stage held %0.2f%% of %0d clocks with a request while pairs stream",
          reads_per_clock, 100.0 * held_share, stream_request_clocks);
      if (reads_per_clock < 0.95) fail("reads are held too often");
    end

    // Reads over all 16 banks every clock, so writes get in only by winning
    if (tally.failed == 0) begin
      stripe_w = 64;
      load_frame("noise_128x128", "one_octave", 1, 0, 0);
      octave = 0;
      hammer = 1;
      reads_min = MAX_READS;
      reads_max = MAX_READS;
      stream_request_clocks = 0;
      stream_reads = 0;
      stream_held_clocks = 0;
      run_pass("all banks noise_128x128");
      $display(
          "tb_skr_window: all-bank reads, %0.3f reads per clock, bank stage held %0d of %0d clocks while pairs stream",
          real'(stream_reads) / real'(stream_request_clocks), stream_held_clocks,
          stream_request_clocks);
      if (stream_held_clocks == 0) fail("no write won over a read");
      hammer = 0;
    end

    repeat (20) @(negedge clk);
    if (!idle) fail("the window is not idle at the end");
    if (clamped_reads == 0) fail("no read was clamped to the octave");
    if (repeated_reads == 0) fail("no read repeated a point");
    $display("tb_skr_window: read latency %0d to %0d clocks", latency_min, latency_max);
    $display(
        "tb_skr_window: %0d reads, %0d clamped, %0d with repeated points, %0d copied last rows, freeze requested %0d clocks, bank stage held %0d clocks",
        reads_accepted, clamped_reads, repeated_reads, odd_copies, freeze_req_clocks, held_clocks);
    tally.report();
    $finish;
  end

endmodule
