module crb_band_rail
  import crb_pkg::*;
  import crb_band_coef_pkg::*;
  import crb_band_pkg::*;
(
    input  logic           i_clk,
    input  crb_real_t      i_center_combine,
    input  crb_real_t      i_center_split,
    input  crb_real_t      i_plus          [BAND_PAIRS],
    input  crb_real_t      i_minus         [BAND_PAIRS],
    input  logic           i_out_valid,
    output crb_real_t      o_center,
    output crb_band_real_t o_band_a,
    output crb_band_real_t o_band_b
);

  localparam int LEAF_SLOTS = BAND_GROUPS * BAND_GROUP;

  typedef logic signed [BAND_DIFF_W-1:0] diff_t;
  typedef logic signed [BAND_PRODUCT_W-1:0] product_t;
  typedef logic signed [BAND_SUM_W-1:0] sum_t;

  localparam sum_t ROUND_HALF = sum_t'(2 ** (BAND_ROUND_SHIFT - 1));

  diff_t          diff_r       [ BAND_PAIRS];
  product_t       product_r    [ BAND_PAIRS];
  sum_t           leaf         [ LEAF_SLOTS];
  crb_csa_rows_t  group_rows   [BAND_GROUPS];
  sum_t           group_r      [BAND_GROUPS];
  crb_csa_rows_t  total_rows;
  sum_t           total_r;
  sum_t           combined;
  crb_band_real_t band_b_r;
  crb_real_t      center_out_r;
  crb_band_real_t band_a_out_r;
  crb_band_real_t band_b_out_r;

  if ((BAND_GROUPS < 2) || (BAND_GROUPS > BAND_GROUP)) begin : g_tree_check
    $error("crb_band_rail: the second tree stage sums 2 to %0d groups", BAND_GROUP);
  end

  // pre-add of each coefficient pair
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < BAND_PAIRS; m++) begin
      diff_r[m] <= diff_t'(i_plus[m]) - diff_t'(i_minus[m]);
    end
  end

  // multiply
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < BAND_PAIRS; m++) begin
      product_r[m] <= diff_r[m] * BAND_COEF[m];
    end
  end

  // products, rounding term and zero padding
  always_comb begin
    for (int s = 0; s < LEAF_SLOTS; s++) begin
      if (s < BAND_PAIRS) begin
        leaf[s] = sum_t'(product_r[s]);
      end else begin
        leaf[s] = (s == BAND_PAIRS) ? ROUND_HALF : '0;
      end
    end
  end

  // each group compressed to two rows, then one carry-propagate add
  always_comb begin
    for (int g = 0; g < BAND_GROUPS; g++) begin
      group_rows[g].sum   = crb_csa_row_t'(leaf[BAND_GROUP*g]);
      group_rows[g].carry = crb_csa_row_t'(leaf[BAND_GROUP*g+1]);
      for (int k = 2; k < BAND_GROUP; k++) begin
        group_rows[g] = csa_compress(group_rows[g].sum, group_rows[g].carry,
                                     crb_csa_row_t'(leaf[BAND_GROUP*g+k]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < BAND_GROUPS; g++) begin
      group_r[g] <= sum_t'(group_rows[g].sum) + sum_t'(group_rows[g].carry);
    end
  end

  // group sums compressed the same way
  always_comb begin
    total_rows.sum   = crb_csa_row_t'(group_r[0]);
    total_rows.carry = crb_csa_row_t'(group_r[1]);
    for (int g = 2; g < BAND_GROUPS; g++) begin
      total_rows = csa_compress(total_rows.sum, total_rows.carry, crb_csa_row_t'(group_r[g]));
    end
  end

  always_ff @(posedge i_clk) begin
    total_r <= sum_t'(total_rows.sum) + sum_t'(total_rows.carry);
  end

  // positive half, rounded half up
  assign combined = (sum_t'(i_center_combine) <<< BAND_CENTER_SHIFT) + total_r;

  always_ff @(posedge i_clk) begin
    band_b_r <= crb_band_real_t'(combined >>> BAND_ROUND_SHIFT);
  end

  // negative half as the remainder, zero outside valid beats
  always_ff @(posedge i_clk) begin
    if (i_out_valid) begin
      center_out_r <= i_center_split;
      band_a_out_r <= crb_band_real_t'(i_center_split) - band_b_r;
      band_b_out_r <= band_b_r;
    end else begin
      center_out_r <= '0;
      band_a_out_r <= '0;
      band_b_out_r <= '0;
    end
  end

  assign o_center = center_out_r;
  assign o_band_a = band_a_out_r;
  assign o_band_b = band_b_out_r;

endmodule
