module crb_duc_mixer
  import crb_pkg::*;
  import crb_duc_pkg::*;
(
    input  logic              i_clk,
    input  crb_pair_t         i_pair,
    input  crb_duc_osc_pair_t i_osc,
    output crb_duc_mix_pair_t o_mix
);

  logic signed       [PRODUCT_W-1:0] i_cos_r[LANES];
  logic signed       [PRODUCT_W-1:0] q_sin_r[LANES];
  logic signed       [PRODUCT_W-1:0] i_sin_r[LANES];
  logic signed       [PRODUCT_W-1:0] q_cos_r[LANES];
  crb_duc_mix_pair_t                 mix_r;

  // multiply
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      i_cos_r[l] <= i_pair[l].i * i_osc[l].cos;
      q_sin_r[l] <= i_pair[l].q * i_osc[l].sin;
      i_sin_r[l] <= i_pair[l].i * i_osc[l].sin;
      q_cos_r[l] <= i_pair[l].q * i_osc[l].cos;
    end
  end

  // rotate, kept exact for the combiner
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      mix_r[l].i <= MIX_W'(i_cos_r[l]) - MIX_W'(q_sin_r[l]);
      mix_r[l].q <= MIX_W'(i_sin_r[l]) + MIX_W'(q_cos_r[l]);
    end
  end

  assign o_mix = mix_r;

endmodule
