module crb_dpd_sum
  import crb_pkg::*;
  import crb_dpd_pkg::*;
#(
    parameter int NUM_BRANCHES = 12
) (
    input  logic          i_clk,
    input  crb_dpd_term_t i_term  [NUM_BRANCHES],
    output crb_iq_t       o_sample,
    output logic          o_sat
);

  localparam int ROUND_SHIFT = LUT_FRAC_W;
  localparam int ROUNDED_W = SUM_W - ROUND_SHIFT;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(2 ** (ROUND_SHIFT - 1));
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MAX = ROUNDED_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MIN = -SAMPLE_MAX - ROUNDED_W'(1);

  crb_dpd_sum_t leaf  [TREE_LEAVES];
  crb_dpd_sum_t root;
  logic         sat_i;
  logic         sat_q;

  function automatic crb_real_t round_saturate(logic signed [SUM_W-1:0] value, output logic sat);
    logic signed [SUM_W-1:0] rounded;
    logic signed [ROUNDED_W-1:0] shifted;
    logic above;
    logic below;
    rounded = value + ROUND_HALF;
    shifted = ROUNDED_W'(rounded >>> ROUND_SHIFT);
    above = shifted > SAMPLE_MAX;
    below = shifted < SAMPLE_MIN;
    sat = above || below;
    if (above) begin
      return crb_real_t'(SAMPLE_MAX);
    end
    if (below) begin
      return crb_real_t'(SAMPLE_MIN);
    end
    return crb_real_t'(shifted);
  endfunction

  // leaves, missing branches are zero
  for (genvar b = 0; b < TREE_LEAVES; b++) begin : g_leaf
    if (b < NUM_BRANCHES) begin : g_used
      assign leaf[b].i = SUM_W'(i_term[b].i);
      assign leaf[b].q = SUM_W'(i_term[b].q);
    end else begin : g_zero
      assign leaf[b] = '0;
    end
  end

  // one level per clock
  for (genvar v = 0; v < TREE_LEVELS; v++) begin : g_level
    localparam int NODES = TREE_LEAVES >> (v + 1);

    crb_dpd_sum_t node_r[NODES];

    for (genvar n = 0; n < NODES; n++) begin : g_node
      crb_dpd_sum_t left;
      crb_dpd_sum_t right;

      if (v == 0) begin : g_from_leaf
        assign left  = leaf[2*n];
        assign right = leaf[2*n+1];
      end else begin : g_from_level
        assign left  = g_level[v-1].node_r[2*n];
        assign right = g_level[v-1].node_r[2*n+1];
      end

      always_ff @(posedge i_clk) begin
        node_r[n].i <= left.i + right.i;
        node_r[n].q <= left.q + right.q;
      end
    end
  end

  assign root = g_level[TREE_LEVELS-1].node_r[0];

  // round and saturate
  always_comb begin
    o_sample.i = round_saturate(root.i, sat_i);
    o_sample.q = round_saturate(root.q, sat_q);
  end

  assign o_sat = sat_i || sat_q;

endmodule
