// Proof environment of the window memory's bank arbitration: free streams and requests.
module fv_window
  import skr_pkg::*;
  import skr_window_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_flush,
    input dim_t        i_frame_w,
    input dim_t        i_frame_h,
    input logic        i_freeze,
    input logic        i_g_valid,
    input gauss_pair_t i_g,
    input row_count_t  i_oldest_row,
    input logic        i_desc_valid,
    input win_req_t    i_desc_req,
    input logic        i_ori_valid,
    input win_req_t    i_ori_req
);

  // RESET
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // DESIGN
  logic       freeze_req;
  row_count_t newest_row;
  row_count_t first_row;
  logic       desc_ready;
  logic       desc_rsp_valid;
  win_rsp_t   desc_rsp;
  logic       ori_ready;
  logic       ori_rsp_valid;
  win_rsp_t   ori_rsp;
  logic       idle;

  skr_window u_window (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_frame_w       (i_frame_w),
      .i_frame_h       (i_frame_h),
      .i_freeze        (i_freeze),
      .i_g_valid       (i_g_valid),
      .i_g             (i_g),
      .i_oldest_row    (i_oldest_row),
      .o_freeze_req    (freeze_req),
      .o_newest_row    (newest_row),
      .o_first_row     (first_row),
      .o_desc_ready    (desc_ready),
      .i_desc_valid    (i_desc_valid),
      .i_desc_req      (i_desc_req),
      .o_desc_rsp_valid(desc_rsp_valid),
      .o_desc_rsp      (desc_rsp),
      .o_ori_ready     (ori_ready),
      .i_ori_valid     (i_ori_valid),
      .i_ori_req       (i_ori_req),
      .o_ori_rsp_valid (ori_rsp_valid),
      .o_ori_rsp       (ori_rsp),
      .o_idle          (idle)
  );

  // PROPERTIES
  skr_window_props #(
      .NUM_WIN_BANKS(NUM_WIN_BANKS)
  ) u_props (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_bank_valid (u_window.bank_valid),
      .i_hold       (u_window.hold),
      .i_bank_mask  (u_window.bank_mask),
      .i_read_en    (u_window.read_en),
      .i_write_en   (u_window.write_en),
      .i_queue_empty(u_window.queue_empty)
  );

  // REQUESTS
  // Frames are at least 8 pixels on a side. Requests are left free, because the bank
  // rule does not depend on their footprint.
  always_comb begin
    if (i_rst_n) assume ((i_frame_w >= dim_t'(8)) && (i_frame_h >= dim_t'(8)));
  end

endmodule
