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

  typedef enum logic [3:0] {
    S_IDLE    = 4'd0,
    S_BEGIN   = 4'd1,
    S_LOAD    = 4'd2,
    S_STRIPES = 4'd3,
    S_DRAIN   = 4'd4,
    S_MERGE   = 4'd5,
    S_STOP    = 4'd6,
    S_FLUSH   = 4'd7,
    S_SETTLE  = 4'd8,
    S_REWIND  = 4'd9
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // START CHECK
  // The check is registered, so a start is decided on the staged copy of the
  // clock before. The register file holds off the settled flag for as long as
  // that copy can differ from the one it captures at the begin pulse.
  logic ring_same;
  cfg_code_e check_code;
  logic checked_r;
  logic ring_same_r;
  logic ring_ready_r;
  cfg_code_e check_code_r;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_r    <= 1'b0;
      ring_same_r  <= 1'b0;
      ring_ready_r <= 1'b0;
      check_code_r <= CFG_OK;
    end else begin
      checked_r    <= 1'b1;
      ring_same_r  <= ring_same;
      ring_ready_r <= ring_same || (i_rd_index == i_wr_index);
      check_code_r <= check_code;
    end
  end

  // STOP REQUESTS
  logic idle;
  logic running;
  logic stopping;
  logic stop_event;

  assign idle = (state_r == S_IDLE);
  assign running = (state_r == S_BEGIN) || (state_r == S_LOAD) || (state_r == S_STRIPES) ||
      (state_r == S_DRAIN) || (state_r == S_MERGE);
  assign stopping = (state_r == S_STOP) || (state_r == S_FLUSH) || (state_r == S_SETTLE) ||
      (state_r == S_REWIND);
  assign stop_event = running && (i_abort || i_rd_error || i_wr_error);

  // START DECISION
  // A start is decided in the clock it arrives when nothing holds it, and an
  // abort in that clock cancels it instead.
  logic pending_r;
  logic held_r;
  logic begin_try;
  logic begin_ok;
  logic refuse;

  assign begin_try = (pending_r || i_start) && idle && checked_r && ring_ready_r &&
      i_staged_settled && !i_abort;
  assign begin_ok = begin_try && (check_code_r == CFG_OK);
  assign refuse = begin_try && (check_code_r != CFG_OK);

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
      held_nxt = !idle;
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
  assign o_drain_wait = pending_r && idle && checked_r && !ring_ready_r;

  // BEGIN AND ERROR FLAGS
  logic begin_r;
  logic ring_clear_r;
  logic refuse_r;
  cfg_code_e refuse_code_r;
  logic [NUM_ERR-1:0] err_set_nxt;
  logic [NUM_ERR-1:0] err_set_r;

  always_comb begin
    err_set_nxt = '0;
    err_set_nxt[ERR_CFG] = refuse;
    err_set_nxt[ERR_AXI_READ] = i_rd_error;
    err_set_nxt[ERR_AXI_WRITE] = i_wr_error;
    err_set_nxt[ERR_START_OVERRUN] = start_overrun;
    err_set_nxt[ERR_ABORTED] = i_abort && !idle;
    err_set_nxt[ERR_HELD_CANCELLED] = cancel || start_dropped;
    err_set_nxt[ERR_STAGE_FULL] = i_stage_full;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      begin_r       <= 1'b0;
      ring_clear_r  <= 1'b0;
      refuse_r      <= 1'b0;
      refuse_code_r <= CFG_OK;
      err_set_r     <= '0;
    end else begin
      begin_r      <= begin_ok;
      ring_clear_r <= begin_ok && !ring_same_r;
      refuse_r     <= refuse;
      if (refuse) refuse_code_r <= check_code_r;
      err_set_r <= err_set_nxt;
    end
  end

  assign o_begin = begin_r;
  assign o_ring_clear = ring_clear_r;
  assign o_refuse = refuse_r;
  assign o_cfg_code = refuse_code_r;
  assign o_err_set = err_set_r;

  // PASS SETTINGS
  // The working copy is captured at the begin pulse, so the settings of a pass
  // are loaded one clock after it, in S_LOAD.
  logic unused_settings;
  logic [1:0] octave_r;
  dim_t octave_w;
  dim_t octave_h;
  logic load;
  logic last_pass_r;
  dim_t frame_w_r;
  dim_t frame_h_r;
  logic bank_r;
  logic base_write_r;
  addr_t base_addr_r;
  logic [23:0] base_pitch_r;

  assign unused_settings = ^{i_cfg.contrast, i_cfg.edge_ratio, i_cfg.budget, i_cfg.stage_base,
                            i_cfg.stage_size};
  assign octave_w = i_cfg.frame_w >> octave_r;
  assign octave_h = i_cfg.frame_h >> octave_r;
  assign load = (state_r == S_LOAD);

  // Every pass but the last writes the base of the next octave.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_pass_r  <= 1'b0;
      frame_w_r    <= '0;
      frame_h_r    <= '0;
      bank_r       <= 1'b0;
      base_write_r <= 1'b0;
      base_addr_r  <= '0;
      base_pitch_r <= '0;
    end else if (load) begin
      last_pass_r  <= (3'(octave_r) == i_cfg.octaves - 3'd1);
      frame_w_r    <= octave_w;
      frame_h_r    <= octave_h;
      bank_r       <= (octave_r != '0);
      base_write_r <= (3'(octave_r) != i_cfg.octaves - 3'd1);
      base_addr_r  <= '0;
      base_pitch_r <= '0;
      for (int octave = 1; octave < MAX_OCTAVES; octave++) begin
        if (32'(octave_r) + 1 == octave) begin
          base_addr_r  <= i_cfg.base_addr[octave];
          base_pitch_r <= i_cfg.base_pitch[octave];
        end
      end
    end
  end

  assign o_octave = octave_r;
  assign o_frame_w = frame_w_r;
  assign o_frame_h = frame_h_r;
  assign o_bank = bank_r;
  assign o_base_write = base_write_r;
  assign o_base_addr = base_addr_r;
  assign o_base_pitch = base_pitch_r;

  // STRIPES
  // The command is a register. The next stripe is formed when the current one
  // is taken, so a command can be taken in every clock. The stripe width is
  // copied in S_LOAD, which keeps the input port out of the adders behind it.
  stripe_cmd_t cmd_r;
  logic cmd_valid_r;
  logic cmd_take;
  dim_t stripe_w;
  dim_t stripe_w_r;
  dim_t next_x0;
  dim_t next_remaining;

  assign stripe_w = DIM_W'(i_cfg.stripe_w);
  assign cmd_take = cmd_valid_r && i_cmd_ready;
  assign next_x0 = cmd_r.x0 + stripe_w_r;
  assign next_remaining = frame_w_r - next_x0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stripe_w_r <= '0;
    else if (load) stripe_w_r <= stripe_w;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r <= '0;
    end else if (load) begin
      cmd_r <= '0;
      if (octave_r == '0) begin
        cmd_r.src_addr <= i_cfg.in_addr;
        cmd_r.src_pitch <= i_cfg.in_pitch;
        cmd_r.fmt <= i_cfg.fmt10 ? FMT_10BIT : FMT_8BIT;
      end else begin
        for (int octave = 1; octave < MAX_OCTAVES; octave++) begin
          if (32'(octave_r) == octave) begin
            cmd_r.src_addr  <= i_cfg.base_addr[octave];
            cmd_r.src_pitch <= i_cfg.base_pitch[octave];
          end
        end
        cmd_r.fmt <= FMT_BASE;
      end
      cmd_r.frame_w <= octave_w;
      cmd_r.frame_h <= octave_h;
      cmd_r.x0 <= '0;
      cmd_r.width <= (octave_w <= stripe_w) ? octave_w : stripe_w;
      cmd_r.last <= (octave_w <= stripe_w);
    end else if (cmd_take) begin
      cmd_r.x0 <= next_x0;
      cmd_r.width <= (next_remaining <= stripe_w_r) ? next_remaining : stripe_w_r;
      cmd_r.last <= (next_remaining <= stripe_w_r);
    end
  end

  assign o_cmd_valid = cmd_valid_r;
  assign o_cmd = cmd_r;

  // IDLE SETTLING
  // A stopped frame waits for the bus units alone, because the front can hold
  // a part of a row that no later input completes. The count starts again in
  // every state, and the clock of the merge start is not quiet, because the
  // merge reads busy only from the clock after it.
  logic quiet;
  logic merge_start_r;
  logic [SETTLE_W-1:0] settle_r;
  logic settled;

  always_comb begin
    case (state_r)
      S_DRAIN, S_SETTLE: quiet = i_bus_idle && i_front_idle;
      S_MERGE: quiet = i_bus_idle && !i_merge_busy && !merge_start_r;
      S_STOP: quiet = i_bus_idle;
      default: quiet = 1'b0;
    endcase
  end

  assign settled = quiet && (settle_r == SETTLE_W'(SETTLE_CLOCKS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !quiet || state_nxt != state_r) settle_r <= '0;
    else if (!settled) settle_r <= settle_r + 1'b1;
  end

  // FRAME STATE
  logic [REWIND_W-1:0] rewind_r;
  logic frame_end;

  always_comb begin
    state_nxt = state_r;
    frame_end = 1'b0;
    case (state_r)
      S_IDLE:   if (begin_ok) state_nxt = S_BEGIN;
      S_BEGIN:  state_nxt = stop_event ? S_STOP : S_LOAD;
      S_LOAD:   state_nxt = stop_event ? S_STOP : S_STRIPES;
      S_STRIPES: begin
        if (stop_event) state_nxt = S_STOP;
        else if (cmd_take && cmd_r.last) state_nxt = S_DRAIN;
      end
      S_DRAIN: begin
        if (stop_event) state_nxt = S_STOP;
        else if (settled) state_nxt = S_MERGE;
      end
      S_MERGE: begin
        if (stop_event) state_nxt = S_STOP;
        else if (settled && last_pass_r) begin
          state_nxt = S_IDLE;
          frame_end = 1'b1;
        end else if (settled) state_nxt = S_LOAD;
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
      state_r     <= S_IDLE;
      octave_r    <= '0;
      rewind_r    <= '0;
      cmd_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (begin_ok) octave_r <= '0;
      else if (state_r == S_MERGE && state_nxt == S_LOAD) octave_r <= octave_r + 1'b1;
      if (state_r == S_REWIND) rewind_r <= rewind_r + 1'b1;
      else rewind_r <= '0;
      cmd_valid_r <= (state_nxt == S_STRIPES);
    end
  end

  assign o_busy = !idle;

  // STOP, FLUSH AND DONE
  // The front and keypoint units are flushed in the one clock of S_FLUSH, once
  // the bus units are idle, so no part of the stopped frame reaches the next
  // one. Every pulse of the stop path comes from a flop, so the stop reaches
  // the units in the clock after its request.
  logic stop_r;
  logic flush_r;
  logic stop_rewind_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r        <= 1'b0;
      flush_r       <= 1'b0;
      stop_rewind_r <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      stop_r <= (state_nxt == S_STOP) || (state_nxt == S_FLUSH) || (state_nxt == S_SETTLE) ||
          (state_nxt == S_REWIND);
      flush_r <= (state_nxt == S_FLUSH);
      stop_rewind_r <= (state_r == S_SETTLE) && (state_nxt == S_REWIND);
      done_r <= frame_end;
    end
  end

  assign o_stop = stop_r;
  assign o_flush = flush_r;
  assign o_stop_rewind = stop_rewind_r;
  assign o_done = done_r;

  // FRONT CYCLES
  // The clocks between two pairs are added when the later pair arrives, so
  // the count runs from the first to the last pair of each pass.
  logic pair_seen_r;
  logic [31:0] gap_r;
  logic [31:0] front_cycles_inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load) begin
      pair_seen_r <= 1'b0;
      gap_r       <= '0;
    end else if (i_pair_taken) begin
      pair_seen_r <= 1'b1;
      gap_r       <= '0;
    end else if (pair_seen_r && gap_r != '1) begin
      gap_r <= gap_r + 32'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) front_cycles_inc_r <= '0;
    else front_cycles_inc_r <= i_pair_taken ? gap_r + 32'd1 : '0;
  end

  assign o_front_cycles_inc = front_cycles_inc_r;

  // MERGE PHASE
  // The phase chooses the bus ports of the merge over those of the stripes. It
  // rises the clock after the merge start and holds through a stop, so the
  // merge's last bursts keep their ports.
  logic pass_start_r;
  logic merge_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_start_r  <= 1'b0;
      merge_start_r <= 1'b0;
    end else begin
      pass_start_r  <= (state_nxt == S_LOAD);
      merge_start_r <= (state_nxt == S_MERGE) && (state_r != S_MERGE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_start_r || done_r) merge_phase_r <= 1'b0;
    else if (merge_start_r) merge_phase_r <= 1'b1;
  end

  assign o_pass_start  = pass_start_r;
  assign o_merge_start = merge_start_r;
  assign o_merge       = (state_r == S_MERGE);
  assign o_merge_phase = merge_phase_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_cmd_valid && !i_cmd_ready && !stop_event |=> o_cmd == $past(
      o_cmd
  ))
  else $error("skr_seq: stripe command changed before it was taken");

  a_cmd_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid |-> (o_cmd.width != '0) && (o_cmd.x0 + o_cmd.width <= o_cmd.frame_w))
  else $error("skr_seq: stripe outside the octave");

  a_begin_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) begin_ok |-> !o_busy)
  else $error("skr_seq: frame began while busy");

  a_idle_nothing_pending_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_REWIND) && frame_end |=> !pending_r)
  else $error("skr_seq: start pending after a stopped frame");

  a_held_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> pending_r)
  else $error("skr_seq: held without a pending start");

  a_merge_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_merge_start |-> $past(
      settled && !stop_event
  ))
  else $error("skr_seq: merge began before the staging phase had settled");

  a_no_cmd_in_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_merge_phase |-> !o_cmd_valid)
  else $error("skr_seq: stripe command in the merge phase");

  a_no_cmd_while_stopping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stopping |-> !o_cmd_valid)
  else $error("skr_seq: stripe command during the stop path");
`endif

endmodule
