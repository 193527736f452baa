// Start checks of a matcher job, pipelined, lowest failing code first.
module skr_match_check
  import skr_match_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_start,  // takes the staged copy
    input  job_t      i_job,
    output logic      o_done,   // LATENCY clocks after the start
    output cfg_code_e o_code,
    output job_t      o_job     // the copy that was checked
);

  localparam int unsigned LATENCY = 5;
  localparam int unsigned ALIGN_BITS = 4;  // 16-byte alignment
  localparam int unsigned END_W = AXI_ADDR_W + 1;
  localparam int unsigned PRODUCT_W = QUERY_COUNT_W + STRIDE_W;
  localparam int unsigned STRIDE_HALF_W = STRIDE_W / 2;
  localparam int unsigned PARTIAL_W = QUERY_COUNT_W + STRIDE_HALF_W;
  localparam int unsigned MAP_SHIFT = $clog2(DESC_BYTES);
  localparam int unsigned RESULT_SHIFT = $clog2(RESULT_BYTES);
  localparam logic [END_W-1:0] ADDR_LIMIT = END_W'(1) << AXI_ADDR_W;

  typedef logic [END_W-1:0] end_t;

  // Ranges are [start, end) and never empty here, so they share a byte exactly
  // when each starts before the other ends.
  function automatic logic overlaps(input addr_t start_a, input end_t end_a, input addr_t start_b,
                                    input end_t end_b);
    return (END_W'(start_a) < end_b) && (END_W'(start_b) < end_a);
  endfunction

  // STAGE 0: SNAPSHOT
  job_t job_r;
  query_index_t query_last_r;
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r        <= '0;
      query_last_r <= '0;
    end else if (i_start) begin
      job_r        <= i_job;
      query_last_r <= i_job.query_count - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-2:0], i_start};
  end

  assign o_job = job_r;

  // STAGE 1: SPAN PARTIAL PRODUCTS, MAP AND RESULT ENDS, FIELD CHECKS
  // The 16 x 16 span multiply is split by stride byte over two stages.
  logic [PARTIAL_W-1:0] partial_low_r;
  logic [PARTIAL_W-1:0] partial_high_r;
  end_t query_base_end_r;  // query base plus one descriptor
  end_t map_end_r;
  end_t result_end_r;
  logic [CFG_RESULT_ALIGN:CFG_QUERY_COUNT] field_bad_r;  // codes 1 to 6

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      partial_low_r    <= '0;
      partial_high_r   <= '0;
      query_base_end_r <= '0;
      map_end_r        <= '0;
      result_end_r     <= '0;
      field_bad_r      <= '0;
    end else begin
      partial_low_r <= PARTIAL_W'(query_last_r) * PARTIAL_W'(job_r.query_stride[STRIDE_HALF_W-1:0]);
      partial_high_r <= PARTIAL_W'(query_last_r) *
          PARTIAL_W'(job_r.query_stride[STRIDE_W-1:STRIDE_HALF_W]);
      query_base_end_r <= END_W'(job_r.query_base) + END_W'(DESC_BYTES);
      map_end_r <= END_W'(job_r.map_base) + (END_W'(job_r.map_count) << MAP_SHIFT);
      result_end_r <= END_W'(job_r.result_base) + (END_W'(job_r.query_count) << RESULT_SHIFT);
      field_bad_r[CFG_QUERY_COUNT] <= (job_r.query_count == '0);
      field_bad_r[CFG_MAP_COUNT] <= (job_r.map_count < MAP_COUNT_W'(MIN_MAP_COUNT));
      field_bad_r[CFG_QUERY_ALIGN] <= (job_r.query_base[ALIGN_BITS-1:0] != '0);
      field_bad_r[CFG_STRIDE] <= (job_r.query_stride[ALIGN_BITS-1:0] != '0) ||
          (job_r.query_stride < STRIDE_W'(MIN_STRIDE));
      field_bad_r[CFG_MAP_ALIGN] <= (job_r.map_base[ALIGN_BITS-1:0] != '0);
      field_bad_r[CFG_RESULT_ALIGN] <= (job_r.result_base[ALIGN_BITS-1:0] != '0);
    end
  end

  // STAGE 2: SPAN PRODUCT, MAP AND RESULT RANGES
  logic [PRODUCT_W-1:0] span_product_r;
  end_t query_base_end_2_r;
  end_t result_end_2_r;
  logic map_range_bad_r;
  logic result_range_bad_r;
  logic result_map_bad_r;
  logic [CFG_RESULT_ALIGN:CFG_QUERY_COUNT] field_bad_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_product_r     <= '0;
      query_base_end_2_r <= '0;
      result_end_2_r     <= '0;
      map_range_bad_r    <= 1'b0;
      result_range_bad_r <= 1'b0;
      result_map_bad_r   <= 1'b0;
      field_bad_2_r      <= '0;
    end else begin
      span_product_r <= PRODUCT_W'(partial_low_r) + (PRODUCT_W'(partial_high_r) << STRIDE_HALF_W);
      query_base_end_2_r <= query_base_end_r;
      result_end_2_r <= result_end_r;
      map_range_bad_r <= (map_end_r > ADDR_LIMIT);
      result_range_bad_r <= (result_end_r > ADDR_LIMIT);
      result_map_bad_r <= overlaps(job_r.result_base, result_end_r, job_r.map_base, map_end_r);
      field_bad_2_r <= field_bad_r;
    end
  end

  // STAGE 3: QUERY SPAN END
  end_t query_end_r;
  end_t result_end_3_r;
  logic map_range_bad_3_r;
  logic result_range_bad_3_r;
  logic result_map_bad_3_r;
  logic [CFG_RESULT_ALIGN:CFG_QUERY_COUNT] field_bad_3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_end_r          <= '0;
      result_end_3_r       <= '0;
      map_range_bad_3_r    <= 1'b0;
      result_range_bad_3_r <= 1'b0;
      result_map_bad_3_r   <= 1'b0;
      field_bad_3_r        <= '0;
    end else begin
      query_end_r          <= query_base_end_2_r + END_W'(span_product_r);
      result_end_3_r       <= result_end_2_r;
      map_range_bad_3_r    <= map_range_bad_r;
      result_range_bad_3_r <= result_range_bad_r;
      result_map_bad_3_r   <= result_map_bad_r;
      field_bad_3_r        <= field_bad_2_r;
    end
  end

  // STAGE 4: QUERY RANGE AND OVERLAP, FIRST FAILING CODE
  logic query_range_bad;
  logic result_queries_bad;
  cfg_code_e code_nxt;
  cfg_code_e code_r;

  assign query_range_bad = (query_end_r > ADDR_LIMIT);
  assign result_queries_bad = overlaps(
      job_r.result_base, result_end_3_r, job_r.query_base, query_end_r
  );

  always_comb begin
    if (field_bad_3_r[CFG_QUERY_COUNT]) code_nxt = CFG_QUERY_COUNT;
    else if (field_bad_3_r[CFG_MAP_COUNT]) code_nxt = CFG_MAP_COUNT;
    else if (field_bad_3_r[CFG_QUERY_ALIGN]) code_nxt = CFG_QUERY_ALIGN;
    else if (field_bad_3_r[CFG_STRIDE]) code_nxt = CFG_STRIDE;
    else if (field_bad_3_r[CFG_MAP_ALIGN]) code_nxt = CFG_MAP_ALIGN;
    else if (field_bad_3_r[CFG_RESULT_ALIGN]) code_nxt = CFG_RESULT_ALIGN;
    else if (query_range_bad) code_nxt = CFG_QUERY_RANGE;
    else if (map_range_bad_3_r) code_nxt = CFG_MAP_RANGE;
    else if (result_range_bad_3_r) code_nxt = CFG_RESULT_RANGE;
    else if (result_queries_bad) code_nxt = CFG_RESULT_QUERIES;
    else if (result_map_bad_3_r) code_nxt = CFG_RESULT_MAP;
    else code_nxt = CFG_OK;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) code_r <= CFG_OK;
    else code_r <= code_nxt;
  end

  assign o_code = code_r;
  assign o_done = valid_r[LATENCY-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LATENCY + 2 <= CHECK_CLOCKS_MAX)
    else $error("skr_match_check: decision later than the specification's limit");
  end

  a_one_start_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> valid_r == '0)
  else $error("skr_match_check: start while a check is under way");

  a_snapshot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_start |=> $stable(job_r))
  else $error("skr_match_check: checked copy changed without a start");
`endif

endmodule
