// APB4 register file with staged frame settings, status, interrupt and counters.
module skr_regs
  import skr_pkg::*;
#(
    parameter bit DESC_EN   = 1'b1,
    parameter bit BUDGET_EN = 1'b1
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // APB4
    input  logic                                  i_psel,
    input  logic                                  i_penable,
    input  logic                                  i_pwrite,
    input  logic         [  APB_ADDR_W-1:0]       i_paddr,
    input  logic         [            31:0]       i_pwdata,
    input  logic         [             3:0]       i_pstrb,
    output logic         [            31:0]       o_prdata,
    output logic                                  o_pready,
    output logic                                  o_pslverr,
    // Sequencer
    output logic                                  o_start,
    output logic                                  o_abort,
    output frame_cfg_t                            o_staged,
    output logic                                  o_staged_format_ok,
    output logic         [   NUM_BANKS-1:0]       o_staged_kernels_ok,
    output logic                                  o_staged_settled,
    output logic         [    AXI_ADDR_W:0]       o_stage_end,
    output logic         [    AXI_ADDR_W:0]       o_ring_end,
    output logic         [    AXI_ADDR_W:0]       o_in_end,
    output logic         [    AXI_ADDR_W:0]       o_base_end         [MAX_OCTAVES-1:1],
    input  logic                                  i_begin,
    input  logic                                  i_ring_clear,
    input  logic                                  i_refuse,
    input  cfg_code_e                             i_cfg_code,
    input  logic                                  i_busy,
    input  logic                                  i_held,
    input  logic                                  i_drain_wait,
    input  logic                                  i_merge,
    input  logic         [             1:0]       i_octave,
    input  logic                                  i_done,
    input  logic         [     NUM_ERR-1:0]       i_err_set,
    // Working copy
    output frame_cfg_t                            o_cfg,
    output kernel_bank_t [   NUM_BANKS-1:0]       o_kernels,
    // Ring indices
    output logic         [            15:0]       o_rd_index,
    input  logic         [            15:0]       i_wr_index,
    // Counters and interrupt
    input  logic         [NUM_COUNTERS-1:0][31:0] i_count_inc,
    output logic                                  o_irq
);

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned INDEX_W = 16;
  localparam logic [INDEX_W-1:0] WATERMARK_RESET = 16'hFFFF;
  localparam int unsigned BASE_REGS = 3;  // address low, address high, pitch
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned SCALE_W = $clog2(NUM_SCALES);
  localparam int unsigned TAP_W = $clog2(TAPS_HALF);
  localparam int unsigned COUNTER_SEL_W = 6;  // top bit picks the frame-end copy
  localparam int unsigned LAST_SEL = 32'(REG_LAST_CNT_OFFSET >> WORD_LSB);

  // Bits 31:1 of FORMAT are kept so that the start check can refuse them.
  localparam int unsigned FORMAT_HIGH_W = 31;

  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // STAGED WRITE PIPELINE
  // A write to a staged register or coefficient lands a clock after its access
  // phase, so the settled flag can fall in the clock before the staged copy
  // changes. APB leaves a clock between two access phases, and the decode
  // below takes the held address in that clock.
  logic access;
  logic wr_access;
  logic rd_access;
  logic in_staged;
  logic staged_write;
  logic [APB_ADDR_W-1:0] staged_addr_r;
  logic [31:0] staged_data_r;
  logic [3:0] staged_strb_r;
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] wdata;
  logic [3:0] wstrb;

  assign access = i_psel && i_penable;
  assign wr_access = access && i_pwrite;
  assign rd_access = access && !i_pwrite;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_write  <= 1'b0;
      staged_addr_r <= '0;
      staged_data_r <= '0;
      staged_strb_r <= '0;
    end else begin
      staged_write <= wr_access && in_staged;
      if (wr_access && in_staged) begin
        staged_addr_r <= i_paddr;
        staged_data_r <= i_pwdata;
        staged_strb_r <= i_pstrb;
      end
    end
  end

  assign addr  = staged_write ? staged_addr_r : i_paddr;
  assign wdata = staged_write ? staged_data_r : i_pwdata;
  assign wstrb = staged_write ? staged_strb_r : i_pstrb;

  // ACCESS DECODE
  logic [APB_ADDR_W-1:0] word_addr;
  logic in_base;
  logic [1:0] base_octave;  // octave - 1
  logic [1:0] base_reg;
  logic in_counter;
  logic [COUNTER_SEL_W-1:0] counter_sel;
  logic in_coef;
  logic [BANK_W-1:0] coef_bank;
  logic [SCALE_W-1:0] coef_scale;
  logic [TAP_W-1:0] coef_tap;
  logic mapped;

  assign word_addr = {addr[APB_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};

  assign base_octave = addr[5:4];
  assign base_reg = addr[3:2];
  assign in_base = (addr[APB_ADDR_W-1:6] == REG_BASE1_ADDR_LO[APB_ADDR_W-1:6]) &&
      (32'(base_octave) < MAX_OCTAVES - 1) && (32'(base_reg) < BASE_REGS);

  assign counter_sel = addr[7:2];
  assign in_counter = (addr[APB_ADDR_W-1:8] == REG_CNT_CANDIDATES[APB_ADDR_W-1:8]) &&
      (32'(counter_sel[COUNTER_SEL_W-2:0]) < NUM_COUNTERS);

  assign coef_bank = addr[9];
  assign coef_scale = addr[8:6];
  assign coef_tap = addr[5:2];
  assign in_coef = (addr[APB_ADDR_W-1:10] == REG_COEF[APB_ADDR_W-1:10]) &&
      (32'(coef_scale) < NUM_SCALES);

  always_comb begin
    case (word_addr)
      REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_INT_ENABLE, REG_INT_STATUS, REG_ERR_INFO,
      REG_RING_RD, REG_RING_WR, REG_RING_WATERMARK, REG_IN_ADDR_LO, REG_IN_ADDR_HI,
      REG_IN_PITCH, REG_FRAME_SIZE, REG_FORMAT, REG_OCTAVES, REG_STRIPE_W, REG_CONTRAST,
      REG_EDGE_RATIO, REG_BUDGET, REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE,
      REG_STAGE_BASE_LO, REG_STAGE_BASE_HI, REG_STAGE_SIZE:
      mapped = 1'b1;
      default: mapped = in_base || in_counter || in_coef;
    endcase
  end

  always_comb begin
    case (word_addr)
      REG_IN_ADDR_LO, REG_IN_ADDR_HI, REG_IN_PITCH, REG_FRAME_SIZE, REG_FORMAT, REG_OCTAVES,
      REG_STRIPE_W, REG_CONTRAST, REG_EDGE_RATIO, REG_BUDGET, REG_RING_BASE_LO, REG_RING_BASE_HI,
      REG_RING_SIZE, REG_STAGE_BASE_LO, REG_STAGE_BASE_HI, REG_STAGE_SIZE:
      in_staged = 1'b1;
      default: in_staged = in_base || in_coef;
    endcase
  end

  logic unused_byte_addr;

  assign unused_byte_addr = ^addr[WORD_LSB-1:0];
  // PREADY follows the reset input, so an access in the clock after reset completes at once.
  assign o_pready = i_rst_n;
  assign o_pslverr = access && !mapped;

  // CONTROL
  // Start and abort leave from flops, a clock after the access phase.
  logic ctrl_write;
  logic start_r;
  logic abort_r;

  assign ctrl_write = wr_access && (word_addr == REG_CTRL) && i_pstrb[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      start_r <= ctrl_write && i_pwdata[CTRL_START] && !i_pwdata[CTRL_ABORT];
      abort_r <= ctrl_write && i_pwdata[CTRL_ABORT];
    end
  end

  assign o_start = start_r;
  assign o_abort = abort_r;

  // STAGED SETTINGS
  frame_cfg_t staged_r;
  logic [FORMAT_HIGH_W-1:0] format_high_r;
  logic [31:0] merged;
  logic [31:0] base_lo_old;
  logic [31:0] base_hi_old;
  logic [31:0] base_pitch_old;

  always_comb begin
    base_lo_old = '0;
    base_hi_old = '0;
    base_pitch_old = '0;
    for (int octave = 1; octave < MAX_OCTAVES; octave++) begin
      if (32'(base_octave) == octave - 1) begin
        base_lo_old = staged_r.base_addr[octave][31:0];
        base_hi_old = 32'(staged_r.base_addr[octave][AXI_ADDR_W-1:32]);
        base_pitch_old = 32'(staged_r.base_pitch[octave]);
      end
    end
  end

  always_comb begin
    logic [31:0] old_value;
    case (word_addr)
      REG_IN_ADDR_LO: old_value = staged_r.in_addr[31:0];
      REG_IN_ADDR_HI: old_value = 32'(staged_r.in_addr[AXI_ADDR_W-1:32]);
      REG_IN_PITCH: old_value = 32'(staged_r.in_pitch);
      REG_FRAME_SIZE: old_value = {4'b0, staged_r.frame_h, 4'b0, staged_r.frame_w};
      REG_FORMAT: old_value = {format_high_r, staged_r.fmt10};
      REG_OCTAVES: old_value = 32'(staged_r.octaves);
      REG_STRIPE_W: old_value = 32'(staged_r.stripe_w);
      REG_CONTRAST: old_value = 32'(staged_r.contrast);
      REG_EDGE_RATIO: old_value = 32'(staged_r.edge_ratio);
      REG_BUDGET: old_value = 32'(staged_r.budget);
      REG_RING_BASE_LO: old_value = staged_r.ring_base[31:0];
      REG_RING_BASE_HI: old_value = 32'(staged_r.ring_base[AXI_ADDR_W-1:32]);
      REG_RING_SIZE: old_value = 32'(staged_r.ring_size);
      REG_STAGE_BASE_LO: old_value = staged_r.stage_base[31:0];
      REG_STAGE_BASE_HI: old_value = 32'(staged_r.stage_base[AXI_ADDR_W-1:32]);
      REG_STAGE_SIZE: old_value = 32'(staged_r.stage_size);
      default: begin
        case (base_reg)
          2'd0: old_value = base_lo_old;
          2'd1: old_value = base_hi_old;
          default: old_value = base_pitch_old;
        endcase
      end
    endcase
    merged = merge_bytes(old_value, wdata, wstrb);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_r      <= '0;
      format_high_r <= '0;
    end else if (staged_write) begin
      case (word_addr)
        REG_IN_ADDR_LO: staged_r.in_addr[31:0] <= merged;
        REG_IN_ADDR_HI: staged_r.in_addr[AXI_ADDR_W-1:32] <= merged[AXI_ADDR_W-33:0];
        REG_IN_PITCH: staged_r.in_pitch <= merged[23:0];
        REG_FRAME_SIZE: begin
          staged_r.frame_w <= merged[DIM_W-1:0];
          staged_r.frame_h <= merged[16+:DIM_W];
        end
        REG_FORMAT: begin
          staged_r.fmt10 <= merged[0];
          format_high_r  <= merged[31:1];
        end
        REG_OCTAVES: staged_r.octaves <= merged[2:0];
        REG_STRIPE_W: staged_r.stripe_w <= merged[9:0];
        REG_CONTRAST: staged_r.contrast <= merged[15:0];
        REG_EDGE_RATIO: staged_r.edge_ratio <= merged[7:0];
        REG_BUDGET: staged_r.budget <= merged[3:0];
        REG_RING_BASE_LO: staged_r.ring_base[31:0] <= merged;
        REG_RING_BASE_HI: staged_r.ring_base[AXI_ADDR_W-1:32] <= merged[AXI_ADDR_W-33:0];
        REG_RING_SIZE: staged_r.ring_size <= merged[15:0];
        REG_STAGE_BASE_LO: staged_r.stage_base[31:0] <= merged;
        REG_STAGE_BASE_HI: staged_r.stage_base[AXI_ADDR_W-1:32] <= merged[AXI_ADDR_W-33:0];
        REG_STAGE_SIZE: staged_r.stage_size <= merged[15:0];
        default: begin
          for (int octave = 1; octave < MAX_OCTAVES; octave++) begin
            if (in_base && 32'(base_octave) == octave - 1) begin
              case (base_reg)
                2'd0: staged_r.base_addr[octave][31:0] <= merged;
                2'd1: staged_r.base_addr[octave][AXI_ADDR_W-1:32] <= merged[AXI_ADDR_W-33:0];
                default: staged_r.base_pitch[octave] <= merged[23:0];
              endcase
            end
          end
        end
      endcase
    end
  end

  assign o_staged = staged_r;
  assign o_staged_format_ok = (format_high_r == '0);

  // OVERLAP RANGES
  // Any write to a staged address holds off a frame begin for the settle
  // time, whatever its strobes, coefficients included.
  logic ranges_settled;

  skr_cfg_ranges #(
      .DESC_EN(DESC_EN)
  ) u_ranges (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_staged      (staged_r),
      .i_staged_write(staged_write),
      .o_settled     (ranges_settled),
      .o_stage_end   (o_stage_end),
      .o_ring_end    (o_ring_end),
      .o_in_end      (o_in_end),
      .o_base_end    (o_base_end)
  );

  assign o_staged_settled = ranges_settled && !staged_write;

  // WORKING COPY
  frame_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cfg_r <= '0;
    else if (i_begin) cfg_r <= staged_r;
  end

  assign o_cfg = cfg_r;

  // COEFFICIENTS
  logic [31:0] coef_rdata;

  skr_coef_regs u_coef (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bank     (coef_bank),
      .i_scale    (coef_scale),
      .i_tap      (coef_tap),
      .i_wr_en    (staged_write && in_coef),
      .i_wdata    (wdata[COEF_W-1:0]),
      .i_wstrb    (wstrb[2:0]),
      .o_rdata    (coef_rdata),
      .i_capture  (i_begin),
      .o_staged_ok(o_staged_kernels_ok),
      .o_kernels  (o_kernels)
  );

  // RING INDICES AND WATERMARK
  logic [INDEX_W-1:0] rd_index_r;
  logic [INDEX_W-1:0] rd_index_nxt;
  logic [INDEX_W-1:0] watermark_r;
  logic [INDEX_W-1:0] rd_index_new;
  logic rd_index_write;
  logic rd_index_bad;
  logic rd_index_held;  // the new index lies in RING_RD..RING_WR
  logic [INDEX_W-1:0] fill;
  logic watermark_hit;

  assign rd_index_write = wr_access && (word_addr == REG_RING_RD);
  assign rd_index_new = INDEX_W'(merge_bytes(32'(rd_index_r), i_pwdata, i_pstrb));

  // The host may free only records it holds. The write index is taken before this
  // clock's edge, so a record made visible in the same clock is not yet held.
  assign rd_index_held = (rd_index_r <= i_wr_index) ?
      ((rd_index_new >= rd_index_r) && (rd_index_new <= i_wr_index)) :
      ((rd_index_new >= rd_index_r) || (rd_index_new <= i_wr_index));
  assign rd_index_bad = rd_index_write && ((rd_index_new >= cfg_r.ring_size) || !rd_index_held);

  always_comb begin
    rd_index_nxt = rd_index_r;
    if (i_ring_clear) rd_index_nxt = '0;
    else if (rd_index_write && !rd_index_bad) rd_index_nxt = rd_index_new;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_index_r <= '0;
    else rd_index_r <= rd_index_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) watermark_r <= WATERMARK_RESET;
    else if (wr_access && (word_addr == REG_RING_WATERMARK)) begin
      watermark_r <= INDEX_W'(merge_bytes(32'(watermark_r), i_pwdata, i_pstrb));
    end
  end

  // Both indices stay below the ring size, so one correction makes the modulo.
  // The fill is registered before the compare to keep the subtract and the
  // compare out of one clock, so the source follows the indices a clock late.
  logic [INDEX_W-1:0] fill_r;

  assign fill = (i_wr_index >= rd_index_r) ? i_wr_index - rd_index_r :
      i_wr_index - rd_index_r + cfg_r.ring_size;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_r <= '0;
    else fill_r <= fill;
  end

  assign watermark_hit = fill_r > watermark_r;

  assign o_rd_index = rd_index_r;

  // ERRORS AND INTERRUPT
  logic [NUM_ERR-1:0] err_r;
  logic [NUM_ERR-1:0] err_set;
  logic [NUM_ERR-1:0] err_clear;
  logic [NUM_INT-1:0] int_enable_r;
  logic [NUM_INT-1:0] int_status_r;
  logic [NUM_INT-1:0] int_set;
  logic [NUM_INT-1:0] int_clear;
  cfg_code_e cfg_code_r;

  always_comb begin
    err_set = i_err_set;
    err_set[ERR_RD_INDEX] = rd_index_bad;
  end

  assign err_clear = (wr_access && (word_addr == REG_ERR_INFO) && i_pstrb[0]) ? i_pwdata[NUM_ERR-1:0] : '0;

  always_comb begin
    int_set = '0;
    int_set[INT_DONE] = i_done;
    int_set[INT_ERROR] = err_set[ERR_CFG] || err_set[ERR_AXI_READ] || err_set[ERR_AXI_WRITE] ||
        err_set[ERR_START_OVERRUN] || err_set[ERR_RD_INDEX] || err_set[ERR_STAGE_FULL];
    int_set[INT_WATERMARK] = watermark_hit;
  end

  assign int_clear = (wr_access && (word_addr == REG_INT_STATUS) && i_pstrb[0]) ? i_pwdata[NUM_INT-1:0] : '0;

  // A source that sets a bit wins over a clear in the same clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r        <= '0;
      int_status_r <= '0;
      int_enable_r <= '0;
      cfg_code_r   <= CFG_OK;
    end else begin
      err_r        <= (err_r & ~err_clear) | err_set;
      int_status_r <= (int_status_r & ~int_clear) | int_set;
      if (wr_access && (word_addr == REG_INT_ENABLE) && i_pstrb[0]) begin
        int_enable_r <= i_pwdata[NUM_INT-1:0];
      end
      if (i_refuse) cfg_code_r <= i_cfg_code;
    end
  end

  assign o_irq = |(int_status_r & int_enable_r);

  // COUNTERS
  // Every increment is registered first. The sequencer raises DONE a clock
  // after the frame's last event, so every counter is final when INT_STATUS.DONE
  // reads 1. The frame-end copies are loaded from the counters' next values at
  // the edge that sets INT_STATUS.DONE, because the frame's last increments are
  // still in count_inc_r in the clock of i_done. A held frame's begin comes a
  // clock later and clears only the counters.
  logic [NUM_COUNTERS-1:0][31:0] count;
  logic [NUM_COUNTERS-1:0][31:0] count_last;
  logic [NUM_COUNTERS-1:0][31:0] count_inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_inc_r <= '0;
    else count_inc_r <= i_count_inc;
  end

  skr_counters #(
      .NUM  (NUM_COUNTERS),
      .WIDTH(32)
  ) u_counters (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear  (i_begin),
      .i_capture(i_done),
      .i_inc    (count_inc_r),
      .o_count  (count),
      .o_last   (count_last)
  );

  // READ DATA
  logic [31:0] rdata;
  logic [31:0] status;
  logic [31:0] build;

  always_comb begin
    status = '0;
    status[STATUS_BUSY] = i_busy;
    status[STATUS_HELD] = i_held;
    status[STATUS_DRAIN_WAIT] = i_drain_wait;
    status[STATUS_MERGE] = i_merge;
    status[STATUS_OCTAVE_LSB+:2] = i_octave;
    status[STATUS_CFG_CODE_LSB+:8] = cfg_code_r;
  end

  assign build = {16'b0, VERSION, 6'b0, BUDGET_EN, DESC_EN};

  always_comb begin
    rdata = '0;
    case (word_addr)
      REG_ID: rdata = ID_VALUE;
      REG_BUILD: rdata = build;
      REG_STATUS: rdata = status;
      REG_INT_ENABLE: rdata = 32'(int_enable_r);
      REG_INT_STATUS: rdata = 32'(int_status_r);
      REG_ERR_INFO: rdata = 32'(err_r);
      REG_RING_RD: rdata = 32'(rd_index_r);
      REG_RING_WR: rdata = 32'(i_wr_index);
      REG_RING_WATERMARK: rdata = 32'(watermark_r);
      REG_IN_ADDR_LO: rdata = staged_r.in_addr[31:0];
      REG_IN_ADDR_HI: rdata = 32'(staged_r.in_addr[AXI_ADDR_W-1:32]);
      REG_IN_PITCH: rdata = 32'(staged_r.in_pitch);
      REG_FRAME_SIZE: rdata = {4'b0, staged_r.frame_h, 4'b0, staged_r.frame_w};
      REG_FORMAT: rdata = {format_high_r, staged_r.fmt10};
      REG_OCTAVES: rdata = 32'(staged_r.octaves);
      REG_STRIPE_W: rdata = 32'(staged_r.stripe_w);
      REG_CONTRAST: rdata = 32'(staged_r.contrast);
      REG_EDGE_RATIO: rdata = 32'(staged_r.edge_ratio);
      REG_BUDGET: rdata = 32'(staged_r.budget);
      REG_RING_BASE_LO: rdata = staged_r.ring_base[31:0];
      REG_RING_BASE_HI: rdata = 32'(staged_r.ring_base[AXI_ADDR_W-1:32]);
      REG_RING_SIZE: rdata = 32'(staged_r.ring_size);
      REG_STAGE_BASE_LO: rdata = staged_r.stage_base[31:0];
      REG_STAGE_BASE_HI: rdata = 32'(staged_r.stage_base[AXI_ADDR_W-1:32]);
      REG_STAGE_SIZE: rdata = 32'(staged_r.stage_size);
      default: begin
        if (in_base) begin
          case (base_reg)
            2'd0: rdata = base_lo_old;
            2'd1: rdata = base_hi_old;
            default: rdata = base_pitch_old;
          endcase
        end else if (in_counter) begin
          for (int index = 0; index < NUM_COUNTERS; index++) begin
            if (32'(counter_sel) == index) rdata = count[index];
            if (32'(counter_sel) == LAST_SEL + index) rdata = count_last[index];
          end
        end else if (in_coef) begin
          rdata = coef_rdata;
        end
      end
    endcase
  end

  assign o_prdata = rd_access ? rdata : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_index_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cfg_r.ring_size == '0) ? (rd_index_r == '0) : (rd_index_r < cfg_r.ring_size))
  else $error("skr_regs: read index outside the working ring");

  a_rd_index_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_ring_clear && (rd_index_nxt != rd_index_r) |-> rd_index_held)
  else $error("skr_regs: read index moved past the records the host holds");

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(int_status_r & int_enable_r))
  else $error("skr_regs: interrupt does not follow the enabled status");

  a_staged_write_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_write |-> !access)
  else $error("skr_regs: access phase in the clock a staged write lands");

  a_last_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |=> count_last == count)
  else $error("skr_regs: frame-end copies differ from the counters when DONE is set");

  a_counts_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |=> count_inc_r == '0)
  else $error("skr_regs: a counter moved in the clock DONE is set");

  a_last_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_done |=> $stable(
      count_last
  ))
  else $error("skr_regs: frame-end copies changed without a frame end");

  a_no_start_with_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_start && o_abort))
  else $error("skr_regs: start and abort in one clock");
`endif

endmodule
