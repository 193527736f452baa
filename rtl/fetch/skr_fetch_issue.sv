// Stripe command decoding and AXI read bursts of the stripe fetcher.
module skr_fetch_issue
  import skr_pkg::*;
  import skr_fetch_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_cmd_valid,
    output logic                        o_cmd_ready,
    input  stripe_cmd_t                 i_cmd,
    input  logic                        i_stop,
    input  beat_seq_t                   i_free_seq,
    input  logic                        i_plan_full,
    output logic                        o_plan_push,
    output fetch_plan_t                 o_plan,
    output logic                        o_axi_arvalid,
    input  logic                        i_axi_arready,
    output addr_t                       o_axi_araddr,
    output logic        [AXI_LEN_W-1:0] o_axi_arlen,
    input  logic                        i_burst_done,
    output logic                        o_busy,
    output logic                        o_drained
);

  localparam int unsigned PAGE_W = AXI_ADDR_W - 12;
  localparam int unsigned SPLIT = 20;
  localparam int unsigned OUTSTANDING_W = $clog2(AXI_MAX_READS + 1);
  localparam int unsigned COL_BYTE_W = 14;  // byte offset of a column in a 16-bit row
  localparam int unsigned LEN_W = BURST_BEATS_W;
  localparam int unsigned SPACE_MIN = BUF_BEATS - AXI_MAX_BEATS;
  localparam row_t FIRST_ROW = row_t'(-signed'(FILTER_REACH));

  typedef logic [PAGE_W-1:0] page_t;

  // COMMAND INTAKE
  logic accept;
  logic prep_col_r;  // column bounds being formed
  logic prep_byte_r;  // byte bounds being formed
  logic stripe_r;  // rows of the stripe being issued
  // The last-stripe flag is for the sequencer and is not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  stripe_cmd_t cmd_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ready comes from registered state alone. A command offered with the stop is
  // not taken, and the sequencer withdraws it in the next clock.
  assign o_cmd_ready = !prep_col_r && !prep_byte_r && !stripe_r && !i_plan_full;
  assign accept = i_cmd_valid && o_cmd_ready && !i_stop;

  always_ff @(posedge i_clk) begin
    if (accept) cmd_r <= i_cmd;
  end

  // COLUMN BOUNDS
  col_t col_first_r;
  col_t col_before_last_r;
  col_t col_edge_r;
  col_t fetch_first_r;  // first column read from memory
  col_t fetch_last_r;  // last column read from memory
  dim_t xe_r;
  row_t row_last_r;
  col_t col_first;
  col_t col_end;

  assign col_first = col_t'(cmd_r.x0) - col_t'(HALO);
  assign col_end   = col_t'(cmd_r.x0) + col_t'(cmd_r.width) + col_t'(HALO - 1);

  always_ff @(posedge i_clk) begin
    if (prep_col_r) begin
      col_first_r <= col_first;
      col_before_last_r <= col_end - col_t'(3);
      col_edge_r <= col_t'(cmd_r.frame_w) - col_t'(2);
      fetch_first_r <= col_first[COL_W-1] ? '0 : col_first;
      fetch_last_r  <= (col_end > col_t'(cmd_r.frame_w) - col_t'(1)) ?
          col_t'(cmd_r.frame_w) - col_t'(1) : col_end;
      xe_r <= cmd_r.x0 + cmd_r.width;
      row_last_r <= row_t'(cmd_r.frame_h) + row_t'(FILTER_REACH - 1);
    end
  end

  // BYTE BOUNDS
  logic                        wide;
  logic       [COL_BYTE_W-1:0] byte_first;
  logic       [COL_BYTE_W-1:0] byte_end;
  logic       [COL_BYTE_W-1:0] row_offset_r;  // first fetched beat, from the row start
  row_beats_t                  row_beats_r;
  logic       [COL_BYTE_W-5:0] beat_first;
  logic       [COL_BYTE_W-5:0] beat_end;

  assign wide       = (cmd_r.fmt != FMT_8BIT);
  assign byte_first = COL_BYTE_W'(fetch_first_r) << wide;
  assign byte_end   = COL_BYTE_W'(fetch_last_r + col_t'(1)) << wide;
  assign beat_first = byte_first[COL_BYTE_W-1:4];
  assign beat_end   = byte_end[COL_BYTE_W-1:4] + (COL_BYTE_W - 4)'(byte_end[3:0] != '0);

  always_ff @(posedge i_clk) begin
    if (prep_byte_r) begin
      row_offset_r <= {beat_first, 4'b0};
      row_beats_r  <= row_beats_t'(beat_end - beat_first);
    end
  end

  // PLAN
  assign o_plan_push = prep_byte_r;

  always_comb begin
    o_plan                 = '0;
    o_plan.fmt             = cmd_r.fmt;
    o_plan.x0              = cmd_r.x0;
    o_plan.xe              = xe_r;
    o_plan.col_first       = col_first_r;
    o_plan.col_before_last = col_before_last_r;
    o_plan.col_edge        = col_edge_r;
    o_plan.row_last        = row_last_r;
    o_plan.byte_first      = byte_first[3:0];
    o_plan.row_beats       = row_beats_t'(beat_end - beat_first);
  end

  // ROWS
  row_t                           row_r;
  addr_t                          row_addr_r;
  addr_t                          row_addr_next;
  logic                           row_step_r;  // the next row reads a new source row
  logic       [          SPLIT:0] row_low_sum_r;
  logic                           row_next_r;  // the row number and address advance
  logic                           row_sum_r;  // first burst address of the row being summed
  logic                           row_load_r;  // and being loaded
  logic       [     COL_BYTE_W:0] row_start_low_r;
  logic                           burst_r;  // bursts of the row being issued
  logic                           row_done;
  logic                           stripe_done;

  // BURSTS
  page_t                          page_r;
  page_beat_t                     page_beat_r;
  row_beats_t                     beats_left_r;
  logic       [        LEN_W-1:0] len;
  logic       [              8:0] beat_sum;
  addr_t                          row_start;
  logic                           issue;
  logic                           space_ok_r;
  logic                           outstanding_ok;
  beat_seq_t                      issue_seq_r;
  beat_seq_t                      issue_seq_nxt;
  beat_seq_t                      used;
  logic       [OUTSTANDING_W-1:0] outstanding_r;
  logic                           arvalid_r;
  addr_t                          araddr_r;
  logic       [    AXI_LEN_W-1:0] arlen_r;

  assign len = burst_beats(page_beat_r, BEATS_LEFT_W'(beats_left_r));
  assign beat_sum = {1'b0, page_beat_r} + 9'(len);

  // Space is judged on the previous clock's free point, which only lags, so the
  // check errs on the safe side and keeps the freeing path out of the issue logic.
  assign used = issue_seq_r - i_free_seq;
  assign issue_seq_nxt = issue ? issue_seq_r + beat_seq_t'(len) : issue_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) space_ok_r <= 1'b0;
    else space_ok_r <= (issue_seq_nxt - i_free_seq <= beat_seq_t'(SPACE_MIN));
  end
  assign outstanding_ok = (outstanding_r < OUTSTANDING_W'(AXI_MAX_READS));
  assign issue = burst_r && !i_stop && space_ok_r && outstanding_ok && (!arvalid_r || i_axi_arready);
  assign row_done = issue && (beats_left_r == row_beats_t'(len));
  assign stripe_done = row_done && (row_r == row_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_col_r  <= 1'b0;
      prep_byte_r <= 1'b0;
      stripe_r    <= 1'b0;
      row_next_r  <= 1'b0;
      row_sum_r   <= 1'b0;
      row_load_r  <= 1'b0;
      burst_r     <= 1'b0;
    end else if (i_stop) begin
      prep_col_r  <= 1'b0;
      prep_byte_r <= 1'b0;
      stripe_r    <= 1'b0;
      row_next_r  <= 1'b0;
      row_sum_r   <= 1'b0;
      row_load_r  <= 1'b0;
      burst_r     <= 1'b0;
    end else begin
      prep_col_r  <= accept;
      prep_byte_r <= prep_col_r;
      row_next_r  <= row_done && !stripe_done;
      row_sum_r   <= prep_byte_r || row_next_r;
      row_load_r  <= row_sum_r;
      if (prep_byte_r) stripe_r <= 1'b1;
      else if (stripe_done) stripe_r <= 1'b0;
      if (row_load_r) burst_r <= 1'b1;
      else if (row_done) burst_r <= 1'b0;
    end
  end

  // The next row address is summed over two clocks, split at bit SPLIT, because a
  // 40-bit add does not fit one clock. Rows advance at least four clocks apart.
  always_ff @(posedge i_clk) begin
    row_low_sum_r <= {1'b0, row_addr_r[SPLIT-1:0]} + {1'b0, cmd_r.src_pitch[SPLIT-1:0]};
  end

  assign row_addr_next = {
    row_addr_r[AXI_ADDR_W-1:SPLIT] + (AXI_ADDR_W - SPLIT)'(cmd_r.src_pitch[23:SPLIT]) +
        (AXI_ADDR_W - SPLIT)'(row_low_sum_r[SPLIT]),
    row_low_sum_r[SPLIT-1:0]
  };

  // Rows above the frame read row 0 and rows below it read row H - 1.
  always_ff @(posedge i_clk) begin
    if (prep_byte_r) begin
      row_r      <= FIRST_ROW;
      row_addr_r <= cmd_r.src_addr;
      row_step_r <= 1'b0;
    end else if (row_next_r) begin
      row_r <= row_r + row_t'(1);
      if (row_step_r) row_addr_r <= row_addr_next;
      row_step_r <= (row_r >= -row_t'(1)) && (row_r < row_t'(cmd_r.frame_h) - row_t'(2));
    end
  end

  // The first burst address of a row is summed over two clocks as well.
  always_ff @(posedge i_clk) begin
    row_start_low_r <= {1'b0, row_addr_r[COL_BYTE_W-1:0]} + {1'b0, row_offset_r};
  end

  assign row_start = {
    row_addr_r[AXI_ADDR_W-1:COL_BYTE_W] + (AXI_ADDR_W - COL_BYTE_W)'(row_start_low_r[COL_BYTE_W]),
    row_start_low_r[COL_BYTE_W-1:0]
  };

  always_ff @(posedge i_clk) begin
    if (row_load_r) begin
      {page_r, page_beat_r} <= row_start[AXI_ADDR_W-1:4];
      beats_left_r <= row_beats_r;
    end else if (issue) begin
      page_beat_r  <= beat_sum[7:0];
      beats_left_r <= beats_left_r - row_beats_t'(len);
      if (beat_sum[8]) page_r <= page_r + page_t'(1);
    end
  end

  // ADDRESS CHANNEL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r     <= 1'b0;
      issue_seq_r   <= '0;
      outstanding_r <= '0;
    end else begin
      if (issue) arvalid_r <= 1'b1;
      else if (i_axi_arready) arvalid_r <= 1'b0;
      issue_seq_r <= issue_seq_nxt;
      if (issue && !i_burst_done) outstanding_r <= outstanding_r + 1'b1;
      if (!issue && i_burst_done) outstanding_r <= outstanding_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      araddr_r <= {page_r, page_beat_r, 4'b0};
      arlen_r  <= AXI_LEN_W'(len - 1'b1);
    end
  end

  assign o_axi_arvalid = arvalid_r;
  assign o_axi_araddr = araddr_r;
  assign o_axi_arlen = arlen_r;

  // STATUS
  assign o_busy = prep_col_r || prep_byte_r || stripe_r;
  assign o_drained = !arvalid_r && (outstanding_r == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_x0_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> !i_cmd.x0[0] && !i_cmd.width[0])
  else $error("skr_fetch_issue: stripe columns must be even");

  a_row_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_load_r |-> row_start[3:0] == '0)
  else $error("skr_fetch_issue: row address not aligned to a beat");

  a_row_sum_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_next_r |-> $stable(row_addr_r))
  else $error("skr_fetch_issue: row address sum not ready");

  logic ar_wait;
  logic [AXI_ADDR_W+AXI_LEN_W:0] ar_word;

  assign ar_wait = arvalid_r && !i_axi_arready;
  assign ar_word = {arvalid_r, araddr_r, arlen_r};

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && ar_wait |=> $stable(ar_word))
  else $error("skr_fetch_issue: AR changed before it was accepted");

  a_ar_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> (9'(page_beat_r) + 9'(len) <= 9'(PAGE_BEATS)) && (len != '0))
  else $error("skr_fetch_issue: burst crosses 4 KB");

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= OUTSTANDING_W'(AXI_MAX_READS))
  else $error("skr_fetch_issue: too many reads outstanding");

  a_reserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= beat_seq_t'(BUF_BEATS))
  else $error("skr_fetch_issue: buffer over-reserved");

  a_done_has_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst_done |-> outstanding_r != '0)
  else $error("skr_fetch_issue: last read beat without a burst");

  a_plan_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_plan_push |-> !i_plan_full)
  else $error("skr_fetch_issue: plan pushed into a full queue");
`endif

endmodule
