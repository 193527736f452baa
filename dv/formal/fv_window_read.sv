// Proof environment of the window read addressing: requests of legal footprint and free row state.
module fv_window_read
  import skr_pkg::*;
  import skr_window_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_flush,
    input logic        i_hold,
    input dim_t        i_frame_w,
    input dim_t        i_frame_h,
    input logic        i_req_valid,
    input logic        i_req_port,
    input win_req_t    i_req,
    input pair_count_t i_newest_pair,
    input slot_t       i_newest_slot,
    input dim_t        i_x0
);

  // RESET
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // DESIGN
  slot_t                               x0_slot;
  logic                                busy;
  logic                                bank_valid;
  logic                                bank_port;
  logic       [      LEVEL_W-1:0]      bank_level;
  logic       [NUM_WIN_BANKS-1:0]      bank_mask;
  bank_addr_t [NUM_WIN_BANKS-1:0]      bank_addr;
  bank_t      [     READ_PIX-1:0]      pix_bank;
  logic       [     READ_PIX-1:0][1:0] pix_sub;
  frac_t      [   WIN_POINTS-1:0]      frac_x;
  frac_t      [   WIN_POINTS-1:0]      frac_y;

  skr_window_read u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_hold       (i_hold),
      .i_frame_w    (i_frame_w),
      .i_frame_h    (i_frame_h),
      .i_req_valid  (i_req_valid),
      .i_req_port   (i_req_port),
      .i_req        (i_req),
      .i_newest_pair(i_newest_pair),
      .i_newest_slot(i_newest_slot),
      .o_x0_slot    (x0_slot),
      .i_x0         (i_x0),
      .o_busy       (busy),
      .o_bank_valid (bank_valid),
      .o_bank_port  (bank_port),
      .o_bank_level (bank_level),
      .o_bank_mask  (bank_mask),
      .o_bank_addr  (bank_addr),
      .o_pix_bank   (pix_bank),
      .o_pix_sub    (pix_sub),
      .o_frac_x     (frac_x),
      .o_frac_y     (frac_y)
  );

  // PROPERTIES
  skr_window_read_props #(
      .READ_PIX     (READ_PIX),
      .NUM_WIN_BANKS(NUM_WIN_BANKS),
      .BANK_ADDR_W  (BANK_ADDR_W)
  ) u_props (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_valid    (u_read.r4_valid_r),
      .i_pix_bank (u_read.pix_bank),
      .i_pix_addr (u_read.pix_addr),
      .i_bank_mask(u_read.bank_mask),
      .i_bank_addr(u_read.bank_addr)
  );

  // FOOTPRINT
  // A requester keeps its four points within a 6 x 6 pixel footprint, so their integer
  // positions lie within 5 of each other on each axis, and within 4,096 pixels of the
  // octave origin. Frames are at least 8 pixels on a side.
  localparam int SPAN = 5;

  function automatic int pos_int(input lattice_t value);
    return (int'($signed(value)) + 128) >>> 16;
  endfunction

  function automatic logic request_ok(input win_req_t req);
    logic ok;
    ok = 1'b1;
    for (int a = 0; a < WIN_POINTS; a++) begin
      if ((pos_int(req.px[a]) < -4096) || (pos_int(req.px[a]) > 4095)) ok = 1'b0;
      if ((pos_int(req.py[a]) < -4096) || (pos_int(req.py[a]) > 4095)) ok = 1'b0;
      for (int b = 0; b < WIN_POINTS; b++) begin
        if (pos_int(req.px[a]) - pos_int(req.px[b]) > SPAN) ok = 1'b0;
        if (pos_int(req.py[a]) - pos_int(req.py[b]) > SPAN) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  always_comb begin
    if (i_rst_n) begin
      assume ((i_frame_w >= dim_t'(8)) && (i_frame_h >= dim_t'(8)));
      if (i_req_valid) assume (request_ok(i_req));
    end
  end

endmodule
