// Frame settings check at a frame begin, first failed check first.
module skr_cfg_check
  import skr_pkg::*;
(
    input  frame_cfg_t                 i_staged,
    input  logic                       i_format_ok,
    input  logic       [NUM_BANKS-1:0] i_kernels_ok,
    input  addr_t                      i_ring_base,
    input  logic       [         15:0] i_ring_size,
    input  logic       [         15:0] i_rd_index,
    input  logic       [         15:0] i_wr_index,
    input  logic       [ AXI_ADDR_W:0] i_stage_end,
    input  logic       [ AXI_ADDR_W:0] i_ring_end,
    input  logic       [ AXI_ADDR_W:0] i_in_end,
    input  logic       [ AXI_ADDR_W:0] i_base_end  [MAX_OCTAVES-1:1],
    output logic                       o_ring_same,
    output cfg_code_e                  o_code
);

  localparam int unsigned ALIGN_BITS = 4;  // 16-byte alignment
  localparam int unsigned FRAME_W_STEP_BITS = 4;
  localparam int unsigned FRAME_H_STEP_BITS = 3;
  localparam int unsigned STRIPE_STEP_BITS = 6;
  localparam int unsigned PITCH_W = 24;
  localparam int unsigned MIN_RING_SIZE = 2;
  localparam int unsigned END_W = AXI_ADDR_W + 1;

  // Ranges are [start, end) and never wrap, so the ends carry one more bit.
  function automatic logic overlaps(input addr_t start_a, input logic [END_W-1:0] end_a,
                                    input addr_t start_b, input logic [END_W-1:0] end_b);
    return (END_W'(start_a) < end_b) && (END_W'(start_b) < end_a);
  endfunction

  logic               frame_w_ok;
  logic               frame_h_ok;
  logic               octaves_ok;
  logic               stripe_w_ok;
  logic               in_ok;
  logic               base_ok;
  logic               ring_align_ok;
  logic               ring_size_ok;
  logic               ring_index_ok;
  logic               kernel1_needed;
  logic               stage_ok;
  logic               stage_ring_ok;
  logic               stage_base_ok;
  logic               stage_in_ok;
  logic [PITCH_W-1:0] in_row_bytes;

  // UNCHECKED SETTINGS
  logic               unused_settings;

  assign unused_settings = ^{i_staged.contrast, i_staged.edge_ratio, i_staged.budget};

  // SIZES
  assign frame_w_ok = (i_staged.frame_w[FRAME_W_STEP_BITS-1:0] == '0) &&
      (i_staged.frame_w >= DIM_W'(MIN_FRAME_W)) && (i_staged.frame_w <= DIM_W'(MAX_FRAME_W));
  assign frame_h_ok = (i_staged.frame_h[FRAME_H_STEP_BITS-1:0] == '0) &&
      (i_staged.frame_h >= DIM_W'(MIN_FRAME_H)) && (i_staged.frame_h <= DIM_W'(MAX_FRAME_H));
  assign octaves_ok = (i_staged.octaves >= 3'd1) && (i_staged.octaves <= 3'(MAX_OCTAVES));
  assign stripe_w_ok = (i_staged.stripe_w[STRIPE_STEP_BITS-1:0] == '0) &&
      (i_staged.stripe_w >= 10'(STRIPE_UNIT)) && (i_staged.stripe_w <= 10'(MAX_STRIPE_W));

  // INPUT IMAGE
  assign in_row_bytes = i_staged.fmt10 ? PITCH_W'({i_staged.frame_w, 1'b0}) :
      PITCH_W'(i_staged.frame_w);
  assign in_ok = (i_staged.in_addr[ALIGN_BITS-1:0] == '0) &&
      (i_staged.in_pitch[ALIGN_BITS-1:0] == '0) && (i_staged.in_pitch >= in_row_bytes);

  // BASE BUFFERS
  always_comb begin
    base_ok = 1'b1;
    for (int octave = 1; octave < MAX_OCTAVES; octave++) begin
      logic [PITCH_W-1:0] row_bytes;
      row_bytes = PITCH_W'({i_staged.frame_w >> octave, 1'b0});
      if (32'(octave) < 32'(i_staged.octaves)) begin
        if (i_staged.base_addr[octave][ALIGN_BITS-1:0] != '0 ||
            i_staged.base_pitch[octave][ALIGN_BITS-1:0] != '0 ||
            i_staged.base_pitch[octave] < row_bytes) begin
          base_ok = 1'b0;
        end
      end
    end
  end

  // RING
  assign o_ring_same = (i_staged.ring_base == i_ring_base) && (i_staged.ring_size == i_ring_size);
  assign ring_align_ok = (i_staged.ring_base[ALIGN_BITS-1:0] == '0);
  assign ring_size_ok = (i_staged.ring_size >= 16'(MIN_RING_SIZE));
  assign ring_index_ok = !o_ring_same ||
      ((i_rd_index < i_staged.ring_size) && (i_wr_index < i_staged.ring_size));

  // KERNELS
  assign kernel1_needed = (i_staged.octaves > 3'd1);

  // STAGING
  // Every end comes from a register of the range pipeline, so each overlap is
  // two compares deep.
  assign stage_ok = (i_staged.stage_base[ALIGN_BITS-1:0] == '0) && (i_staged.stage_size != '0);
  assign stage_ring_ok = !overlaps(
      i_staged.stage_base, i_stage_end, i_staged.ring_base, i_ring_end
  );
  assign stage_in_ok = !overlaps(i_staged.stage_base, i_stage_end, i_staged.in_addr, i_in_end);

  always_comb begin
    stage_base_ok = 1'b1;
    for (int octave = 1; octave < MAX_OCTAVES; octave++) begin
      if (32'(octave) < 32'(i_staged.octaves) && overlaps(
              i_staged.stage_base, i_stage_end, i_staged.base_addr[octave], i_base_end[octave]
          )) begin
        stage_base_ok = 1'b0;
      end
    end
  end

  // FIRST FAILED CHECK
  always_comb begin
    if (!frame_w_ok) o_code = CFG_FRAME_W;
    else if (!frame_h_ok) o_code = CFG_FRAME_H;
    else if (!i_format_ok) o_code = CFG_FORMAT;
    else if (!octaves_ok) o_code = CFG_OCTAVES;
    else if (!stripe_w_ok) o_code = CFG_STRIPE_W;
    else if (!in_ok) o_code = CFG_IN_ALIGN;
    else if (!base_ok) o_code = CFG_BASE_ALIGN;
    else if (!ring_align_ok) o_code = CFG_RING_ALIGN;
    else if (!ring_size_ok) o_code = CFG_RING_SIZE;
    else if (!ring_index_ok) o_code = CFG_RING_INDEX;
    else if (!i_kernels_ok[0]) o_code = CFG_KERNEL0;
    else if (kernel1_needed && !i_kernels_ok[1]) o_code = CFG_KERNEL1;
    else if (!stage_ok) o_code = CFG_STAGE;
    else if (!stage_ring_ok) o_code = CFG_STAGE_RING;
    else if (!stage_base_ok) o_code = CFG_STAGE_BASE;
    else if (!stage_in_ok) o_code = CFG_STAGE_INPUT;
    else o_code = CFG_OK;
  end

endmodule
