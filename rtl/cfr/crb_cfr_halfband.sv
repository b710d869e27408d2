module crb_cfr_halfband
  import crb_pkg::*;
  import crb_cfr_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_clear,
    input  crb_pair_t i_pair,
    output crb_iq_t   o_point[CFR_POINTS]
);

  localparam int HISTORY = 3;
  localparam int WINDOW = 2 * (HISTORY + 1);
  localparam int MIDS = LANES;
  localparam int PARTS = 2;
  localparam int ORIG_DEPTH = 5;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [CFR_MID_W-1:0] pair_sum_t;
  typedef logic signed [CFR_MID_ACC_W-1:0] acc_t;

  crb_pair_t history_r[HISTORY];
  sample_t   window   [  PARTS] [WINDOW];

  // sample history, cleared by a flush
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int h = 0; h < HISTORY; h++) begin
        history_r[h] <= '0;
      end
    end else begin
      history_r[0] <= i_pair;
      for (int h = 1; h < HISTORY; h++) begin
        history_r[h] <= history_r[h-1];
      end
    end
  end

  // window of samples 2t-2 to 2t+5 around beat t = history_r[1]
  always_comb begin
    for (int w = 0; w < WINDOW; w++) begin
      crb_iq_t value;
      if (w < 2) begin
        value = history_r[2][w];
      end else if (w < 4) begin
        value = history_r[1][w-2];
      end else if (w < 6) begin
        value = history_r[0][w-4];
      end else begin
        value = i_pair[w-6];
      end
      window[0][w] = value.i;
      window[1][w] = value.q;
    end
  end

  pair_sum_t sum_center_r[     PARTS] [MIDS];
  pair_sum_t sum_inner_r [     PARTS] [MIDS];
  pair_sum_t sum_outer_r [     PARTS] [MIDS];
  acc_t      term_144_r  [     PARTS] [MIDS];
  acc_t      term_6_r    [     PARTS] [MIDS];
  acc_t      term_24_r   [     PARTS] [MIDS];
  acc_t      term_3_r    [     PARTS] [MIDS];
  acc_t      term_round_r[     PARTS] [MIDS];
  acc_t      acc_150_r   [     PARTS] [MIDS];
  acc_t      acc_low_r   [     PARTS] [MIDS];
  acc_t      acc_24_r    [     PARTS] [MIDS];
  acc_t      acc_high_r  [     PARTS] [MIDS];
  acc_t      acc_rest_r  [     PARTS] [MIDS];
  sample_t   mid_r       [     PARTS] [MIDS];
  crb_pair_t orig_r      [ORIG_DEPTH];

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    for (genvar mid = 0; mid < MIDS; mid++) begin : g_mid
      acc_t total;

      // symmetric pair sums
      always_ff @(posedge i_clk) begin
        sum_center_r[part][mid] <= pair_sum_t'(window[part][2+mid])
                                 + pair_sum_t'(window[part][3+mid]);
        sum_inner_r[part][mid]  <= pair_sum_t'(window[part][1+mid])
                                 + pair_sum_t'(window[part][4+mid]);
        sum_outer_r[part][mid] <= pair_sum_t'(window[part][mid]) + pair_sum_t'(window[part][5+mid]);
      end

      // coefficients 150, -25 and 3 as shifted terms
      always_ff @(posedge i_clk) begin
        term_144_r[part][mid]   <= (acc_t'(sum_center_r[part][mid]) <<< 7)
                                 + (acc_t'(sum_center_r[part][mid]) <<< 4);
        term_6_r[part][mid]     <= (acc_t'(sum_center_r[part][mid]) <<< 2)
                                 + (acc_t'(sum_center_r[part][mid]) <<< 1);
        term_24_r[part][mid]    <= (acc_t'(sum_inner_r[part][mid]) <<< 4)
                                 + (acc_t'(sum_inner_r[part][mid]) <<< 3);
        term_3_r[part][mid]     <= (acc_t'(sum_outer_r[part][mid]) <<< 1)
                                 + acc_t'(sum_outer_r[part][mid]);
        term_round_r[part][mid] <= acc_t'(1 << (CFR_MID_SHIFT - 1))
                                 - acc_t'(sum_inner_r[part][mid]);
      end

      always_ff @(posedge i_clk) begin
        acc_150_r[part][mid] <= term_144_r[part][mid] + term_6_r[part][mid];
        acc_low_r[part][mid] <= term_3_r[part][mid] + term_round_r[part][mid];
        acc_24_r[part][mid]  <= term_24_r[part][mid];
      end

      always_ff @(posedge i_clk) begin
        acc_high_r[part][mid] <= acc_150_r[part][mid] - acc_24_r[part][mid];
        acc_rest_r[part][mid] <= acc_low_r[part][mid];
      end

      // final sum, rounded and saturated
      assign total = (acc_high_r[part][mid] + acc_rest_r[part][mid]) >>> CFR_MID_SHIFT;

      always_ff @(posedge i_clk) begin
        if (total > acc_t'(2 ** (SAMPLE_W - 1) - 1)) begin
          mid_r[part][mid] <= sample_t'(2 ** (SAMPLE_W - 1) - 1);
        end else if (total < -acc_t'(2 ** (SAMPLE_W - 1))) begin
          mid_r[part][mid] <= sample_t'(-(2 ** (SAMPLE_W - 1)));
        end else begin
          mid_r[part][mid] <= sample_t'(total);
        end
      end
    end
  end

  // original samples beside the midpoints
  always_ff @(posedge i_clk) begin
    orig_r[0] <= history_r[1];
    for (int d = 1; d < ORIG_DEPTH; d++) begin
      orig_r[d] <= orig_r[d-1];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_point[2*lane]     = orig_r[ORIG_DEPTH-1][lane];
      o_point[2*lane+1].i = mid_r[0][lane];
      o_point[2*lane+1].q = mid_r[1][lane];
    end
  end

endmodule
