// Byte ranges of the staged buffers for the overlap checks, and the settle flag.
module skr_cfg_ranges
  import skr_pkg::*;
#(
    parameter bit DESC_EN = 1'b1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  frame_cfg_t                i_staged,
    input  logic                      i_staged_write,
    output logic                      o_settled,
    output logic       [AXI_ADDR_W:0] o_stage_end,
    output logic       [AXI_ADDR_W:0] o_ring_end,
    output logic       [AXI_ADDR_W:0] o_in_end,
    output logic       [AXI_ADDR_W:0] o_base_end    [MAX_OCTAVES-1:1]
);

  localparam int unsigned END_W = AXI_ADDR_W + 1;
  localparam int unsigned PITCH_W = 24;
  localparam int unsigned HALF_W = PITCH_W / 2;
  localparam int unsigned PRODUCT_W = DIM_W + HALF_W;
  localparam int unsigned ADJUST_W = PITCH_W + 1;
  localparam int unsigned SPAN_W = DIM_W + PITCH_W + 1;
  localparam int unsigned RECORDS_W = STAGE_INDEX_W + 1;
  localparam int unsigned BYTES_W = 24;  // 65,535 records of 144 bytes
  localparam int unsigned RECORD_BYTES = DESC_EN ? REC_BYTES : HDR_BYTES;
  localparam int unsigned SETTLE_W = $clog2(CFG_SETTLE_CLOCKS + 1);

  // SETTLE COUNT
  // The range ends trail the staged registers by three clocks, one less than
  // the settle time. The count resets to settled although the pipeline is not
  // reset, because cleared settings fail the width check whatever the ends
  // hold, and any write flushes the pipeline before a start can use it.
  logic [SETTLE_W-1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) settle_r <= SETTLE_W'(CFG_SETTLE_CLOCKS);
    else if (i_staged_write) settle_r <= '0;
    else if (!o_settled) settle_r <= settle_r + 1'b1;
  end

  assign o_settled = (settle_r == SETTLE_W'(CFG_SETTLE_CLOCKS));

  // IMAGE GEOMETRY
  // Image 0 is the input, image o the base buffer of octave o.
  addr_t [MAX_OCTAVES-1:0] image_addr;
  logic [MAX_OCTAVES-1:0][PITCH_W-1:0] image_pitch;
  dim_t [MAX_OCTAVES-1:0] image_rows;
  logic [MAX_OCTAVES-1:0][PITCH_W-1:0] image_row_bytes;

  always_comb begin
    image_addr[0] = i_staged.in_addr;
    image_pitch[0] = i_staged.in_pitch;
    image_rows[0] = i_staged.frame_h;
    image_row_bytes[0] = i_staged.fmt10 ? PITCH_W'({i_staged.frame_w, 1'b0}) :
        PITCH_W'(i_staged.frame_w);
    for (int octave = 1; octave < MAX_OCTAVES; octave++) begin
      image_addr[octave] = i_staged.base_addr[octave];
      image_pitch[octave] = i_staged.base_pitch[octave];
      image_rows[octave] = i_staged.frame_h >> octave;
      image_row_bytes[octave] = PITCH_W'({i_staged.frame_w >> octave, 1'b0});
    end
  end

  // PRODUCTS
  // The pitch is split in halves to keep each multiply near 12 x 12 bits. The
  // span (rows - 1) pitch + row bytes is formed as rows pitch + (row bytes -
  // pitch), so no decrement sits in front of the multipliers.
  logic [MAX_OCTAVES-1:0][PRODUCT_W-1:0] product_lo_r;
  logic [MAX_OCTAVES-1:0][PRODUCT_W-1:0] product_hi_r;
  logic [MAX_OCTAVES-1:0][ADJUST_W-1:0] adjust_r;  // row bytes - pitch, signed
  logic [RECORDS_W-1:0] capacity_r;

  always_ff @(posedge i_clk) begin
    for (int image = 0; image < MAX_OCTAVES; image++) begin
      product_lo_r[image] <= PRODUCT_W'(image_rows[image]) *
          PRODUCT_W'(image_pitch[image][HALF_W-1:0]);
      product_hi_r[image] <= PRODUCT_W'(image_rows[image]) *
          PRODUCT_W'(image_pitch[image][PITCH_W-1:HALF_W]);
      adjust_r[image] <= ADJUST_W'(image_row_bytes[image]) - ADJUST_W'(image_pitch[image]);
    end
    capacity_r <= (i_staged.stage_size > 16'(STAGE_MAX_RECORDS)) ? RECORDS_W'(STAGE_MAX_RECORDS) :
        RECORDS_W'(i_staged.stage_size);
  end

  // SPANS
  // Legal settings keep every span positive and below 2^36. Spans of illegal
  // heights wrap, which is harmless because an earlier check refuses them.
  logic [MAX_OCTAVES-1:0][SPAN_W-1:0] span_r;
  logic [BYTES_W-1:0] stage_bytes_r;
  logic [BYTES_W-1:0] ring_bytes_r;

  always_ff @(posedge i_clk) begin
    for (int image = 0; image < MAX_OCTAVES; image++) begin
      span_r[image] <= (SPAN_W'(product_hi_r[image]) << HALF_W) + SPAN_W'(product_lo_r[image]) +
          SPAN_W'(signed'(adjust_r[image]));
    end
    stage_bytes_r <= BYTES_W'(capacity_r) * BYTES_W'(RECORD_BYTES);
    ring_bytes_r  <= BYTES_W'(i_staged.ring_size) * BYTES_W'(RECORD_BYTES);
  end

  // RANGE ENDS
  logic [MAX_OCTAVES-1:0][END_W-1:0] image_end_r;
  logic [END_W-1:0] stage_end_r;
  logic [END_W-1:0] ring_end_r;

  always_ff @(posedge i_clk) begin
    for (int image = 0; image < MAX_OCTAVES; image++) begin
      image_end_r[image] <= END_W'(image_addr[image]) + END_W'(span_r[image]);
    end
    stage_end_r <= END_W'(i_staged.stage_base) + END_W'(stage_bytes_r);
    ring_end_r  <= END_W'(i_staged.ring_base) + END_W'(ring_bytes_r);
  end

  assign o_stage_end = stage_end_r;
  assign o_ring_end  = ring_end_r;
  assign o_in_end    = image_end_r[0];
  always_comb begin
    for (int octave = 1; octave < MAX_OCTAVES; octave++) o_base_end[octave] = image_end_r[octave];
  end

  // UNUSED SETTINGS
  logic unused_settings;

  assign unused_settings = ^{i_staged.octaves, i_staged.stripe_w, i_staged.contrast,
                             i_staged.edge_ratio, i_staged.budget};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_settled_after_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_staged_write [* CFG_SETTLE_CLOCKS] |=> o_settled)
  else $error("skr_cfg_ranges: not settled after a quiet interval");

  a_unsettled_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_staged_write |=> !o_settled [* CFG_SETTLE_CLOCKS])
  else $error("skr_cfg_ranges: settled within the settle time of a write");
`endif

endmodule
