module crb_duc_combiner
  import crb_pkg::*;
  import crb_duc_pkg::*;
#(
    parameter int NUM_CARRIERS = 4
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  crb_duc_mix_pair_t i_mix  [NUM_CARRIERS],
    input  logic              i_valid,
    output crb_pair_t         o_pair,
    output crb_event_t        o_sat
);

  localparam int ROUNDED_W = COMB_W - ROUND_SHIFT;
  localparam logic signed [COMB_W-1:0] ROUND_HALF = COMB_W'(2 ** (ROUND_SHIFT - 1));

  logic signed [COMB_W-1:0] leaf_i   [COMB_INPUTS] [LANES];
  logic signed [COMB_W-1:0] leaf_q   [COMB_INPUTS] [LANES];
  logic signed [COMB_W-1:0] sum_i_r  [      LANES];
  logic signed [COMB_W-1:0] sum_q_r  [      LANES];
  crb_pair_t                pair_nxt;
  logic        [ LANES-1:0] sat_nxt;
  crb_pair_t                pair_r;
  crb_event_t               sat_r;

  function automatic logic signed [SAT_IN_W-1:0] comb_round(logic signed [COMB_W-1:0] value);
    logic signed [COMB_W-1:0] rounded;
    logic signed [ROUNDED_W-1:0] shifted;
    rounded = value + ROUND_HALF;
    shifted = ROUNDED_W'(rounded >>> ROUND_SHIFT);
    return SAT_IN_W'(shifted);
  endfunction

  // leaves, missing carriers are zero
  for (genvar k = 0; k < COMB_INPUTS; k++) begin : g_leaf
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      if (k < NUM_CARRIERS) begin : g_used
        assign leaf_i[k][l] = COMB_W'(i_mix[k][l].i);
        assign leaf_q[k][l] = COMB_W'(i_mix[k][l].q);
      end else begin : g_zero
        assign leaf_i[k][l] = '0;
        assign leaf_q[k][l] = '0;
      end
    end
  end

  // two levels
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      sum_i_r[l] <= (leaf_i[0][l] + leaf_i[1][l]) + (leaf_i[2][l] + leaf_i[3][l]);
      sum_q_r[l] <= (leaf_q[0][l] + leaf_q[1][l]) + (leaf_q[2][l] + leaf_q[3][l]);
    end
  end

  // round, saturate and count, zero outside valid pairs
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic sat_i;
      logic sat_q;
      pair_nxt[l].i = saturate_sample(comb_round(sum_i_r[l]), sat_i);
      pair_nxt[l].q = saturate_sample(comb_round(sum_q_r[l]), sat_q);
      sat_nxt[l]    = sat_i || sat_q;
    end
  end

  // the output register is reset so that the first pair after reset is zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r <= '0;
      sat_r  <= '0;
    end else if (i_valid) begin
      pair_r <= pair_nxt;
      sat_r  <= crb_event_t'(sat_nxt[0]) + crb_event_t'(sat_nxt[1]);
    end else begin
      pair_r <= '0;
      sat_r  <= '0;
    end
  end

  assign o_pair = pair_r;
  assign o_sat  = sat_r;

`ifndef SYNTHESIS
  a_zero_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_valid |=> (o_pair == '0) && (o_sat == '0))
  else $error("crb_duc_combiner: output not zero outside valid pairs");

  a_sat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat <= crb_event_t'(LANES))
  else $error("crb_duc_combiner: saturation count above %0d", LANES);
`endif

endmodule
