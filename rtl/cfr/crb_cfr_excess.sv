module crb_cfr_excess
  import crb_pkg::*;
  import crb_cfr_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_clear,
    input  logic                             i_valid,
    input  logic                             i_lane,
    input  logic          [ CFR_POWER_W-1:0] i_power,
    input  crb_iq_t                          i_point,
    input  logic          [CFR_THRESH_W-1:0] i_thresh,
    output crb_cfr_peak_t                    o_peak
);

  localparam int LATENCY = CFR_EXCESS_LATENCY;
  localparam int SIDE_DEPTH = CFR_RSQRT_LATENCY;
  localparam int FRAC = SAMPLE_W - 1;
  localparam int MAG_SHIFT = 14;
  localparam int SHIFT_DEPTH = 2;
  localparam int MAG_DEPTH = 2;
  localparam logic [CFR_RATIO_W-1:0] ONE = CFR_RATIO_W'(1) << 30;

  typedef logic [CFR_POWER_W-1:0] wide_t;
  typedef logic [CFR_RATIO_W-1:0] ratio_t;
  typedef logic signed [CFR_POWER_W-1:0] product_t;

  logic                        valid_r       [    LATENCY];
  logic                        lane_r        [    LATENCY];
  crb_iq_t                     point_r       [  LATENCY-2];
  logic     [CFR_THRESH_W-1:0] thresh_r      [ SIDE_DEPTH];
  logic     [ CFR_RECIP_W-1:0] recip;
  logic     [    SAMPLE_W-1:0] mantissa;
  logic     [  CFR_NORM_W-1:0] shift;
  logic     [  CFR_NORM_W-1:0] shift_r       [SHIFT_DEPTH];
  wide_t                       ratio_r;
  wide_t                       mag_product_r;
  ratio_t                      ratio_shifted;
  logic     [  CFR_GAIN_W-1:0] gain_r;
  logic     [   CFR_POWER_W:0] mag_sum_r;
  logic     [   CFR_POWER_W:0] mag_shifted;
  logic     [    SAMPLE_W-1:0] mag_r         [  MAG_DEPTH];
  product_t                    scaled_i_r;
  product_t                    scaled_q_r;
  crb_iq_t                     excess_r;

  // peak flags, cleared by a flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int d = 0; d < LATENCY; d++) begin
        valid_r[d] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      for (int d = 1; d < LATENCY; d++) begin
        valid_r[d] <= valid_r[d-1];
      end
    end
  end

  // side data
  always_ff @(posedge i_clk) begin
    lane_r[0]   <= i_lane;
    point_r[0]  <= i_point;
    thresh_r[0] <= i_thresh;
    for (int d = 1; d < LATENCY; d++) begin
      lane_r[d] <= lane_r[d-1];
    end
    for (int d = 1; d < LATENCY - 2; d++) begin
      point_r[d] <= point_r[d-1];
    end
    for (int d = 1; d < SIDE_DEPTH; d++) begin
      thresh_r[d] <= thresh_r[d-1];
    end
  end

  crb_cfr_rsqrt u_rsqrt (
      .i_clk     (i_clk),
      .i_power   (i_power),
      .o_recip   (recip),
      .o_mantissa(mantissa),
      .o_shift   (shift)
  );

  // T / |x| and |x|
  always_ff @(posedge i_clk) begin
    ratio_r       <= thresh_r[SIDE_DEPTH-1] * recip;
    mag_product_r <= mantissa * recip;
    shift_r[0]    <= shift;
    shift_r[1]    <= shift_r[0];
  end

  // gain 1 - T / |x|, and magnitude rounding
  assign ratio_shifted = ratio_t'(ratio_r) << shift_r[0];

  always_ff @(posedge i_clk) begin
    // a zero threshold asks for a gain of one, so the largest code is used
    if (ratio_shifted == '0) begin
      gain_r <= '1;
    end else if (ratio_shifted < ONE) begin
      gain_r <= CFR_GAIN_W'((ONE - ratio_shifted) >> (30 - CFR_GAIN_W));
    end else begin
      gain_r <= '0;
    end
    mag_sum_r <= (CFR_POWER_W + 1)'(mag_product_r)
               + ((CFR_POWER_W + 1)'(1) << (MAG_SHIFT - 1 + 32'(shift_r[0])));
  end

  // excess = x * gain
  assign mag_shifted = mag_sum_r >> (MAG_SHIFT + 32'(shift_r[1]));

  always_ff @(posedge i_clk) begin
    scaled_i_r <= point_r[LATENCY-3].i * $signed({1'b0, gain_r});
    scaled_q_r <= point_r[LATENCY-3].q * $signed({1'b0, gain_r});
    if (mag_shifted > (CFR_POWER_W + 1)'(2 ** SAMPLE_W - 1)) begin
      mag_r[0] <= '1;
    end else begin
      mag_r[0] <= SAMPLE_W'(mag_shifted);
    end
  end

  always_ff @(posedge i_clk) begin
    excess_r.i <= SAMPLE_W'((scaled_i_r + product_t'(1 << (FRAC - 1))) >>> FRAC);
    excess_r.q <= SAMPLE_W'((scaled_q_r + product_t'(1 << (FRAC - 1))) >>> FRAC);
    mag_r[1]   <= mag_r[0];
  end

  always_comb begin
    o_peak.valid     = valid_r[LATENCY-1];
    o_peak.lane      = lane_r[LATENCY-1];
    o_peak.excess    = excess_r;
    o_peak.magnitude = mag_r[MAG_DEPTH-1];
  end

endmodule
