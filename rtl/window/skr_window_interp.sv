// Window read data: pixel selection from the banks and the bilinear sample of each point.
module skr_window_interp
  import skr_pkg::*;
  import skr_window_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_flush,
    input  logic                                i_valid,      // banks read in the previous clock
    input  logic                                i_port,
    input  logic       [      LEVEL_W-1:0]      i_level,
    input  bank_word_t [NUM_WIN_BANKS-1:0]      i_bank_data,
    input  bank_t      [     READ_PIX-1:0]      i_pix_bank,
    input  logic       [     READ_PIX-1:0][1:0] i_pix_sub,
    input  frac_t      [   WIN_POINTS-1:0]      i_frac_x,
    input  frac_t      [   WIN_POINTS-1:0]      i_frac_y,
    output logic                                o_busy,
    output logic                                o_rsp_valid,
    output logic                                o_rsp_port,
    output win_rsp_t                            o_rsp
);

  localparam int unsigned PRODUCT_W = HORZ_W;  // a 9-bit weight times a pixel fits 24 bits

  typedef logic [WEIGHT_W-1:0] weight_t;

  function automatic weight_t weight_low(input frac_t frac);
    return weight_t'(WEIGHT_ONE) - weight_t'(frac);
  endfunction

  // PIXEL SELECTION
  logic s0_valid_r;
  logic s0_port_r;
  pix_t [READ_PIX-1:0] s0_pix_r;
  frac_t [WIN_POINTS-1:0] s0_frac_x_r;
  frac_t [WIN_POINTS-1:0] s0_frac_y_r;
  quad_t [NUM_WIN_BANKS-1:0] level_quad;
  pix_t [READ_PIX-1:0] pix;

  // Levels 1 to 3 sit at words 0 to 2. The unused level number 0 selects
  // nothing, where an index of i_level - 1 would read past the word.
  always_comb begin
    for (int unsigned bank = 0; bank < NUM_WIN_BANKS; bank++) begin
      level_quad[bank] = '0;
      for (int unsigned level = 0; level < NUM_LEVELS; level++) begin
        if (i_level == LEVEL_W'(level + 1)) level_quad[bank] = i_bank_data[bank][level];
      end
    end
  end

  for (genvar index = 0; index < READ_PIX; index++) begin : g_select
    assign pix[index] = level_quad[i_pix_bank[index]][i_pix_sub[index]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) s0_valid_r <= 1'b0;
    else s0_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s0_port_r   <= i_port;
      s0_pix_r    <= pix;
      s0_frac_x_r <= i_frac_x;
      s0_frac_y_r <= i_frac_y;
    end
  end

  // HORIZONTAL PRODUCTS
  // Pixel 4 p + 2 r + c is (x_c, y_r) of point p.
  logic s1_valid_r;
  logic s1_port_r;
  logic [READ_PIX-1:0][PRODUCT_W-1:0] s1_product_r;
  frac_t [WIN_POINTS-1:0] s1_frac_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) s1_valid_r <= 1'b0;
    else s1_valid_r <= s0_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r) begin
      s1_port_r   <= s0_port_r;
      s1_frac_y_r <= s0_frac_y_r;
      for (int index = 0; index < READ_PIX; index++) begin
        if (index % 2 == 0) begin
          s1_product_r[index] <= PRODUCT_W'(weight_low(s0_frac_x_r[index/4])) *
              PRODUCT_W'(s0_pix_r[index]);
        end else begin
          s1_product_r[index] <= PRODUCT_W'(s0_frac_x_r[index/4]) * PRODUCT_W'(s0_pix_r[index]);
        end
      end
    end
  end

  // T AND B
  // Index 2 p is t and 2 p + 1 is b of point p.
  logic s2_valid_r;
  logic s2_port_r;
  logic [2*WIN_POINTS-1:0][HORZ_W-1:0] s2_horz_r;
  frac_t [WIN_POINTS-1:0] s2_frac_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_port_r   <= s1_port_r;
      s2_frac_y_r <= s1_frac_y_r;
      for (int row = 0; row < 2 * WIN_POINTS; row++) begin
        s2_horz_r[row] <= s1_product_r[2*row] + s1_product_r[2*row+1];
      end
    end
  end

  // VERTICAL PRODUCTS
  logic s3_valid_r;
  logic s3_port_r;
  logic [2*WIN_POINTS-1:0][VERT_W-1:0] s3_product_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_port_r <= s2_port_r;
      for (int point = 0; point < WIN_POINTS; point++) begin
        s3_product_r[2*point] <= VERT_W'(weight_low(
            s2_frac_y_r[point]
        )) * VERT_W'(s2_horz_r[2*point]);
        s3_product_r[2*point+1] <= VERT_W'(s2_frac_y_r[point]) * VERT_W'(s2_horz_r[2*point+1]);
      end
    end
  end

  // SAMPLES
  // The sum stays below 2^32 and rounds to an 18-bit sample.
  logic s4_valid_r;
  logic s4_port_r;
  win_rsp_t s4_rsp_r;
  logic [WIN_POINTS-1:0][VERT_W:0] vert_sum;

  for (genvar point = 0; point < WIN_POINTS; point++) begin : g_sum
    assign vert_sum[point] = (VERT_W + 1)'(s3_product_r[2*point]) +
        (VERT_W + 1)'(s3_product_r[2*point+1]) + (VERT_W + 1)'(SAMPLE_ROUND);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) s4_valid_r <= 1'b0;
    else s4_valid_r <= s3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_port_r <= s3_port_r;
      for (int point = 0; point < WIN_POINTS; point++) begin
        s4_rsp_r[point] <= sample_t'(vert_sum[point] >> SAMPLE_SHIFT);
      end
    end
  end

  assign o_rsp_valid = s4_valid_r;
  assign o_rsp_port = s4_port_r;
  assign o_rsp = s4_rsp_r;
  assign o_busy = s0_valid_r || s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> i_level != 2'd0)
  else $error("skr_window_interp: level outside 1 to 3");

  for (genvar point = 0; point < WIN_POINTS; point++) begin : g_range
    a_sample_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        s3_valid_r |-> vert_sum[point][VERT_W] == 1'b0)
    else $error("skr_window_interp: vertical sum overflow");
  end
`endif

endmodule
