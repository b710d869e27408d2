module crb_oc_correct
  import crb_pkg::*;
  import crb_oc_pkg::*;
(
    input logic    i_clk,
    input crb_iq_t i_sample,
    input logic    i_sat,

    // settings
    input logic signed [OC_COEF_W-1:0] i_gain,
    input logic signed [OC_COEF_W-1:0] i_iq_ii,
    input logic signed [OC_COEF_W-1:0] i_iq_iq,
    input logic signed [OC_COEF_W-1:0] i_iq_qi,
    input logic signed [OC_COEF_W-1:0] i_iq_qq,
    input crb_real_t                   i_dc_i,
    input crb_real_t                   i_dc_q,

    output crb_iq_t o_sample,
    output logic    o_sat
);

  typedef logic signed [PRODUCT_W-1:0] product_t;

  product_t gain_i_r;
  product_t gain_q_r;
  crb_iq_t  scaled_nxt;
  logic     scaled_sat;
  crb_iq_t  scaled_r;
  product_t ii_r;
  product_t iq_r;
  product_t qi_r;
  product_t qq_r;
  crb_iq_t  balanced_nxt;
  logic     balanced_sat;
  crb_iq_t  balanced_r;
  crb_iq_t  sample_nxt;
  logic     sample_sat;
  crb_iq_t  sample_r;
  logic     sat_r        [CORRECT_LATENCY];

  // gain
  always_ff @(posedge i_clk) begin
    gain_i_r <= i_sample.i * i_gain;
    gain_q_r <= i_sample.q * i_gain;
    sat_r[0] <= i_sat;
  end

  always_comb begin
    logic sat_i;
    logic sat_q;
    scaled_nxt.i = round_saturate(WIDE_W'(gain_i_r), COEF_FRAC_W, sat_i);
    scaled_nxt.q = round_saturate(WIDE_W'(gain_q_r), COEF_FRAC_W, sat_q);
    scaled_sat   = sat_i || sat_q;
  end

  always_ff @(posedge i_clk) begin
    scaled_r <= scaled_nxt;
    sat_r[1] <= sat_r[0] || scaled_sat;
  end

  // iq imbalance matrix
  always_ff @(posedge i_clk) begin
    ii_r <= i_iq_ii * scaled_r.i;
    iq_r <= i_iq_iq * scaled_r.q;
    qi_r <= i_iq_qi * scaled_r.i;
    qq_r <= i_iq_qq * scaled_r.q;
    sat_r[2] <= sat_r[1];
  end

  always_comb begin
    logic sat_i;
    logic sat_q;
    balanced_nxt.i = round_saturate(WIDE_W'(ii_r) + WIDE_W'(iq_r), COEF_FRAC_W, sat_i);
    balanced_nxt.q = round_saturate(WIDE_W'(qi_r) + WIDE_W'(qq_r), COEF_FRAC_W, sat_q);
    balanced_sat   = sat_i || sat_q;
  end

  always_ff @(posedge i_clk) begin
    balanced_r <= balanced_nxt;
    sat_r[3]   <= sat_r[2] || balanced_sat;
  end

  // dc offset
  always_comb begin
    logic sat_i;
    logic sat_q;
    sample_nxt.i = saturate(WIDE_W'(balanced_r.i) + WIDE_W'(i_dc_i), sat_i);
    sample_nxt.q = saturate(WIDE_W'(balanced_r.q) + WIDE_W'(i_dc_q), sat_q);
    sample_sat   = sat_i || sat_q;
  end

  always_ff @(posedge i_clk) begin
    sample_r <= sample_nxt;
    sat_r[4] <= sat_r[3] || sample_sat;
  end

  assign o_sample = sample_r;
  assign o_sat = sat_r[CORRECT_LATENCY-1];

endmodule
