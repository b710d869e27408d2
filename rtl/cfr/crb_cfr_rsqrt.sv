module crb_cfr_rsqrt
  import crb_pkg::*;
  import crb_cfr_pkg::*;
  import crb_rsqrt_seed_pkg::*;
(
    input  logic                   i_clk,
    input  logic [CFR_POWER_W-1:0] i_power,
    output logic [CFR_RECIP_W-1:0] o_recip,
    output logic [   SAMPLE_W-1:0] o_mantissa,
    output logic [ CFR_NORM_W-1:0] o_shift
);

  localparam int LATENCY = CFR_RSQRT_LATENCY;
  localparam int SEED_INDEX_LSB = SAMPLE_W - 8;
  localparam int FRAC = 15;
  localparam int SEED_DEPTH = 3;
  localparam logic [CFR_POWER_W-1:0] THREE_HALVES = 3 << 29;

  typedef logic [CFR_NORM_W-1:0] shift_t;
  typedef logic [SAMPLE_W-1:0] word_t;
  typedef logic [CFR_POWER_W-1:0] wide_t;

  shift_t shift_nxt;
  logic   found;
  wide_t  seed_square;
  wide_t  refined;
  wide_t  power_r;
  shift_t shift_r     [   LATENCY];
  word_t  norm_r;
  word_t  seed_r;
  word_t  mant_r      [ LATENCY-2];
  word_t  square_r;
  word_t  seed_d_r    [SEED_DEPTH];
  wide_t  product_r;
  word_t  correct_r;
  word_t  recip_r;

  // even leading-zero count, halved
  always_comb begin
    shift_nxt = shift_t'(CFR_POWER_W / 2 - 1);
    found = 1'b0;
    for (int b = CFR_POWER_W - 1; b >= 0; b--) begin
      if (i_power[b] && !found) begin
        shift_nxt = shift_t'((CFR_POWER_W - 1 - b) / 2);
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    power_r    <= i_power;
    shift_r[0] <= shift_nxt;
    for (int d = 1; d < LATENCY; d++) begin
      shift_r[d] <= shift_r[d-1];
    end
  end

  // normalize to at least 2^30
  always_ff @(posedge i_clk) begin
    norm_r <= word_t'((power_r << (2 * shift_r[0])) >> (CFR_POWER_W - SAMPLE_W));
  end

  // seed and mantissa
  always_ff @(posedge i_clk) begin
    seed_r    <= rsqrt_seed(norm_r[SAMPLE_W-1:SEED_INDEX_LSB]);
    mant_r[0] <= norm_r;
    for (int d = 1; d < LATENCY - 2; d++) begin
      mant_r[d] <= mant_r[d-1];
    end
  end

  // newton step y1 = y0 (3 - m y0^2) / 2
  assign seed_square = seed_r * seed_r;

  always_ff @(posedge i_clk) begin
    square_r    <= word_t'(seed_square >> FRAC);
    seed_d_r[0] <= seed_r;
    for (int d = 1; d < SEED_DEPTH; d++) begin
      seed_d_r[d] <= seed_d_r[d-1];
    end
  end

  always_ff @(posedge i_clk) begin
    product_r <= mant_r[1] * square_r;
  end

  always_ff @(posedge i_clk) begin
    if (product_r >= THREE_HALVES) begin
      correct_r <= '0;
    end else begin
      correct_r <= word_t'((THREE_HALVES - product_r) >> FRAC);
    end
  end

  assign refined = seed_d_r[SEED_DEPTH-1] * correct_r;

  always_ff @(posedge i_clk) begin
    recip_r <= word_t'(refined >> FRAC);
  end

  assign o_recip    = recip_r;
  assign o_mantissa = mant_r[LATENCY-3];
  assign o_shift    = shift_r[LATENCY-1];

endmodule
