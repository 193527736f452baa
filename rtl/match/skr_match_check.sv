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

  localparam int unsigned LATENCY = 6;  // the start clock to the code
  localparam int unsigned ALIGN_BITS = 4;  // 16-byte alignment
  localparam int unsigned END_W = AXI_ADDR_W + 1;
  localparam int unsigned SPAN_W = END_W + 1;  // signed, for the base less one stride
  localparam int unsigned LOW_W = 20;  // low half of a split add
  localparam int unsigned HIGH_W = SPAN_W - LOW_W;
  localparam int unsigned ADJUST_W = STRIDE_W + 1;
  localparam int unsigned PRODUCT_W = QUERY_COUNT_W + STRIDE_W;
  localparam int unsigned SLICE_W = 4;
  localparam int unsigned SLICES = STRIDE_W / SLICE_W;
  localparam int unsigned PARTIAL_W = QUERY_COUNT_W + SLICE_W;
  localparam int unsigned PAIR_SUM_W = PARTIAL_W + SLICE_W;
  localparam int unsigned PAIR_SHIFT = 2 * SLICE_W;
  localparam int unsigned MAP_SHIFT = $clog2(DESC_BYTES);
  localparam int unsigned RESULT_SHIFT = $clog2(RESULT_BYTES);
  localparam logic [END_W-1:0] ADDR_LIMIT = END_W'(1) << AXI_ADDR_W;

  typedef logic [END_W-1:0] end_t;
  typedef logic [SPAN_W-1:0] span_t;

  // A wide add is split at bit LOW_W over two stages. The first adds the low
  // halves and both sums of the high halves, with and without a carry in, and
  // the second picks the high sum by the low carry.
  typedef struct packed {
    logic [HIGH_W-1:0] high_carry;
    logic [HIGH_W-1:0] high;
    logic [LOW_W:0]    low;
  } split_t;

  function automatic split_t split_add(input span_t a, input span_t b);
    split_t sum;
    sum.low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
    sum.high = a[SPAN_W-1:LOW_W] + b[SPAN_W-1:LOW_W];
    sum.high_carry = HIGH_W'(({a[SPAN_W-1:LOW_W], 1'b1} + {b[SPAN_W-1:LOW_W], 1'b1}) >> 1);
    return sum;
  endfunction

  function automatic span_t split_join(input split_t sum);
    return {sum.low[LOW_W] ? sum.high_carry : sum.high, sum.low[LOW_W-1:0]};
  endfunction

  // A product by four stride bits as a tree of adds of shifted copies, which
  // synthesis builds with fast adders where it builds a multiply as a ripple.
  function automatic logic [PARTIAL_W-1:0] times_slice(input query_index_t value,
                                                       input logic [SLICE_W-1:0] slice);
    logic [SLICE_W-1:0][PARTIAL_W-1:0] row;
    for (int bit_index = 0; bit_index < SLICE_W; bit_index++) begin
      row[bit_index] = slice[bit_index] ? (PARTIAL_W'(value) << bit_index) : '0;
    end
    return (row[0] + row[1]) + (row[2] + row[3]);
  endfunction

  // Ranges are [start, end) and never empty here, so they share a byte exactly
  // when each starts before the other ends.
  function automatic logic overlaps(input addr_t start_a, input end_t end_a, input addr_t start_b,
                                    input end_t end_b);
    return (END_W'(start_a) < end_b) && (END_W'(start_b) < end_a);
  endfunction

  // Every stage below is a function of the snapshot alone, which holds still
  // until the next start, so no stage needs a valid bit of its own. The span
  // end is taken as (Q_BASE + 128 - Q_STRIDE) + Q x Q_STRIDE, so that the
  // products start from the staged copy in the clock of the start.

  // STAGE 0: SNAPSHOT, SPAN PARTIAL PRODUCTS AND BASE ADJUSTMENT
  job_t job_r;
  logic [SLICES-1:0][PARTIAL_W-1:0] partial_r;
  logic signed [ADJUST_W-1:0] base_adjust_r;  // 128 - Q_STRIDE
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r         <= '0;
      partial_r     <= '0;
      base_adjust_r <= '0;
    end else if (i_start) begin
      job_r <= i_job;
      for (int slice = 0; slice < SLICES; slice++) begin
        partial_r[slice] <=
            times_slice(i_job.query_count, i_job.query_stride[slice*SLICE_W+:SLICE_W]);
      end
      base_adjust_r <= ADJUST_W'(DESC_BYTES) - ADJUST_W'(i_job.query_stride);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY-2:0], i_start};
  end

  assign o_job = job_r;

  // STAGE 1: PAIR SUMS, FIRST HALVES OF THE SPAN BASE, MAP END AND RESULT END
  logic [SLICES/2-1:0][PAIR_SUM_W-1:0] pair_sum_r;
  split_t span_base_split_r;
  split_t map_end_split_r;
  split_t result_end_split_r;
  logic [CFG_RESULT_ALIGN:CFG_QUERY_COUNT] field_bad_r;  // codes 1 to 6

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_sum_r         <= '0;
      span_base_split_r  <= '0;
      map_end_split_r    <= '0;
      result_end_split_r <= '0;
      field_bad_r        <= '0;
    end else begin
      for (int pair = 0; pair < SLICES / 2; pair++) begin
        pair_sum_r[pair] <= PAIR_SUM_W'(partial_r[2*pair]) +
            (PAIR_SUM_W'(partial_r[2*pair+1]) << SLICE_W);
      end
      span_base_split_r <= split_add(SPAN_W'(job_r.query_base), SPAN_W'(base_adjust_r));
      map_end_split_r <= split_add(SPAN_W'(job_r.map_base), SPAN_W'(job_r.map_count) << MAP_SHIFT);
      result_end_split_r <= split_add(
          SPAN_W'(job_r.result_base), SPAN_W'(job_r.query_count) << RESULT_SHIFT
      );
      field_bad_r[CFG_QUERY_COUNT] <= (job_r.query_count == '0);
      field_bad_r[CFG_MAP_COUNT] <= (job_r.map_count < MAP_COUNT_W'(MIN_MAP_COUNT));
      field_bad_r[CFG_QUERY_ALIGN] <= (job_r.query_base[ALIGN_BITS-1:0] != '0);
      field_bad_r[CFG_STRIDE] <= (job_r.query_stride[ALIGN_BITS-1:0] != '0) ||
          (job_r.query_stride < STRIDE_W'(MIN_STRIDE));
      field_bad_r[CFG_MAP_ALIGN] <= (job_r.map_base[ALIGN_BITS-1:0] != '0);
      field_bad_r[CFG_RESULT_ALIGN] <= (job_r.result_base[ALIGN_BITS-1:0] != '0);
    end
  end

  // STAGE 2: SPAN PRODUCT, SPAN BASE, MAP END AND RESULT END
  // The low byte of the product is that of the first pair sum.
  logic [PRODUCT_W-1:0] span_product_r;
  span_t span_base_r;
  end_t map_end_r;
  end_t result_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_product_r <= '0;
      span_base_r    <= '0;
      map_end_r      <= '0;
      result_end_r   <= '0;
    end else begin
      span_product_r <= {
        (PRODUCT_W - PAIR_SHIFT)'(pair_sum_r[0][PAIR_SUM_W-1:PAIR_SHIFT]) +
            (PRODUCT_W - PAIR_SHIFT)'(pair_sum_r[1]),
        pair_sum_r[0][PAIR_SHIFT-1:0]
      };
      span_base_r <= split_join(span_base_split_r);
      map_end_r <= END_W'(split_join(map_end_split_r));
      result_end_r <= END_W'(split_join(result_end_split_r));
    end
  end

  // STAGES 3 AND 4: QUERY SPAN END, MAP AND RESULT RANGES
  // With Q >= 1 the product covers the stride taken off the base, so the end
  // is never negative. Q = 0 fails code 1 first.
  split_t query_end_split_r;
  end_t   query_end_r;
  logic   map_range_bad_r;
  logic   result_range_bad_r;
  logic   result_map_bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_end_split_r  <= '0;
      query_end_r        <= '0;
      map_range_bad_r    <= 1'b0;
      result_range_bad_r <= 1'b0;
      result_map_bad_r   <= 1'b0;
    end else begin
      query_end_split_r <= split_add(span_base_r, SPAN_W'(span_product_r));
      query_end_r <= END_W'(split_join(query_end_split_r));
      map_range_bad_r <= (map_end_r > ADDR_LIMIT);
      result_range_bad_r <= (result_end_r > ADDR_LIMIT);
      result_map_bad_r <= overlaps(job_r.result_base, result_end_r, job_r.map_base, map_end_r);
    end
  end

  // STAGE 5: QUERY RANGE AND OVERLAP, FIRST FAILING CODE
  logic query_range_bad;
  logic result_queries_bad;
  cfg_code_e code_nxt;
  cfg_code_e code_r;

  assign query_range_bad = (query_end_r > ADDR_LIMIT);
  assign result_queries_bad = overlaps(
      job_r.result_base, result_end_r, job_r.query_base, query_end_r
  );

  always_comb begin
    if (field_bad_r[CFG_QUERY_COUNT]) code_nxt = CFG_QUERY_COUNT;
    else if (field_bad_r[CFG_MAP_COUNT]) code_nxt = CFG_MAP_COUNT;
    else if (field_bad_r[CFG_QUERY_ALIGN]) code_nxt = CFG_QUERY_ALIGN;
    else if (field_bad_r[CFG_STRIDE]) code_nxt = CFG_STRIDE;
    else if (field_bad_r[CFG_MAP_ALIGN]) code_nxt = CFG_MAP_ALIGN;
    else if (field_bad_r[CFG_RESULT_ALIGN]) code_nxt = CFG_RESULT_ALIGN;
    else if (query_range_bad) code_nxt = CFG_QUERY_RANGE;
    else if (map_range_bad_r) code_nxt = CFG_MAP_RANGE;
    else if (result_range_bad_r) code_nxt = CFG_RESULT_RANGE;
    else if (result_queries_bad) code_nxt = CFG_RESULT_QUERIES;
    else if (result_map_bad_r) code_nxt = CFG_RESULT_MAP;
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
    assert (LATENCY + 1 <= CHECK_CLOCKS_MAX)
    else $error("skr_match_check: decision later than the specification's limit");
    assert (SLICES == 4 && SLICE_W == 4)
    else $error("skr_match_check: the product tree assumes four slices of four bits");
  end

  a_one_start_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> valid_r == '0)
  else $error("skr_match_check: start while a check is under way");

  a_snapshot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_start |=> $stable(job_r))
  else $error("skr_match_check: checked copy changed without a start");

  a_span_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && (job_r.query_count != '0) |-> query_end_r == END_W'(job_r.query_base) +
      END_W'(DESC_BYTES) + END_W'(job_r.query_count - 1'b1) * END_W'(job_r.query_stride))
  else $error("skr_match_check: wrong query span end");
`endif

endmodule
