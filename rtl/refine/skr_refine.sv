// Keypoint refiner: one fit per clock, one relocation, results in candidate order.
module skr_refine
  import skr_pkg::*;
  import skr_refine_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    input  logic        [      15:0] i_contrast,    // T_c, held while a candidate is inside
    input  logic        [EDGE_W-1:0] i_edge_ratio,  // E, held likewise
    input  logic                     i_cand_valid,
    input  cand_t                    i_cand,
    output logic                     o_cand_ready,
    output logic                     o_res_valid,
    input  logic                     i_res_ready,
    output refine_res_t              o_res,
    output logic                     o_idle         // no candidate or result inside
);

  localparam int unsigned RES_W = $bits(refine_res_t);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned USED_W = SLOT_W + 1;
  localparam logic [USED_W-1:0] ALL_SLOTS = USED_W'(NUM_SLOTS);
  localparam int unsigned CENTRE = BOX / 2;

  // SLOTS
  // Every candidate owns a slot from its acceptance until its result is read, and
  // slots are handed out and read in candidate order.
  slot_t tail_r;
  slot_t head_r;
  logic [USED_W-1:0] used_r;
  logic [NUM_SLOTS-1:0] done_r;
  logic accept;
  logic relocate;
  logic relocate_r;  // first fit that moves within the level range
  logic reissue_r;
  fit_tag_t reissue_tag_r;
  logic res_rd_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tail_r <= '0;
      head_r <= '0;
      used_r <= '0;
    end else begin
      if (accept) tail_r <= tail_r + 1'b1;
      if (res_rd_en) head_r <= head_r + 1'b1;
      if (accept && !res_rd_en) used_r <= used_r + 1'b1;
      if (!accept && res_rd_en) used_r <= used_r - 1'b1;
    end
  end

  // CANDIDATE READY
  // o_cand_ready is decided a clock ahead and registered by the queue as well, so a
  // candidate passes in the clock after a ready. Its slot is counted for the two readies
  // still open, and no ready is given for the clock in which a second fit issues.
  logic ready_r;
  logic ready_prev_r;
  logic ready_nxt;
  logic [USED_W:0] used_open;

  assign used_open = (USED_W + 1)'(used_r) + (USED_W + 1)'(ready_r) + (USED_W + 1)'(ready_prev_r);
  assign ready_nxt = !relocate && (used_open < (USED_W + 1)'(NUM_SLOTS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ready_r      <= 1'b1;  // an empty refiner has room
      ready_prev_r <= 1'b0;
    end else begin
      ready_r      <= ready_nxt;
      ready_prev_r <= ready_r;
    end
  end

  assign o_cand_ready = ready_r;
  assign accept = i_cand_valid && ready_prev_r;

  // SNAPSHOT STORE
  // A snapshot is read SNAPSHOT_AGE clocks after acceptance, one clock after its first
  // fit leaves, so fewer entries than slots suffice and the store is addressed by the
  // low slot bits. It is written a clock after acceptance from a register, which keeps
  // the candidate port off the macros.
  localparam int unsigned SNAPSHOT_AGE = FIT_LATENCY + 2;

  logic snap_valid_r;
  logic [SNAPSHOT_ADDR_W-1:0] snap_addr_r;
  snapshot_t snap_r;
  fit_tag_t fitted_tag_r;
  snapshot_t stored;
  dog_box_t stored_box;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) snap_valid_r <= 1'b0;
    else snap_valid_r <= accept;
  end

  always_ff @(posedge i_clk) begin
    snap_addr_r <= tail_r[SNAPSHOT_ADDR_W-1:0];
    snap_r      <= snapshot_of(i_cand.box);
  end

  skr_ram_1r1w #(
      .DEPTH(SNAPSHOT_DEPTH),
      .WIDTH($bits(snapshot_t))
  ) u_snapshots (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (relocate_r),
      .i_rd_addr(fitted_tag_r.slot[SNAPSHOT_ADDR_W-1:0]),
      .o_rd_data(stored),
      .i_wr_en  (snap_valid_r),
      .i_wr_addr(snap_addr_r),
      .i_wr_data(snap_r)
  );

  assign stored_box = box_of(stored);

  // ISSUE
  // A second fit takes the clock after its snapshot read, and no candidate is accepted then.
  stencil_t issue_stencil;
  fit_tag_t issue_tag;
  logic issue_valid_r;
  stencil_t issue_stencil_r;
  fit_tag_t issue_tag_r;

  always_comb begin
    if (reissue_r) begin
      issue_stencil = stencil_at(stored_box, reissue_tag_r.move);
      issue_tag = reissue_tag_r;
    end else begin
      issue_stencil = stencil_at(i_cand.box, '0);
      issue_tag.slot = tail_r;
      issue_tag.second = 1'b0;
      issue_tag.reissued = 1'b0;
      issue_tag.move = '0;
      issue_tag.minimum = i_cand.box[CENTRE][CENTRE][CENTRE][DOG_W-1];
      issue_tag.octave = i_cand.octave;
      issue_tag.level = i_cand.level;
      issue_tag.y = i_cand.y;
      issue_tag.x = i_cand.x;
    end
    issue_tag.centre = issue_stencil.centre;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) issue_valid_r <= 1'b0;
    else issue_valid_r <= reissue_r || accept;
  end

  always_ff @(posedge i_clk) begin
    issue_stencil_r <= issue_stencil;
    issue_tag_r     <= issue_tag;
  end

  // FIT
  logic fit_valid;
  logic fit_singular;
  logic fit_edge;
  offset_t [AXES-1:0] fit_offset;
  grad_t [AXES-1:0] fit_grad;
  fit_tag_t tag_delay_r[FIT_LATENCY];
  logic [FIT_LATENCY-1:0] tag_valid_r;

  skr_refine_fit u_fit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_edge_ratio(i_edge_ratio),
      .i_valid     (issue_valid_r),
      .i_stencil   (issue_stencil_r),
      .o_valid     (fit_valid),
      .o_singular  (fit_singular),
      .o_edge      (fit_edge),
      .o_offset    (fit_offset),
      .o_grad      (fit_grad)
  );

  always_ff @(posedge i_clk) begin
    tag_delay_r[0] <= issue_tag_r;
    for (int stage = 1; stage < FIT_LATENCY; stage++) tag_delay_r[stage] <= tag_delay_r[stage-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) tag_valid_r <= '0;
    else tag_valid_r <= {tag_valid_r[FIT_LATENCY-2:0], issue_valid_r};
  end

  // RELOCATION
  // The move and the level range test are registered before the decision, which
  // keeps the fit's offsets off the wide snapshot read enable. The snapshot read and
  // the second fit therefore follow the first fit by two clocks.
  fit_tag_t fit_tag;
  move_vec_t fit_step;
  logic signed [3:0] fit_new_level;
  logic fit_in_range;
  logic fitted_valid_r;
  logic fitted_singular_r;
  logic fitted_edge_r;
  move_vec_t fitted_step_r;
  offset_t [AXES-1:0] fitted_offset_r;
  grad_t [AXES-1:0] fitted_grad_r;
  fit_tag_t resp_tag;

  always_comb begin
    for (int axis = 0; axis < AXES; axis++) fit_step[axis] = move_of(fit_offset[axis]);
  end

  assign fit_tag = tag_delay_r[FIT_LATENCY-1];
  assign fit_new_level = $signed({2'b00, fit_tag.level}) + 4'(fit_step[AXIS_S]);
  assign fit_in_range = (fit_new_level >= 4'sd1) && (fit_new_level <= 4'sd3);

  assign relocate = fit_valid && !fit_tag.second && !fit_singular && (fit_step != '0) && fit_in_range;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fitted_valid_r <= 1'b0;
      relocate_r     <= 1'b0;
    end else begin
      fitted_valid_r <= fit_valid;
      relocate_r     <= relocate;
    end
  end

  always_ff @(posedge i_clk) begin
    fitted_tag_r      <= fit_tag;
    fitted_singular_r <= fit_singular;
    fitted_edge_r     <= fit_edge;
    fitted_step_r     <= fit_step;
    fitted_offset_r   <= fit_offset;
    fitted_grad_r     <= fit_grad;
  end

  always_comb begin
    resp_tag = fitted_tag_r;
    resp_tag.reissued = relocate_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) reissue_r <= 1'b0;
    else reissue_r <= relocate_r;
  end

  always_ff @(posedge i_clk) begin
    reissue_tag_r        <= fitted_tag_r;
    reissue_tag_r.second <= 1'b1;
    reissue_tag_r.move   <= fitted_step_r;
  end

  // RESPONSE
  logic exit_valid;
  fit_tag_t exit_tag;
  logic exit_singular;
  logic exit_edge;
  logic exit_contrast;
  move_vec_t exit_step;
  offset_t [AXES-1:0] exit_offset;
  resp_t exit_response;
  logic [15:0] exit_scale;
  logic [23:0] exit_y;
  logic [23:0] exit_x;
  dim_t exit_y_fit;
  dim_t exit_x_fit;
  logic [1:0] exit_level;

  skr_refine_resp u_resp (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_contrast(i_contrast),
      .i_valid   (fitted_valid_r),
      .i_tag     (resp_tag),
      .i_singular(fitted_singular_r),
      .i_edge    (fitted_edge_r),
      .i_offset  (fitted_offset_r),
      .i_grad    (fitted_grad_r),
      .o_valid   (exit_valid),
      .o_tag     (exit_tag),
      .o_singular(exit_singular),
      .o_edge    (exit_edge),
      .o_contrast(exit_contrast),
      .o_step    (exit_step),
      .o_offset  (exit_offset),
      .o_response(exit_response),
      .o_scale   (exit_scale),
      .o_y       (exit_y),
      .o_x       (exit_x),
      .o_y_fit   (exit_y_fit),
      .o_x_fit   (exit_x_fit),
      .o_level   (exit_level)
  );

  // EXIT
  // A first fit that moved inside the level range leaves no result, because its second fit will.
  logic exit_moved;
  logic exit_write;
  refine_outcome_e exit_outcome;
  refine_res_t exit_res;

  assign exit_moved = (exit_step != '0);
  assign exit_write = exit_valid && !exit_tag.reissued;

  always_comb begin
    if (exit_singular) exit_outcome = REFINE_SINGULAR;
    else if (exit_moved) exit_outcome = REFINE_UNSTABLE;
    else if (exit_contrast) exit_outcome = REFINE_CONTRAST;
    else if (exit_edge) exit_outcome = REFINE_EDGE;
    else exit_outcome = REFINE_ACCEPTED;
  end

  always_comb begin
    exit_res.outcome      = exit_outcome;
    exit_res.level_det    = exit_tag.level;
    exit_res.kp.octave    = exit_tag.octave;
    exit_res.kp.level     = exit_level;
    exit_res.kp.x_det     = exit_tag.x;
    exit_res.kp.y_det     = exit_tag.y;
    exit_res.kp.x_fin     = exit_x_fit;
    exit_res.kp.y_fin     = exit_y_fit;
    exit_res.kp.offset_x  = exit_offset[AXIS_X];
    exit_res.kp.offset_y  = exit_offset[AXIS_Y];
    exit_res.kp.offset_s  = exit_offset[AXIS_S];
    exit_res.kp.x         = exit_x;
    exit_res.kp.y         = exit_y;
    exit_res.kp.scale     = exit_scale;
    exit_res.kp.response  = exit_response;
    exit_res.kp.minimum   = exit_tag.minimum;
    exit_res.kp.relocated = exit_tag.second || (exit_moved && !exit_singular);
  end

  // RESULT STORE
  logic [RES_W-1:0] res_rd_bits;
  logic res_pending_r;
  logic out_full;
  logic out_empty;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_pop;

  skr_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(RES_W)
  ) u_results (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (res_rd_en),
      .i_rd_addr(head_r),
      .o_rd_data(res_rd_bits),
      .i_wr_en  (exit_write),
      .i_wr_addr(exit_tag.slot),
      .i_wr_data(exit_res)
  );

  assign res_rd_en = done_r[head_r] && ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(res_pending_r)
      < (OUT_COUNT_W + 1)'(OUT_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      done_r        <= '0;
      res_pending_r <= 1'b0;
    end else begin
      if (exit_write) done_r[exit_tag.slot] <= 1'b1;
      if (res_rd_en) done_r[head_r] <= 1'b0;
      res_pending_r <= res_rd_en;
    end
  end

  // OUTPUT
  assign out_pop = o_res_valid && i_res_ready;

  skr_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(RES_W)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (res_pending_r),
      .i_data (res_rd_bits),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (o_res),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign o_res_valid = !out_empty;
  assign o_idle = (used_r == '0) && !res_pending_r && out_empty;

  // STENCIL
  // Each axis picks its entry from constant indices, so a move outside -1 to 1 reads
  // the unmoved entry and no index can pass the end of the box.
  function automatic dog_t sample (dog_box_t box, move_vec_t move, int dx, int dy, int dk);
    dog_t [BOX-1:0][BOX-1:0] plane;
    dog_t [BOX-1:0] line;
    dog_t value;
    case (move[AXIS_S])
      -2'sd1:  plane = box[CENTRE-1+dk];
      2'sd1:   plane = box[CENTRE+1+dk];
      default: plane = box[CENTRE+dk];
    endcase
    case (move[AXIS_Y])
      -2'sd1:  line = plane[CENTRE-1+dy];
      2'sd1:   line = plane[CENTRE+1+dy];
      default: line = plane[CENTRE+dy];
    endcase
    case (move[AXIS_X])
      -2'sd1:  value = line[CENTRE-1+dx];
      2'sd1:   value = line[CENTRE+1+dx];
      default: value = line[CENTRE+dx];
    endcase
    return value;
  endfunction

  function automatic stencil_t stencil_at(dog_box_t box, move_vec_t move);
    stencil_t stencil;
    stencil.centre = sample (box, move, 0, 0, 0);
    stencil.plus[AXIS_X] = sample (box, move, 1, 0, 0);
    stencil.minus[AXIS_X] = sample (box, move, -1, 0, 0);
    stencil.plus[AXIS_Y] = sample (box, move, 0, 1, 0);
    stencil.minus[AXIS_Y] = sample (box, move, 0, -1, 0);
    stencil.plus[AXIS_S] = sample (box, move, 0, 0, 1);
    stencil.minus[AXIS_S] = sample (box, move, 0, 0, -1);
    stencil.corner[PAIR_XY] = {
      sample (box, move, -1, -1, 0),
      sample (box, move, -1, 1, 0),
      sample (box, move, 1, -1, 0),
      sample (box, move, 1, 1, 0)
    };
    stencil.corner[PAIR_XS] = {
      sample (box, move, -1, 0, -1),
      sample (box, move, -1, 0, 1),
      sample (box, move, 1, 0, -1),
      sample (box, move, 1, 0, 1)
    };
    stencil.corner[PAIR_YS] = {
      sample (box, move, 0, -1, -1),
      sample (box, move, 0, -1, 1),
      sample (box, move, 0, 1, -1),
      sample (box, move, 0, 1, 1)
    };
    return stencil;
  endfunction

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SLOT_W-1:0] exit_age;

  assign exit_age = exit_tag.slot - head_r;

  a_cand_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_cand_valid && !accept && i_rst_n && !i_flush |=> i_cand_valid && $stable(
      i_cand
  ))
  else $error("skr_refine: candidate changed while waiting");

  a_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      accept |-> !reissue_r && (used_r < ALL_SLOTS))
  else $error("skr_refine: candidate accepted without an issue clock or a slot");

  a_res_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_res_valid && !i_res_ready && i_rst_n && !i_flush |=> o_res_valid && $stable(
      o_res
  ))
  else $error("skr_refine: result changed while waiting");

  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) used_r <= ALL_SLOTS)
  else $error("skr_refine: slot count overflow");

  a_exit_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      exit_valid |-> (USED_W'(exit_age) < used_r) && !done_r[exit_tag.slot])
  else $error("skr_refine: fit of a slot that is free or already resolved");

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      exit_write && i_rst_n && !i_flush |=> done_r[$past(
      exit_tag.slot
  )])
  else $error("skr_refine: result not recorded");

  a_single_reissue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      relocate_r |-> fitted_valid_r && !fitted_tag_r.second)
  else $error("skr_refine: candidate relocated twice");

  if (SNAPSHOT_AGE >= SNAPSHOT_DEPTH) begin : g_snapshot_depth
    $error("skr_refine: snapshot store shallower than the fit");
  end

  a_snapshot_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      relocate_r |-> SLOT_W'(tail_r - fitted_tag_r.slot) < SLOT_W'(SNAPSHOT_DEPTH))
  else $error("skr_refine: snapshot overwritten before its second fit");

  a_first_fit_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      exit_valid && !exit_tag.second |-> exit_tag.move == '0 && exit_tag.minimum == exit_tag.centre[DOG_W-1])
  else $error("skr_refine: first fit tag does not match its candidate");

  a_reissue_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      exit_valid && exit_tag.reissued |-> !exit_tag.second && !exit_singular && exit_moved)
  else $error("skr_refine: second fit issued for a fit that does not move");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) res_pending_r |-> !out_full)
  else $error("skr_refine: output queue overflow");

  a_fit_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      fit_valid == tag_valid_r[FIT_LATENCY-1])
  else $error("skr_refine: fit result out of step with its tag");

  a_thresholds_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) used_r != '0 |-> $stable(
      i_contrast
  ) && $stable(
      i_edge_ratio
  ))
  else $error("skr_refine: threshold changed with a candidate inside");
`endif

endmodule
