// Candidate record formatter between the candidate queue and the ring writer.
module skr_cand_record
  import skr_pkg::*;
#(
    parameter bit DESC_EN = 1'b1
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_cand_valid,
    output logic    o_cand_ready,
    input  cand_t   i_cand,
    output logic    o_rec_valid,
    input  logic    i_rec_ready,
    output record_t o_rec,
    output logic    o_idle
);

  localparam int unsigned FRAC_W = 12;  // Q12.12 position
  localparam int unsigned RESP_SHIFT = 6;  // Q18.6 response
  localparam int unsigned RESP_W = 24;
  localparam int unsigned CENTRE = 2;

  logic     valid_r;
  logic     take;
  rec_hdr_t hdr_nxt;
  rec_hdr_t hdr_r;
  dog_t     centre;
  dim_t     frame_x;
  dim_t     frame_y;

  assign o_cand_ready = !valid_r || i_rec_ready;
  assign take = i_cand_valid && o_cand_ready;

  // HEADER FIELDS
  assign centre = i_cand.box[CENTRE][CENTRE][CENTRE];
  assign frame_x = i_cand.x << i_cand.octave;
  assign frame_y = i_cand.y << i_cand.octave;

  always_comb begin
    hdr_nxt = '0;
    hdr_nxt.x = {frame_x, FRAC_W'(0)};
    hdr_nxt.y = {frame_y, FRAC_W'(0)};
    hdr_nxt.response = RESP_W'(centre) << RESP_SHIFT;
    hdr_nxt.octave = i_cand.octave;
    hdr_nxt.level = i_cand.level;
    hdr_nxt.flags[FLAG_CANDIDATE] = 1'b1;
    hdr_nxt.flags[FLAG_MINIMUM] = centre[DOG_W-1];
    hdr_nxt.flags[FLAG_NO_DESC] = !DESC_EN;
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else if (o_cand_ready) valid_r <= i_cand_valid;
  end

  always_ff @(posedge i_clk) begin
    if (take) hdr_r <= hdr_nxt;
  end

  assign o_rec_valid = valid_r;
  assign o_rec.hdr = hdr_r;
  assign o_rec.desc = '0;
  assign o_idle = !valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ))
  else $error("skr_cand_record: record changed while stalled");

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cand_valid |-> i_cand.level inside {2'd1, 2'd2, 2'd3})
  else $error("skr_cand_record: candidate level outside 1 to 3");
`endif

endmodule
