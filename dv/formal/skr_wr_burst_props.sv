// Bursts of the base and staging writers: their shape, and the region and order of each writer.
module skr_wr_burst_props
  import skr_pkg::*;
#(
    parameter string       WRITER      = "stage",   // "base" or "stage"
    parameter int unsigned SEGMENTS    = 10,        // base row segments not yet all on AW
    parameter int unsigned STAGE_BEATS = REC_BEATS  // beats of a staged record
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_stop,
    input addr_t                         i_base,        // base buffer or staging range
    input logic        [           23:0] i_base_pitch,
    input logic        [STAGE_INDEX_W:0] i_capacity,
    input logic                          i_pass_start,
    input logic                          i_enable,
    input logic                          i_freeze,
    input logic                          i_g_valid,
    // Only the position fields of the base writer's scale stream are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input gauss_pair_t                   i_g,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          i_aw_valid,
    input logic                          i_aw_ready,
    input addr_t                         i_aw_addr,
    input logic        [  AXI_LEN_W-1:0] i_aw_len,
    input logic                          i_w_valid,
    input logic                          i_w_ready,
    input logic                          i_w_last
);

  localparam bit BASE = (WRITER == "base");
  localparam int unsigned STAGE_REC_BYTES = STAGE_BEATS * BEAT_BYTES;
  localparam int unsigned END_W = AXI_ADDR_W + 1;

  // A base burst may trail the writer's four-entry length queue, and a staged record
  // takes at most two bursts.
  localparam int unsigned LEAD = BASE ? 4 : 2;
  localparam int unsigned COVER_BEATS = BASE ? AXI_MAX_BEATS : STAGE_BEATS;
  localparam int unsigned LEAD_W = $clog2(LEAD + 1) + 1;
  localparam int unsigned BEATS_W = AXI_LEN_W + 1;

  typedef logic [END_W-1:0] end_t;
  typedef logic signed [LEAD_W-1:0] lead_t;
  typedef logic [BEATS_W-1:0] beats_t;

  logic aw_take;

  assign aw_take = i_aw_valid && i_aw_ready;

  // LENGTHS AHEAD
  // Lengths of the bursts that one channel has finished and the other has not yet
  // reached. A positive lead counts addresses taken ahead of W, a negative one W
  // bursts sent ahead of their address.
  lead_t             lead_r;
  lead_t             lead;
  beats_t [LEAD-1:0] lens_r;
  beats_t [LEAD-1:0] lens;
  beats_t            beat_r;  // beats sent of the W burst in progress
  logic              w_take;
  logic              w_end;
  beats_t            aw_beats;
  beats_t            w_beats;
  logic              head_known;  // the length of the W burst in progress is known
  beats_t            head;

  assign w_take   = i_w_valid && i_w_ready;
  assign w_end    = w_take && i_w_last;
  assign aw_beats = BEATS_W'(i_aw_len) + 1'b1;
  assign w_beats  = beat_r + 1'b1;

  assign head_known = (lead_r > 0) || ((lead_r == 0) && aw_take);
  assign head = (lead_r > 0) ? lens_r[0] : aw_beats;

  function automatic beats_t [LEAD-1:0] shift_out(input beats_t [LEAD-1:0] list);
    beats_t [LEAD-1:0] rest;
    rest = '0;
    for (int k = 0; k + 1 < LEAD; k++) rest[k] = list[k+1];
    return rest;
  endfunction

  always_comb begin
    lens = lens_r;
    lead = lead_r;
    if (aw_take) begin
      if (lead < 0) lens = shift_out(lens);
      else if (lead < lead_t'(LEAD)) lens[lead] = aw_beats;
      lead = lead + 1'b1;
    end
    if (w_end) begin
      if (lead > 0) lens = shift_out(lens);
      else if (-lead < lead_t'(LEAD)) lens[-lead] = w_beats;
      lead = lead - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_r <= '0;
      lens_r <= '0;
      beat_r <= '0;
    end else begin
      lead_r <= lead;
      lens_r <= lens;
      if (w_end) beat_r <= '0;
      else if (w_take) beat_r <= w_beats;
    end
  end

  logic len_ok;
  logic page_ok;
  logic beats_ok;
  logic last_ok;
  logic match_ok;
  logic lead_ok;

  assign len_ok   = !i_aw_valid || (32'(i_aw_len) < AXI_MAX_BEATS);
  assign page_ok  = !i_aw_valid || (32'(i_aw_addr[11:4]) + 32'(i_aw_len) < PAGE_BEATS);
  assign beats_ok = !w_take || (32'(beat_r) < AXI_MAX_BEATS);
  assign last_ok  = !(w_take && head_known) || ((beat_r < head) && (i_w_last == (w_beats == head)));
  assign match_ok = !(aw_take && (lead_r < 0)) || (aw_beats == lens_r[0]);
  assign lead_ok  = (lead_r <= lead_t'(LEAD)) && (lead_r >= -lead_t'(LEAD));

  // The staging proof removes or assumes these by their labels.
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_burst_len : assert (len_ok);
      a_burst_page : assert (page_ok);
      a_burst_beats : assert (beats_ok);
      a_burst_last : assert (last_ok);
      a_burst_match : assert (match_ok);
      a_burst_lead : assert (lead_ok);
      cover (aw_take && (aw_beats == beats_t'(COVER_BEATS)));
      cover (aw_take && (lead_r < 0));
      cover (aw_take && (32'(i_aw_addr[11:4]) + 32'(i_aw_len) == PAGE_BEATS - 1));
    end
  end
`else
  a_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) len_ok)
  else $error("skr_wr_burst_props: burst longer than 16 beats");

  a_burst_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) page_ok)
  else $error("skr_wr_burst_props: burst crosses 4 KB");

  a_burst_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beats_ok)
  else $error("skr_wr_burst_props: more than 16 beats before WLAST");

  a_burst_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_ok)
  else $error("skr_wr_burst_props: WLAST not on the last beat of its burst");

  a_burst_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) match_ok)
  else $error("skr_wr_burst_props: W burst sent ahead differs from its length");

  a_burst_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lead_ok)
  else $error("skr_wr_burst_props: one channel ran too far ahead of the other");
`endif

  if (BASE) begin : g_base
    localparam int unsigned SEG_BEATS_W = 6;
    localparam int unsigned COUNT_W = $clog2(SEGMENTS + 1);

    typedef logic [SEG_BEATS_W-1:0] seg_beats_t;

    // STREAM
    // Samples are taken one clock after they arrive, as the writer registers them.
    logic sample_valid_r;
    logic sample_sos_r;
    row_t sample_row_r;
    col_t sample_col_r;
    dim_t sample_x0_r;
    dim_t sample_xe_r;
    logic take;
    logic row_first;
    logic stripe_first;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) sample_valid_r <= 1'b0;
      else sample_valid_r <= i_g_valid && !i_freeze && i_enable && !i_stop;
    end

    always_ff @(posedge i_clk) begin
      if (i_g_valid && !i_freeze) begin
        sample_sos_r <= i_g.sos;
        sample_row_r <= i_g.row;
        sample_col_r <= i_g.col;
        sample_x0_r  <= i_g.x0;
        sample_xe_r  <= i_g.xe;
      end
    end

    // A row segment holds the even columns of an even row's interior, one 16-bit pixel
    // each, so it starts x0 bytes into its row and takes xe - x0 bytes.
    assign take = sample_valid_r && !i_stop;
    assign stripe_first = take && sample_sos_r;
    assign row_first = take && !sample_row_r[0] && !sample_row_r[ROW_W-1] &&
        (sample_col_r == col_t'(sample_x0_r)) && (sample_xe_r > sample_x0_r);

    // SEGMENTS
    // Row segments of a stripe lie one pitch apart from base + x0, in row order.
    end_t                      row_start_r;  // start of the next row segment announced
    end_t       [SEGMENTS-1:0] seg_start_r;
    seg_beats_t [SEGMENTS-1:0] seg_beats_r;
    logic       [ COUNT_W-1:0] count_r;
    seg_beats_t                done_r;  // beats of the head segment with their address taken
    logic                      stopped_r;
    logic                      seg_end;
    seg_beats_t                seg_aw_beats;
    seg_beats_t                new_beats;
    end_t                      seg_aw_end;

    assign seg_aw_beats = seg_beats_t'(i_aw_len) + 1'b1;
    assign seg_aw_end = end_t'(i_aw_addr) + end_t'(seg_aw_beats) * end_t'(BEAT_BYTES);
    assign seg_end = aw_take && (count_r != '0) && (done_r + seg_aw_beats >= seg_beats_r[0]);
    assign new_beats = seg_beats_t'((sample_xe_r - sample_x0_r + dim_t'(BEAT_BYTES - 1)) >> 4);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_stop) begin
        count_r <= '0;
        done_r  <= '0;
      end else begin
        if (seg_end) begin
          for (int k = 0; k + 1 < SEGMENTS; k++) begin
            seg_start_r[k] <= seg_start_r[k+1];
            seg_beats_r[k] <= seg_beats_r[k+1];
          end
          done_r <= '0;
        end else if (aw_take && (count_r != '0)) begin
          done_r <= done_r + seg_aw_beats;
        end
        for (int k = 0; k < SEGMENTS; k++) begin
          if (row_first && (32'(count_r) - 32'(seg_end) == k)) begin
            seg_start_r[k] <= row_start_r;
            seg_beats_r[k] <= new_beats;
          end
        end
        count_r <= count_r + COUNT_W'(row_first) - COUNT_W'(seg_end);
      end
    end

    always_ff @(posedge i_clk) begin
      if (stripe_first) row_start_r <= end_t'(i_base) + end_t'(sample_x0_r);
      else if (row_first) row_start_r <= row_start_r + end_t'(i_base_pitch);
    end

    // A stop drops the segments not yet written, and order is followed again from the
    // next stripe that starts with nothing on AW.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) stopped_r <= 1'b0;
      else if (i_stop) stopped_r <= 1'b1;
      else if (stripe_first && !i_aw_valid) stopped_r <= 1'b0;
    end

    end_t expected;
    logic order_ok;
    logic region_ok;
    logic room_ok;

    assign expected = seg_start_r[0] + end_t'(done_r) * end_t'(BEAT_BYTES);
    assign order_ok = !i_aw_valid || stopped_r || i_stop ||
        ((count_r != '0) && (end_t'(i_aw_addr) == expected));
    assign region_ok = !i_aw_valid || stopped_r || i_stop || (count_r == '0) ||
        (seg_aw_end <= seg_start_r[0] + end_t'(seg_beats_r[0]) * end_t'(BEAT_BYTES));
    assign room_ok = !row_first || stopped_r || (32'(count_r) - 32'(seg_end) < SEGMENTS);

`ifdef FORMAL
    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        a_base_order : assert (order_ok);
        a_base_region : assert (region_ok);
        a_base_room : assert (room_ok);
        cover (seg_end && !stopped_r && (count_r == COUNT_W'(2)) && (done_r != '0));
      end
    end
`else
    a_base_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok)
    else $error("skr_wr_burst_props: base burst out of row order");

    a_base_region :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) region_ok)
    else $error("skr_wr_burst_props: base burst outside its row segment");

    a_base_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) room_ok)
    else $error("skr_wr_burst_props: more row segments open than the model holds");
`endif
  end else begin : g_stage
    // RECORD ORDER
    // Records of a pass go to STAGE_BASE + i R in index order, so each burst begins where
    // the last one ended. A stop may leave a staged record unsent, and the order is not
    // followed again until the next pass.
    logic fresh_r;  // no burst yet in this pass
    logic stopped_r;
    end_t next_r;
    end_t aw_end;
    end_t expected;
    end_t region_end;

    assign aw_end = end_t'(i_aw_addr) + end_t'((32'(i_aw_len) + 1) * BEAT_BYTES);
    assign expected = fresh_r ? end_t'(i_base) : next_r;
    assign region_end = end_t'(i_base) + end_t'(i_capacity) * end_t'(STAGE_REC_BYTES);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_pass_start) begin
        fresh_r   <= 1'b1;
        stopped_r <= 1'b0;
        next_r    <= '0;
      end else begin
        if (i_stop) stopped_r <= 1'b1;
        if (aw_take) begin
          fresh_r <= 1'b0;
          next_r  <= aw_end;
        end
      end
    end

    logic order_ok;
    logic region_ok;

    assign order_ok  = !i_aw_valid || stopped_r || (end_t'(i_aw_addr) == expected);
    assign region_ok = !i_aw_valid || ((i_aw_addr >= i_base) && (aw_end <= region_end));

`ifdef FORMAL
    always_ff @(posedge i_clk) begin
      if (i_rst_n && !i_pass_start) begin
        a_stage_order : assert (order_ok);
        a_stage_region : assert (region_ok);
        cover (aw_take && !fresh_r && !stopped_r && (aw_end == region_end));
      end
    end
`else
    a_stage_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_pass_start) order_ok)
    else $error("skr_wr_burst_props: staging burst out of record order");

    a_stage_region :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_pass_start) region_ok)
    else $error("skr_wr_burst_props: staging burst outside the staging range");
`endif
  end

endmodule
