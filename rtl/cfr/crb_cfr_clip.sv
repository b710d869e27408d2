module crb_cfr_clip
  import crb_pkg::*;
  import crb_cfr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_apply,
    input  crb_iq_t                    i_sample,
    input  logic    [CFR_THRESH_W-1:0] i_thresh,
    input  logic    [ CFR_POWER_W-1:0] i_thresh_square,
    input  logic                       i_out_valid,
    output crb_iq_t                    o_sample,
    output logic                       o_clipped
);

  localparam int LATENCY = CFR_CLIP_LATENCY;
  localparam int FRAC = SAMPLE_W - 1;
  localparam int APPLY_DEPTH = 2;
  localparam int CLIP_DEPTH = LATENCY - APPLY_DEPTH - 1;
  localparam int SAMPLE_DEPTH = LATENCY - 1;
  localparam int SQUARE_DEPTH = APPLY_DEPTH;
  localparam int THRESH_DEPTH = APPLY_DEPTH + CFR_RSQRT_LATENCY;
  localparam logic [CFR_GAIN_W-1:0] SCALE_MAX = '1;
  localparam logic [CFR_GAIN_W-1:0] MARGIN = CFR_GAIN_W'(CFR_CLIP_MARGIN);

  typedef logic [CFR_POWER_W-1:0] power_t;
  typedef logic [CFR_POWER_W-2:0] square_t;
  typedef logic signed [CFR_POWER_W-1:0] product_t;

  // apply and clip flags, cleared by a flush
  logic   [APPLY_DEPTH-1:0] apply_r;
  logic   [ CLIP_DEPTH-1:0] clip_r;
  logic                     over;
  power_t                   power_r;
  power_t                   square_r[SQUARE_DEPTH];

  assign over = apply_r[APPLY_DEPTH-1] && (power_r > square_r[SQUARE_DEPTH-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      apply_r <= '0;
      clip_r  <= '0;
    end else begin
      apply_r <= {apply_r[APPLY_DEPTH-2:0], i_apply};
      clip_r  <= {clip_r[CLIP_DEPTH-2:0], over};
    end
  end

  // sample and threshold beside the flags
  crb_iq_t                    sample_r[SAMPLE_DEPTH];
  logic    [CFR_THRESH_W-1:0] thresh_r[THRESH_DEPTH];

  always_ff @(posedge i_clk) begin
    sample_r[0] <= i_sample;
    thresh_r[0] <= i_thresh;
    square_r[0] <= i_thresh_square;
    for (int d = 1; d < SAMPLE_DEPTH; d++) begin
      sample_r[d] <= sample_r[d-1];
    end
    for (int d = 1; d < THRESH_DEPTH; d++) begin
      thresh_r[d] <= thresh_r[d-1];
    end
    for (int d = 1; d < SQUARE_DEPTH; d++) begin
      square_r[d] <= square_r[d-1];
    end
  end

  // power
  square_t square_i_r;
  square_t square_q_r;

  always_ff @(posedge i_clk) begin
    square_i_r <= square_t'(product_t'(i_sample.i) * product_t'(i_sample.i));
    square_q_r <= square_t'(product_t'(i_sample.q) * product_t'(i_sample.q));
  end

  always_ff @(posedge i_clk) begin
    power_r <= power_t'(square_i_r) + power_t'(square_q_r);
  end

  // 2^30 / |y|
  logic [CFR_RECIP_W-1:0] recip;
  logic [   SAMPLE_W-1:0] mantissa;
  logic [ CFR_NORM_W-1:0] shift;
  logic                   unused_mantissa;

  crb_cfr_rsqrt u_rsqrt (
      .i_clk     (i_clk),
      .i_power   (power_r),
      .o_recip   (recip),
      .o_mantissa(mantissa),
      .o_shift   (shift)
  );

  assign unused_mantissa = ^mantissa;

  // T / |y|
  power_t                  ratio_r;
  logic   [CFR_NORM_W-1:0] shift_r;

  always_ff @(posedge i_clk) begin
    ratio_r <= thresh_r[THRESH_DEPTH-1] * recip;
    shift_r <= shift;
  end

  // scale, clamped and lowered by the margin
  power_t                  ratio_shifted;
  logic   [CFR_GAIN_W-1:0] ratio_clamped;
  logic   [CFR_GAIN_W-1:0] scale_r;

  assign ratio_shifted = ratio_r >> (CFR_NORM_W'(FRAC) - shift_r);

  always_comb begin
    if (ratio_shifted > power_t'(SCALE_MAX)) begin
      ratio_clamped = SCALE_MAX;
    end else begin
      ratio_clamped = CFR_GAIN_W'(ratio_shifted);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ratio_clamped < MARGIN) begin
      scale_r <= '0;
    end else begin
      scale_r <= ratio_clamped - MARGIN;
    end
  end

  // scaled sample
  product_t scaled_i_r;
  product_t scaled_q_r;

  always_ff @(posedge i_clk) begin
    scaled_i_r <= sample_r[SAMPLE_DEPTH-2].i * $signed({1'b0, scale_r});
    scaled_q_r <= sample_r[SAMPLE_DEPTH-2].q * $signed({1'b0, scale_r});
  end

  // truncate towards zero, then select
  crb_iq_t clipped;

  always_comb begin
    product_t bias_i;
    product_t bias_q;
    bias_i    = scaled_i_r[CFR_POWER_W-1] ? product_t'((1 << FRAC) - 1) : '0;
    bias_q    = scaled_q_r[CFR_POWER_W-1] ? product_t'((1 << FRAC) - 1) : '0;
    clipped.i = crb_real_t'((scaled_i_r + bias_i) >>> FRAC);
    clipped.q = crb_real_t'((scaled_q_r + bias_q) >>> FRAC);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_clipped <= 1'b0;
    end else begin
      o_clipped <= i_out_valid && clip_r[CLIP_DEPTH-1];
    end
    if (!i_out_valid) begin
      o_sample <= '0;
    end else if (clip_r[CLIP_DEPTH-1]) begin
      o_sample <= clipped;
    end else begin
      o_sample <= sample_r[SAMPLE_DEPTH-1];
    end
  end

`ifndef SYNTHESIS
  // apply flag and threshold of the output sample
  logic   [LATENCY-1:0] check_apply_r;
  power_t               check_square_r[LATENCY];
  power_t               out_power;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      check_apply_r <= '0;
    end else begin
      check_apply_r <= {check_apply_r[LATENCY-2:0], i_apply};
    end
    check_square_r[0] <= i_thresh_square;
    for (int d = 1; d < LATENCY; d++) begin
      check_square_r[d] <= check_square_r[d-1];
    end
  end

  assign out_power = power_t'(square_t'(product_t'(o_sample.i) * product_t'(o_sample.i)))
                   + power_t'(square_t'(product_t'(o_sample.q) * product_t'(o_sample.q)));

  // a zero threshold clips to zero, which is the only clipped sample at the threshold
  a_clip_below :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clipped |-> ((out_power < check_square_r[LATENCY-1]) || (out_power == '0)))
  else $error("crb_cfr_clip: clipped sample not below the threshold");

  a_clip_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_apply_r[LATENCY-1] |-> (out_power <= check_square_r[LATENCY-1]))
  else $error("crb_cfr_clip: output sample above the threshold");

  a_clip_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clipped |-> check_apply_r[LATENCY-1]);
`endif

endmodule
