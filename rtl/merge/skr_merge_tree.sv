// Min tree over the segment heads, two comparator levels a clock.
module skr_merge_tree
  import skr_pkg::*;
  import skr_merge_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  merge_key_t [MAX_SEGMENTS-1:0] i_heads,
    input  logic                          i_fresh,    // the heads hold every pick
    input  logic                          i_flush,    // results in flight are stale
    output logic                          o_ok,       // the result below comes from fresh heads
    output logic                          o_valid,
    output segment_t                      o_segment,
    output dim_t                          o_row
);

  localparam int unsigned GROUP = 4;  // two levels of pairs
  localparam int unsigned STAGE1_NODES = MAX_SEGMENTS / GROUP;  // 16
  localparam int unsigned STAGE2_NODES = STAGE1_NODES / GROUP;  // 4
  localparam int unsigned STAGES = 3;

  typedef struct packed {
    merge_key_t key;
    segment_t   segment;
  } node_t;

  // An empty head loses to every full one. Between full heads the lower row wins and
  // then the left one, which holds the lower segment. The rows of empty heads are
  // never compared, since they may be unknown.
  function automatic node_t better(input node_t left, input node_t right);
    logic left_wins;
    left_wins = left.key.empty ? right.key.empty : (right.key.empty || left.key.row <= right.key.row);
    return left_wins ? left : right;
  endfunction

  function automatic node_t best_of_four(input node_t n0, input node_t n1, input node_t n2,
                                         input node_t n3);
    return better(better(n0, n1), better(n2, n3));
  endfunction

  // LEAVES
  node_t leaf[MAX_SEGMENTS];

  for (genvar seg = 0; seg < MAX_SEGMENTS; seg++) begin : g_leaf
    assign leaf[seg] = '{key: i_heads[seg], segment: segment_t'(seg)};
  end

  // STAGES
  node_t stage1_r [STAGE1_NODES];
  node_t stage2_r [STAGE2_NODES];
  node_t winner_r;

  always_ff @(posedge i_clk) begin
    for (int node = 0; node < STAGE1_NODES; node++) begin
      stage1_r[node] <= best_of_four(leaf[GROUP*node], leaf[GROUP*node+1], leaf[GROUP*node+2],
                                     leaf[GROUP*node+3]);
    end
    for (int node = 0; node < STAGE2_NODES; node++) begin
      stage2_r[node] <= best_of_four(
          stage1_r[GROUP*node],
          stage1_r[GROUP*node+1],
          stage1_r[GROUP*node+2],
          stage1_r[GROUP*node+3]
      );
    end
    winner_r <= best_of_four(stage2_r[0], stage2_r[1], stage2_r[2], stage2_r[3]);
  end

  // TOKENS
  // A token follows the heads through the stages, so the result counts only once
  // every stage has seen the heads after the last pick.
  logic [STAGES-1:0] token_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) token_r <= '0;
    else token_r <= {token_r[STAGES-2:0], i_fresh};
  end

  assign o_ok      = token_r[STAGES-1];
  assign o_valid   = !winner_r.key.empty;
  assign o_segment = winner_r.segment;
  assign o_row     = winner_r.key.row;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (MAX_SEGMENTS == GROUP * GROUP * GROUP)
    else $error("skr_merge_tree: the stages are sized for 64 segments");
  end
`endif

endmodule
