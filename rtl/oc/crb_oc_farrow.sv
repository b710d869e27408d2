module crb_oc_farrow
  import crb_pkg::*;
  import crb_oc_pkg::*;
(
    input  logic                        i_clk,
    input  crb_iq_t                     i_tap   [FARROW_TAPS_USED],
    input  logic signed [OC_COEF_W-1:0] i_coef  [FARROW_TAPS_USED],
    output crb_iq_t                     o_sample,
    output logic                        o_sat
);

  localparam int PAIRS = FARROW_TAPS_USED / 2;

  typedef logic signed [PRODUCT_W-1:0] product_t;

  product_t  product_i_r[FARROW_TAPS_USED];
  product_t  product_q_r[FARROW_TAPS_USED];
  crb_wide_t pair_i_r   [           PAIRS];
  crb_wide_t pair_q_r   [           PAIRS];
  crb_iq_t   sample_nxt;
  logic      sat_nxt;
  crb_iq_t   sample_r;
  logic      sat_r;

  // tap products
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < FARROW_TAPS_USED; j++) begin
      product_i_r[j] <= i_tap[j].i * i_coef[j];
      product_q_r[j] <= i_tap[j].q * i_coef[j];
    end
  end

  // pair sums
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      pair_i_r[p] <= WIDE_W'(product_i_r[2*p]) + WIDE_W'(product_i_r[2*p+1]);
      pair_q_r[p] <= WIDE_W'(product_q_r[2*p]) + WIDE_W'(product_q_r[2*p+1]);
    end
  end

  // total, round and saturate
  always_comb begin
    logic sat_i;
    logic sat_q;
    sample_nxt.i = round_saturate(pair_i_r[0] + pair_i_r[1], COEF_FRAC_W, sat_i);
    sample_nxt.q = round_saturate(pair_q_r[0] + pair_q_r[1], COEF_FRAC_W, sat_q);
    sat_nxt = sat_i || sat_q;
  end

  always_ff @(posedge i_clk) begin
    sample_r <= sample_nxt;
    sat_r <= sat_nxt;
  end

  assign o_sample = sample_r;
  assign o_sat = sat_r;

endmodule
