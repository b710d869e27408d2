module crb_oc_delay
  import crb_pkg::*;
  import crb_oc_pkg::*;
  import crb_oc_table_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  crb_pair_t                       i_pair,
    input  logic      [ OC_INT_DELAY_W-1:0] i_int_delay,
    input  logic      [OC_FRAC_DELAY_W-1:0] i_frac_delay,
    output crb_pair_t                       o_pair,
    output logic                            o_sat       [LANES]
);

  localparam int LINE_POS_W = $clog2(LINE_BEATS * LANES);

  crb_pair_t                   line_r[  1:LINE_BEATS-1];
  crb_iq_t                     line  [LINE_BEATS*LANES];
  crb_iq_t                     tap_r [           LANES] [FARROW_TAPS_USED];
  logic signed [OC_COEF_W-1:0] coef_r[FARROW_TAPS_USED];

  // older beats, cleared by a chain reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int k = 1; k < LINE_BEATS; k++) begin
        line_r[k] <= '0;
      end
    end else begin
      line_r[1] <= i_pair;
      for (int k = 2; k < LINE_BEATS; k++) begin
        line_r[k] <= line_r[k-1];
      end
    end
  end

  // line position 0 is the newest sample
  for (genvar l = 0; l < LANES; l++) begin : g_line
    assign line[LANES-1-l] = i_pair[l];
    for (genvar k = 1; k < LINE_BEATS; k++) begin : g_beat
      assign line[LANES*k+LANES-1-l] = line_r[k][l];
    end
  end

  // taps and weights
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < FARROW_TAPS_USED; j++) begin
        tap_r[l][j] <= line[LINE_POS_W'(LANES-1-l+j)+LINE_POS_W'(i_int_delay)];
      end
    end
    for (int j = 0; j < FARROW_TAPS_USED; j++) begin
      coef_r[j] <= FARROW_COEF[i_frac_delay][j];
    end
  end

  // interpolators
  for (genvar l = 0; l < LANES; l++) begin : g_farrow
    crb_oc_farrow u_farrow (
        .i_clk   (i_clk),
        .i_tap   (tap_r[l]),
        .i_coef  (coef_r),
        .o_sample(o_pair[l]),
        .o_sat   (o_sat[l])
    );
  end

endmodule
