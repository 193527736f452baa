// Frame sequencer: pending start, start checks, passes, stripes and the stop path.
module skr_seq
  import skr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Register file
    input  logic                        i_start,
    input  logic                        i_abort,
    input  frame_cfg_t                  i_staged,
    input  logic                        i_staged_format_ok,
    input  logic        [NUM_BANKS-1:0] i_staged_kernels_ok,
    input  logic                        i_staged_settled,
    input  logic        [ AXI_ADDR_W:0] i_stage_end,
    input  logic        [ AXI_ADDR_W:0] i_ring_end,
    input  logic        [ AXI_ADDR_W:0] i_in_end,
    input  logic        [ AXI_ADDR_W:0] i_base_end         [MAX_OCTAVES-1:1],
    input  frame_cfg_t                  i_cfg,
    input  logic        [         15:0] i_rd_index,
    input  logic        [         15:0] i_wr_index,
    output logic                        o_begin,
    output logic                        o_ring_clear,
    output logic                        o_refuse,
    output cfg_code_e                   o_cfg_code,
    output logic                        o_busy,
    output logic                        o_held,
    output logic                        o_drain_wait,
    output logic                        o_done,
    output logic        [  NUM_ERR-1:0] o_err_set,
    // Bus errors
    input  logic                        i_rd_error,
    input  logic                        i_wr_error,
    // Stripe commands
    output logic                        o_cmd_valid,
    input  logic                        i_cmd_ready,
    output stripe_cmd_t                 o_cmd,
    // Pass settings
    output logic        [          1:0] o_octave,
    output dim_t                        o_frame_w,
    output dim_t                        o_frame_h,
    output logic                        o_bank,
    output logic                        o_base_write,
    output addr_t                       o_base_addr,
    output logic        [         23:0] o_base_pitch,
    // Units
    input  logic                        i_bus_idle,
    input  logic                        i_front_idle,
    output logic                        o_flush,
    output logic                        o_stop,
    output logic                        o_stop_rewind,
    // Record merge
    output logic                        o_pass_start,
    output logic                        o_merge_start,
    output logic                        o_merge,
    output logic                        o_merge_phase,
    input  logic                        i_merge_busy,
    input  logic                        i_stage_full,
    // Throughput
    input  logic                        i_pair_taken,
    output logic        [         31:0] o_front_cycles_inc
);

  // A pass ends after every unit has read idle for this many clocks in a row,
  // which covers a sample that is between two units.
  localparam int unsigned SETTLE_CLOCKS = 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CLOCKS + 1);
  // Clocks from the rewind pulse to DONE, for the ring writer to count its drops.
  localparam int unsigned REWIND_CLOCKS = 2;
  localparam int unsigned REWIND_W = $clog2(REWIND_CLOCKS + 1);

  typedef enum logic [2:0] {
    S_IDLE    = 3'd0,
    S_STRIPES = 3'd1,
    S_DRAIN   = 3'd2,
    S_STOP    = 3'd3,
    S_FLUSH   = 3'd4,
    S_SETTLE  = 3'd5,
    S_REWIND  = 3'd6,
    S_MERGE   = 3'd7
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // START CHECK
  logic ring_same;
  cfg_code_e check_code;
  logic pending_r;
  logic held_r;
  logic ring_ready;
  logic begin_try;
  logic begin_ok;

  skr_cfg_check u_check (
      .i_staged    (i_staged),
      .i_format_ok (i_staged_format_ok),
      .i_kernels_ok(i_staged_kernels_ok),
      .i_ring_base (i_cfg.ring_base),
      .i_ring_size (i_cfg.ring_size),
      .i_rd_index  (i_rd_index),
      .i_wr_index  (i_wr_index),
      .i_stage_end (i_stage_end),
      .i_ring_end  (i_ring_end),
      .i_in_end    (i_in_end),
      .i_base_end  (i_base_end),
      .o_ring_same (ring_same),
      .o_code      (check_code)
  );

  // An abort in the clock a start would begin cancels it instead. The overlap
  // checks read range ends that trail the staged registers, so a start waits
  // until the register file reports them settled.
  assign ring_ready = ring_same || (i_rd_index == i_wr_index);
  assign begin_try = pending_r && (state_r == S_IDLE) && ring_ready && i_staged_settled && !i_abort;
  assign begin_ok = begin_try && (check_code == CFG_OK);

  assign o_begin = begin_ok;
  assign o_ring_clear = begin_ok && !ring_same;
  assign o_refuse = begin_try && (check_code != CFG_OK);
  assign o_cfg_code = check_code;
  assign o_drain_wait = pending_r && (state_r == S_IDLE) && !ring_ready;

  // STOP REQUESTS
  logic running;
  logic stopping;
  logic stop_event;

  assign running = (state_r == S_STRIPES) || (state_r == S_DRAIN) || (state_r == S_MERGE);
  assign stopping = (state_r == S_STOP) || (state_r == S_FLUSH) || (state_r == S_SETTLE) ||
      (state_r == S_REWIND);
  assign stop_event = running && (i_abort || i_rd_error || i_wr_error);

  // PENDING START
  // A stop leaves nothing pending, so a start that arrives while the frame
  // stops is cancelled at once.
  logic start_overrun;
  logic cancel;
  logic start_dropped;
  logic pending_nxt;
  logic held_nxt;

  assign start_overrun = i_start && pending_r;
  assign cancel = pending_r && (i_abort || stop_event);
  assign start_dropped = i_start && !pending_r && (stopping || stop_event);

  always_comb begin
    pending_nxt = pending_r;
    held_nxt = held_r;
    if (cancel || begin_try) begin
      pending_nxt = 1'b0;
      held_nxt = 1'b0;
    end else if (i_start && !pending_r && !start_dropped) begin
      pending_nxt = 1'b1;
      held_nxt = (state_r != S_IDLE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      held_r    <= 1'b0;
    end else begin
      pending_r <= pending_nxt;
      held_r    <= held_nxt;
    end
  end

  assign o_held = held_r;

  always_comb begin
    o_err_set = '0;
    o_err_set[ERR_CFG] = o_refuse;
    o_err_set[ERR_AXI_READ] = i_rd_error;
    o_err_set[ERR_AXI_WRITE] = i_wr_error;
    o_err_set[ERR_START_OVERRUN] = start_overrun;
    o_err_set[ERR_ABORTED] = i_abort && (state_r != S_IDLE);
    o_err_set[ERR_HELD_CANCELLED] = cancel || start_dropped;
    o_err_set[ERR_STAGE_FULL] = i_stage_full;
  end

  // PASS SETTINGS
  logic unused_settings;
  logic [1:0] octave_r;
  logic last_pass;

  assign unused_settings = ^{i_cfg.contrast, i_cfg.edge_ratio, i_cfg.budget, i_cfg.stage_base,
                            i_cfg.stage_size};
  assign o_octave = octave_r;
  assign o_frame_w = i_cfg.frame_w >> octave_r;
  assign o_frame_h = i_cfg.frame_h >> octave_r;
  assign o_bank = (octave_r != '0);
  assign last_pass = (3'(octave_r) == i_cfg.octaves - 3'd1);

  // NEXT BASE
  // Every pass but the last writes the base of the next octave.
  always_comb begin
    o_base_write = !last_pass;
    o_base_addr  = '0;
    o_base_pitch = '0;
    for (int octave = 1; octave < MAX_OCTAVES; octave++) begin
      if (32'(octave_r) + 1 == octave) begin
        o_base_addr  = i_cfg.base_addr[octave];
        o_base_pitch = i_cfg.base_pitch[octave];
      end
    end
  end

  // STRIPES
  dim_t x0_r;
  dim_t remaining;
  logic last_stripe;
  logic cmd_take;

  assign remaining = o_frame_w - x0_r;
  assign last_stripe = (remaining <= DIM_W'(i_cfg.stripe_w));
  assign o_cmd_valid = (state_r == S_STRIPES);
  assign cmd_take = o_cmd_valid && i_cmd_ready;

  always_comb begin
    o_cmd = '0;
    if (octave_r == '0) begin
      o_cmd.src_addr = i_cfg.in_addr;
      o_cmd.src_pitch = i_cfg.in_pitch;
      o_cmd.fmt = i_cfg.fmt10 ? FMT_10BIT : FMT_8BIT;
    end else begin
      for (int octave = 1; octave < MAX_OCTAVES; octave++) begin
        if (32'(octave_r) == octave) begin
          o_cmd.src_addr  = i_cfg.base_addr[octave];
          o_cmd.src_pitch = i_cfg.base_pitch[octave];
        end
      end
      o_cmd.fmt = FMT_BASE;
    end
    o_cmd.frame_w = o_frame_w;
    o_cmd.frame_h = o_frame_h;
    o_cmd.x0 = x0_r;
    o_cmd.width = last_stripe ? remaining : DIM_W'(i_cfg.stripe_w);
    o_cmd.last = last_stripe;
  end

  // IDLE SETTLING
  // A stopped frame waits for the bus units alone, because the front can hold
  // a part of a row that no later input completes.
  logic quiet;
  logic [SETTLE_W-1:0] settle_r;
  logic settled;

  always_comb begin
    case (state_r)
      S_DRAIN, S_SETTLE: quiet = i_bus_idle && i_front_idle;
      S_MERGE: quiet = i_bus_idle && !i_merge_busy;
      S_STOP: quiet = i_bus_idle;
      default: quiet = 1'b0;
    endcase
  end

  assign settled = quiet && (settle_r == SETTLE_W'(SETTLE_CLOCKS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !quiet) settle_r <= '0;
    else if (!settled) settle_r <= settle_r + 1'b1;
  end

  // FRAME STATE
  logic [REWIND_W-1:0] rewind_r;
  logic frame_end;

  always_comb begin
    state_nxt = state_r;
    frame_end = 1'b0;
    case (state_r)
      S_IDLE:   if (begin_ok) state_nxt = S_STRIPES;
      S_STRIPES: begin
        if (stop_event) state_nxt = S_STOP;
        else if (cmd_take && last_stripe) state_nxt = S_DRAIN;
      end
      S_DRAIN: begin
        if (stop_event) state_nxt = S_STOP;
        else if (settled) state_nxt = S_MERGE;
      end
      S_MERGE: begin
        if (stop_event) state_nxt = S_STOP;
        else if (settled && last_pass) begin
          state_nxt = S_IDLE;
          frame_end = 1'b1;
        end else if (settled) state_nxt = S_STRIPES;
      end
      S_STOP:   if (settled) state_nxt = S_FLUSH;
      S_FLUSH:  state_nxt = S_SETTLE;
      S_SETTLE: if (settled) state_nxt = S_REWIND;
      S_REWIND: begin
        if (rewind_r == REWIND_W'(REWIND_CLOCKS)) begin
          state_nxt = S_IDLE;
          frame_end = 1'b1;
        end
      end
      default:  state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= S_IDLE;
      octave_r <= '0;
      x0_r     <= '0;
      rewind_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (begin_ok) octave_r <= '0;
      else if (state_r == S_MERGE && state_nxt == S_STRIPES) octave_r <= octave_r + 1'b1;
      if (state_nxt == S_STRIPES && state_r != S_STRIPES) x0_r <= '0;
      else if (cmd_take) x0_r <= x0_r + DIM_W'(i_cfg.stripe_w);
      if (state_r == S_REWIND) rewind_r <= rewind_r + 1'b1;
      else rewind_r <= '0;
    end
  end

  assign o_busy = (state_r != S_IDLE);
  assign o_done = frame_end;
  // The stop reaches the units in the clock of the request, so no burst starts after it.
  assign o_stop = stopping || stop_event;
  assign o_stop_rewind = (state_r == S_SETTLE) && settled;

  // FLUSH
  // The front and keypoint units are flushed in the one clock of S_FLUSH, once
  // the bus units are idle, so no part of the stopped frame reaches the next
  // one. The pulse comes from a flop because it reaches the control state of
  // every one of those units.
  logic flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flush_r <= 1'b0;
    else flush_r <= (state_nxt == S_FLUSH);
  end

  assign o_flush = flush_r;

  // FRONT CYCLES
  // The clocks between two pairs are added when the later pair arrives, so
  // the count runs from the first to the last pair of each pass.
  logic pass_start;
  logic pair_seen_r;
  logic [31:0] gap_r;

  assign pass_start = (state_nxt == S_STRIPES) && (state_r != S_STRIPES);
  assign o_front_cycles_inc = i_pair_taken ? gap_r + 32'd1 : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_start) begin
      pair_seen_r <= 1'b0;
      gap_r       <= '0;
    end else if (i_pair_taken) begin
      pair_seen_r <= 1'b1;
      gap_r       <= '0;
    end else if (pair_seen_r && gap_r != '1) begin
      gap_r <= gap_r + 32'd1;
    end
  end

  // MERGE PHASE
  // The phase chooses the bus ports of the merge over those of the stripes. It
  // holds through a stop, so the merge's last bursts keep their ports.
  logic merge_phase_r;

  assign o_pass_start  = pass_start;
  assign o_merge_start = (state_nxt == S_MERGE) && (state_r != S_MERGE);
  assign o_merge       = (state_r == S_MERGE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_start || frame_end) merge_phase_r <= 1'b0;
    else if (o_merge_start) merge_phase_r <= 1'b1;
  end

  assign o_merge_phase = merge_phase_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && !i_cmd_ready && !stop_event |=> o_cmd == $past(
      o_cmd
  ))
  else $error("skr_seq: stripe command changed before it was taken");

  a_cmd_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid |-> (o_cmd.width != '0) && (o_cmd.x0 + o_cmd.width <= o_cmd.frame_w))
  else $error("skr_seq: stripe outside the octave");

  a_begin_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_begin |-> !o_busy)
  else $error("skr_seq: frame began while busy");

  a_idle_nothing_pending_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_REWIND) && o_done |=> !pending_r)
  else $error("skr_seq: start pending after a stopped frame");

  a_held_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> pending_r)
  else $error("skr_seq: held without a pending start");

  a_merge_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_merge_start |-> settled && !stop_event)
  else $error("skr_seq: merge began before the staging phase had settled");

  a_no_cmd_in_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_merge_phase |-> !o_cmd_valid)
  else $error("skr_seq: stripe command in the merge phase");

  a_no_cmd_while_stopping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stopping |-> !o_cmd_valid)
  else $error("skr_seq: stripe command during the stop path");
`endif

endmodule
