// Base line buffer and the vertical pass of all six scales, one column pair per clock.
module skr_filter_vert
  import skr_pkg::*;
  import skr_filter_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  logic         i_freeze,
    input  kernel_bank_t i_kernels,
    input  logic         i_pix_valid,
    input  pix_pair_t    i_pix,
    output logic         o_valid,
    output filter_tag_t  o_tag,
    output scale_pair_t  o_v,
    output logic         o_idle
);

  localparam int unsigned HALF_DEPTH = (LINE_DEPTH + 1) / 2;  // pairs of one parity
  localparam int unsigned HALF_ADDR_W = $clog2(HALF_DEPTH);

  // INPUT STAGE
  col_t                                         in_offset;
  filter_tag_t                                  in_tag_nxt;
  logic                                         in_valid_r;
  filter_tag_t                                  in_tag_r;
  logic        [  PAIR_BITS-1:0]                in_pix_r;

  // LINE STAGE
  logic                                         line_rd_en;
  logic                                         line_wr_en;
  logic        [ LINE_WIDTH-1:0]                line_rd_data;
  logic        [ LINE_WIDTH-1:0]                line_wr_data;
  logic                                         line_clash;
  logic        [ LINE_WIDTH-1:0]                half_rd_data                              [2];
  logic                                         read_half_r;
  logic                                         read_side_r;
  logic                                         side_hit;
  logic                                         side_valid_r;
  pair_idx_t                                    side_pair_r;
  logic        [ LINE_WIDTH-1:0]                side_word_r;
  logic                                         line_valid_r;
  filter_tag_t                                  line_tag_r;
  logic        [  PAIR_BITS-1:0]                line_pix_r;
  logic                                         line_emits;

  // COLUMN STAGE
  pix_t        [COLUMN_ROWS-1:0][NUM_LANES-1:0] column_nxt;  // [i] is output row - 15 + i
  pix_t        [COLUMN_ROWS-1:0][NUM_LANES-1:0] column_r;
  logic                                         column_valid_r;
  filter_tag_t                                  column_tag_r;

  // PRE-ADD STAGE
  tap_set_t    [  NUM_LANES-1:0]                pre_taps_nxt;
  tap_set_t    [  NUM_LANES-1:0]                pre_taps_r;
  logic                                         pre_valid_r;
  filter_tag_t                                  pre_tag_r;

  // DOT STAGES
  logic        [ NUM_SCALES-1:0][NUM_LANES-1:0] dot_valid;
  logic        [ DOT_STAGES-1:0]                tag_valid_r;
  filter_tag_t [ DOT_STAGES-1:0]                tag_r;

  // INPUT REGISTER
  assign in_offset = i_pix.col - col_t'(i_pix.x0) + col_t'(HALO);

  always_comb begin
    in_tag_nxt.sos  = i_pix.sos;
    in_tag_nxt.eos  = i_pix.eos;
    in_tag_nxt.sol  = i_pix.sol;
    in_tag_nxt.eol  = i_pix.eol;
    in_tag_nxt.x0   = i_pix.x0;
    in_tag_nxt.xe   = i_pix.xe;
    in_tag_nxt.row  = i_pix.row;
    in_tag_nxt.col  = i_pix.col;
    in_tag_nxt.pair = PAIR_W'(in_offset >> 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) in_valid_r <= 1'b0;
    else if (!i_freeze) in_valid_r <= i_pix_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze && i_pix_valid) begin
      in_tag_r <= in_tag_nxt;
      in_pix_r <= i_pix.pix;
    end
  end

  // LINE BUFFER
  // A word holds the 30 previous rows of one column pair, newest in the low bits. The
  // word read for a pair is written back shifted one clock later, when the next pair is
  // read. Pairs alternate between two one-port halves by parity, so the write-back
  // normally finds its half free.
  assign line_rd_en = in_valid_r && !i_freeze;
  assign line_wr_en = line_valid_r && !i_freeze;
  assign line_wr_data = {line_rd_data[LINE_WIDTH-PAIR_BITS-1:0], line_pix_r};

  // A row with an odd number of pairs ends in the half where the next row starts. That
  // last write-back goes to a side register, which stands in for the pair's RAM word
  // until the pair is written back to its half in a later row.
  assign line_clash = line_rd_en && line_wr_en && (in_tag_r.pair[0] == line_tag_r.pair[0]);
  assign side_hit = side_valid_r && (side_pair_r == in_tag_r.pair);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) side_valid_r <= 1'b0;
    else if (line_clash) side_valid_r <= 1'b1;
    else if (line_wr_en && (line_tag_r.pair == side_pair_r)) side_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (line_clash) begin
      side_pair_r <= line_tag_r.pair;
      side_word_r <= line_wr_data;
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    logic                   read_here;
    logic                   write_here;
    logic [HALF_ADDR_W-1:0] addr;

    assign read_here = line_rd_en && (in_tag_r.pair[0] == 1'(half));
    assign write_here = line_wr_en && !line_clash && (line_tag_r.pair[0] == 1'(half));
    assign addr = write_here ? HALF_ADDR_W'(line_tag_r.pair >> 1) : HALF_ADDR_W'(in_tag_r.pair >> 1);

    skr_ram_sp #(
        .DEPTH(HALF_DEPTH),
        .WIDTH(LINE_WIDTH)
    ) u_line (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (read_here || write_here),
        .i_we   (write_here),
        .i_addr (addr),
        .i_wdata(line_wr_data),
        .o_rdata(half_rd_data[half])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_half_r <= 1'b0;
      read_side_r <= 1'b0;
    end else if (line_rd_en) begin
      read_half_r <= in_tag_r.pair[0];
      read_side_r <= side_hit;
    end
  end

  assign line_rd_data = read_side_r ? side_word_r : half_rd_data[read_half_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) line_valid_r <= 1'b0;
    else if (!i_freeze) line_valid_r <= in_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze && in_valid_r) begin
      line_tag_r <= in_tag_r;
      line_pix_r <= in_pix_r;
    end
  end

  // COLUMN OF 31 ROWS
  // The column is registered before the pre-add, because the read data crosses from the
  // macros through the wrapper's tile select.
  for (genvar row = 0; row < LINE_ROWS; row++) begin : g_column
    assign column_nxt[row] = line_rd_data[(LINE_ROWS-1-row)*PAIR_BITS+:PAIR_BITS];
  end
  assign column_nxt[LINE_ROWS] = line_pix_r;

  // Preroll rows only fill the line buffer.
  assign line_emits = line_valid_r && (line_tag_r.row >= row_t'(FILTER_REACH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) column_valid_r <= 1'b0;
    else if (!i_freeze) column_valid_r <= line_emits;
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze && line_valid_r) begin
      column_r     <= column_nxt;
      column_tag_r <= line_tag_r;
    end
  end

  // SYMMETRIC PRE-ADD
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign pre_taps_nxt[lane][0] = TAP_W'(column_r[FILTER_REACH][lane]);
    for (genvar tap = 1; tap < TAPS_HALF; tap++) begin : g_tap
      assign pre_taps_nxt[lane][tap] = TAP_W'(column_r[FILTER_REACH-tap][lane]) +
          TAP_W'(column_r[FILTER_REACH+tap][lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) pre_valid_r <= 1'b0;
    else if (!i_freeze) pre_valid_r <= column_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze && column_valid_r) begin
      pre_taps_r <= pre_taps_nxt;
      pre_tag_r  <= column_tag_r;
    end
  end

  // MULTIPLY AND SUM
  for (genvar scale = 0; scale < NUM_SCALES; scale++) begin : g_scale
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      skr_filter_dot u_dot (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_flush(i_flush),
          .i_freeze(i_freeze),
          .i_valid (pre_valid_r),
          .i_taps  (pre_taps_r[lane]),
          .i_kernel(i_kernels[scale]),
          .o_valid (dot_valid[scale][lane]),
          .o_sum   (o_v[scale][lane])
      );
    end
  end

  // POSITION ALONGSIDE THE DOT STAGES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) tag_valid_r <= '0;
    else if (!i_freeze) tag_valid_r <= {tag_valid_r[DOT_STAGES-2:0], pre_valid_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_freeze) begin
      if (pre_valid_r) tag_r[0] <= pre_tag_r;
      for (int stage = 1; stage < DOT_STAGES; stage++) begin
        if (tag_valid_r[stage-1]) tag_r[stage] <= tag_r[stage-1];
      end
    end
  end

  assign o_valid = tag_valid_r[DOT_STAGES-1];
  assign o_tag   = tag_r[DOT_STAGES-1];
  assign o_idle  = !(in_valid_r || line_valid_r || column_valid_r || pre_valid_r || (|tag_valid_r));

  // ASSERTIONS
`ifndef SYNTHESIS
  pair_idx_t next_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) next_pair_r <= '0;
    else if (!i_freeze && i_pix_valid) next_pair_r <= in_tag_nxt.pair + 1'b1;
  end

  a_pair_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pix_valid |->
      (in_offset >= 0) && (in_offset < col_t'(MAX_ROW_PIXELS)) && !in_offset[0])
  else $error("skr_filter_vert: pair outside the stripe row or lane 0 at an odd column");

  a_row_starts_at_halo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pix_valid && i_pix.sol |->
      in_tag_nxt.pair == '0)
  else $error("skr_filter_vert: row does not begin at the halo edge");

  a_pairs_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_pix_valid && !i_flush && !i_pix.sol |->
      in_tag_nxt.pair == next_pair_r)
  else $error("skr_filter_vert: pair out of order");

  a_line_held_on_freeze :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_freeze |-> !line_rd_en && !line_wr_en)
  else $error("skr_filter_vert: line buffer enabled while frozen");

  a_line_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(line_rd_en && line_wr_en && (in_tag_r.pair == line_tag_r.pair)))
  else $error("skr_filter_vert: line buffer read and write of one address");

  a_side_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(line_clash && side_hit))
  else $error("skr_filter_vert: side register replaced while it is read");

  a_dots_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) dot_valid == {
      (NUM_SCALES * NUM_LANES) {o_valid}
  })
  else $error("skr_filter_vert: dot products out of step with the position pipeline");
`endif

endmodule
