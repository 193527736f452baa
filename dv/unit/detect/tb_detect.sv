// Unit testbench of the detector against the candidates of the NumPy model.
module tb_detect;

  import skr_pkg::*;

  localparam int unsigned MAX_PAIRS = 16384;
  localparam int unsigned MAX_CANDS = 4096;
  localparam int unsigned MAX_PASSES = 8;
  localparam int unsigned TIMEOUT = 400000;
  localparam int unsigned ROUNDS = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #5 clk = ~clk;

  // CASE FILES
  gauss_pair_t stream[MAX_PAIRS];
  cand_t expected[MAX_CANDS];
  int pass_octave[MAX_PASSES];
  int pass_w[MAX_PASSES];
  int pass_h[MAX_PASSES];
  int pass_contrast[MAX_PASSES];
  int pass_pairs[MAX_PASSES];
  int pass_cands[MAX_PASSES];
  int num_passes;

  task automatic load_case();
    string path;
    int fd;
    int count;
    int total_pairs;
    int total_cands;
    if (!$value$plusargs("case=%s", path)) $fatal(1, "tb_detect: +case=DIR is required");
    fd = $fopen({path, "/passes.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_detect: cannot open %s/passes.txt", path);
    num_passes = 0;
    while (num_passes < MAX_PASSES && $fscanf(
        fd,
        "%d %d %d %d %d %d\n",
        pass_octave[num_passes],
        pass_w[num_passes],
        pass_h[num_passes],
        pass_contrast[num_passes],
        pass_pairs[num_passes],
        pass_cands[num_passes]
    ) == 6) begin
      num_passes++;
    end
    $fclose(fd);
    fd = $fopen({path, "/stream.hex"}, "r");
    if (fd == 0) $fatal(1, "tb_detect: cannot open %s/stream.hex", path);
    count = 0;
    while (count < MAX_PAIRS && $fscanf(fd, "%h\n", stream[count]) == 1) count++;
    $fclose(fd);
    total_pairs = 0;
    for (int pass = 0; pass < num_passes; pass++) total_pairs += pass_pairs[pass];
    if (count != total_pairs)
      $fatal(1, "tb_detect: %0d pairs read, %0d listed", count, total_pairs);
    fd = $fopen({path, "/expect.hex"}, "r");
    if (fd == 0) $fatal(1, "tb_detect: cannot open %s/expect.hex", path);
    count = 0;
    while (count < MAX_CANDS && $fscanf(fd, "%h\n", expected[count]) == 1) count++;
    $fclose(fd);
    total_cands = 0;
    for (int pass = 0; pass < num_passes; pass++) total_cands += pass_cands[pass];
    if (count != total_cands)
      $fatal(1, "tb_detect: %0d candidates read, %0d listed", count, total_cands);
    $display("tb_detect: %0d passes, %0d pairs, %0d candidates expected", num_passes, total_pairs,
             count);
  endtask

  // DUT
  logic freeze;
  dim_t frame_w;
  dim_t frame_h;
  logic [1:0] octave;
  logic [15:0] contrast;
  logic g_valid;
  gauss_pair_t g;
  logic freeze_req;
  logic cand_pulse;
  logic idle;
  logic cand_valid;
  cand_t cand;
  logic cand_ready;

  skr_detect u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_freeze    (freeze),
      .i_frame_w   (frame_w),
      .i_frame_h   (frame_h),
      .i_octave    (octave),
      .i_contrast  (contrast),
      .i_g_valid   (g_valid),
      .i_g         (g),
      .o_freeze_req(freeze_req),
      .o_cand_pulse(cand_pulse),
      .o_idle      (idle),
      .o_cand_valid(cand_valid),
      .o_cand      (cand),
      .i_cand_ready(cand_ready)
  );

  // FREEZE NETWORK
  // Two registers as in the front, with random requests of other units ORed in.
  logic other_req;
  logic freeze_any_r;
  logic freeze_r;
  int   other_percent;

  always @(posedge clk) begin
    if (!rst_n) begin
      freeze_any_r <= 1'b0;
      freeze_r     <= 1'b0;
    end else begin
      freeze_any_r <= freeze_req || other_req;
      freeze_r     <= freeze_any_r;
    end
  end

  assign freeze = freeze_r;

  // PRODUCER
  // The filter bank is flushed with the detector, so its output falls at once.
  int bubble_percent;
  int pair_index;
  int pair_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      g_valid   <= 1'b0;
      g         <= '0;
      other_req <= 1'b0;
    end else begin
      other_req <= ($urandom_range(99) < other_percent);
      if (flush) begin
        g_valid <= 1'b0;
        g       <= '0;
      end else if (!freeze) begin
        if (pair_index < pair_end && $urandom_range(99) >= bubble_percent) begin
          g_valid <= 1'b1;
          g <= stream[pair_index];
          pair_index <= pair_index + 1;
        end else begin
          g_valid <= 1'b0;
          g <= '0;
        end
      end
    end
  end

  // CONSUMER
  int ready_percent;
  int cand_index;
  int errors;
  int pulses;
  bit verbose;

  initial verbose = $test$plusargs("verbose");

  // A candidate passes in the clock after a ready, as the refiner gives it.
  logic cand_ready_prev;

  always @(posedge clk) begin
    if (!rst_n) cand_ready <= 1'b0;
    else cand_ready <= ($urandom_range(99) < ready_percent);
    if (!rst_n || flush) cand_ready_prev <= 1'b0;
    else cand_ready_prev <= cand_ready;
  end

  always @(posedge clk) begin
    if (rst_n && cand_pulse) pulses <= pulses + 1;
    if (rst_n && cand_valid && cand_ready_prev) begin
      if (verbose)
        $display(
            "tb_detect: took octave %0d level %0d (%0d, %0d)",
            cand.octave,
            cand.level,
            cand.x,
            cand.y
        );
      if (cand !== expected[cand_index]) begin
        errors <= errors + 1;
        if (errors < 10) begin
          $error(
              "tb_detect: candidate %0d is octave %0d level %0d (%0d, %0d), expected %0d %0d (%0d, %0d)%s",
              cand_index, cand.octave, cand.level, cand.x, cand.y, expected[cand_index].octave,
              expected[cand_index].level, expected[cand_index].x, expected[cand_index].y,
              (cand.box != expected[cand_index].box) ? ", box differs" : "");
        end
      end
      cand_index <= cand_index + 1;
    end
  end

  // MONITORS
  // Each case must reach a pair with several candidates at capture, a detector freeze
  // for it and a nearly full queue.
  int   max_per_pair;
  int   frozen_clocks;
  int   multi_freezes;
  int   room_low_clocks;
  logic queue_room_low;
  logic several_at_capture;

  assign queue_room_low = u_dut.queue_room_low;
  assign several_at_capture = ($countones(u_dut.pend) > 1);

  always @(posedge clk) begin
    if (rst_n && freeze) frozen_clocks <= frozen_clocks + 1;
    if (rst_n && $countones(u_dut.pend) > max_per_pair) max_per_pair <= $countones(u_dut.pend);
    if (rst_n && freeze && several_at_capture) multi_freezes <= multi_freezes + 1;
    if (rst_n && queue_room_low) room_low_clocks <= room_low_clocks + 1;
    if (rst_n && idle && (cand_valid || u_dut.pend != '0))
      $error("tb_detect: idle with a candidate");
  end

  // FLUSH IN MID-TRAFFIC
  // Half of a pass goes in, then a flush with a pair on the input. The detector must be
  // idle with an empty queue in the next clock.
  int cuts_with_queue;

  task automatic cut_pass(input int first_pair, input int first_cand, input int pairs);
    int clocks;
    cand_index <= first_cand;
    pair_index <= first_pair;
    pair_end   <= first_pair + pairs;
    @(posedge clk);
    clocks = 0;
    while (pair_index < first_pair + pairs / 2 && clocks < TIMEOUT) begin
      @(posedge clk);
      clocks++;
    end
    if (idle) begin
      $error("tb_detect: idle when the flush was given");
      errors++;
    end
    if (!u_dut.queue_empty) cuts_with_queue++;
    flush <= 1'b1;
    pair_end <= pair_index;
    @(posedge clk);
    flush <= 1'b0;
    @(posedge clk);
    if (!idle || cand_valid || freeze_req || u_dut.pend != '0) begin
      $error("tb_detect: not idle in the clock after the flush");
      errors++;
    end
    repeat (4) @(posedge clk);
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int first_pair;
    int first_cand;
    int clocks;
    string mode;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_case();

    pair_index = 0;
    pair_end = 0;
    cand_index = 0;
    errors = 0;
    pulses = 0;
    max_per_pair = 0;
    frozen_clocks = 0;
    multi_freezes = 0;
    room_low_clocks = 0;
    cuts_with_queue = 0;
    bubble_percent = 0;
    other_percent = 0;
    ready_percent = 100;
    frame_w = '0;
    frame_h = '0;
    octave = '0;
    contrast = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int run = 0; run < ROUNDS * num_passes; run++) begin
      automatic int pass = run % num_passes;
      automatic int round = run / num_passes;
      // Rounds: streaming, then bubbles with other freezes and a slow head, then a head so
      // slow that the queue fills.
      bubble_percent = (round == 0) ? 0 : (round == 1) ? 30 : 10;
      other_percent = (round == 0) ? 0 : (round == 1) ? 10 : 5;
      ready_percent = (round == 0) ? 100 : (round == 1) ? 4 : 1;
      mode = (round == 0) ? "streaming" : (round == 1) ? "bubbles, freezes, slow head" : "full queue";
      first_pair = 0;
      first_cand = 0;
      for (int earlier = 0; earlier < pass; earlier++) begin
        first_pair += pass_pairs[earlier];
        first_cand += pass_cands[earlier];
      end
      @(posedge clk);
      frame_w  <= dim_t'(pass_w[pass]);
      frame_h  <= dim_t'(pass_h[pass]);
      octave   <= 2'(pass_octave[pass]);
      contrast <= 16'(pass_contrast[pass]);
      repeat (4) @(posedge clk);
      if (round == 1) cut_pass(first_pair, first_cand, pass_pairs[pass]);
      pulses <= 0;
      cand_index <= first_cand;
      pair_index <= first_pair;
      pair_end <= first_pair + pass_pairs[pass];
      @(posedge clk);
      clocks = 0;
      while ((pair_index < pair_end || !idle || cand_index < first_cand + pass_cands[pass]) &&
             clocks < TIMEOUT) begin
        @(posedge clk);
        clocks++;
      end
      repeat (20) @(posedge clk);
      if (clocks >= TIMEOUT) begin
        $error("tb_detect: pass %0d timed out at pair %0d, candidate %0d", pass, pair_index,
               cand_index);
        errors++;
      end
      if (!idle) begin
        $error("tb_detect: not idle after pass %0d", pass);
        errors++;
      end
      if (pulses != pass_cands[pass] || cand_index != first_cand + pass_cands[pass]) begin
        $error("tb_detect: pass %0d gave %0d pulses and %0d candidates, expected %0d", pass,
               pulses, cand_index - first_cand, pass_cands[pass]);
        errors++;
      end
      $display("tb_detect: pass %0d (%s) %0d candidates in %0d clocks", pass, mode,
               cand_index - first_cand, clocks);
    end

    $display(
        "tb_detect: most candidates at capture %0d, frozen clocks %0d, %0d with several at capture, %0d with the queue nearly full",
        max_per_pair, frozen_clocks, multi_freezes, room_low_clocks);
    $display("tb_detect: %0d flushes with candidates queued", cuts_with_queue);
    if (cuts_with_queue == 0) begin
      $error("tb_detect: no flush met a queued candidate");
      errors++;
    end
    if (max_per_pair < 2 || multi_freezes == 0 || room_low_clocks == 0) begin
      $error(
          "tb_detect: the case did not reach several candidates at capture and a nearly full queue");
      errors++;
    end
    if (errors == 0) $display("tb_detect: PASS");
    else $error("tb_detect: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
