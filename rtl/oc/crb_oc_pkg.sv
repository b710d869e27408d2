package crb_oc_pkg;

  import crb_pkg::*;

  // pipeline depths
  localparam int DELAY_LATENCY = 4;
  localparam int CORRECT_LATENCY = 5;
  localparam int GATE_LATENCY = 2;
  localparam int OC_LATENCY = 1 + DELAY_LATENCY + CORRECT_LATENCY + GATE_LATENCY;

  // stage whose beat steps the gate level
  localparam int GATE_STAGE = 1 + DELAY_LATENCY + 2;

  // delay line, current beat plus older beats
  localparam int FARROW_TAPS_USED = 4;
  localparam int LINE_SAMPLES = 2 ** OC_INT_DELAY_W + FARROW_TAPS_USED;
  localparam int LINE_BEATS = (LINE_SAMPLES + LANES - 1) / LANES;

  // arithmetic
  localparam int COEF_FRAC_W = 14;
  localparam int PRODUCT_W = 2 * SAMPLE_W;

  // gate level, 1024 is fully open
  localparam int LEVEL_W = OC_RAMP_LOG2_MAX + 1;
  localparam int LEVEL_OPEN = 2 ** OC_RAMP_LOG2_MAX;
  localparam int RAMP_ARG_W = LEVEL_W + 1;
  localparam int RAMP_FRAC_W = 4;
  localparam int GATE_W = SAMPLE_W;

  typedef logic [GATE_W-1:0] crb_gate_t;

  typedef struct packed {
    logic valid;
    logic sym;
    logic flip;
    logic dl;
  } crb_oc_mark_t;

  localparam int WIDE_W = PRODUCT_W + 2;

  typedef logic signed [WIDE_W-1:0] crb_wide_t;

  localparam crb_wide_t WIDE_MAX = WIDE_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam crb_wide_t WIDE_MIN = -WIDE_MAX - WIDE_W'(1);

  // saturate a wide value to one sample part
  function automatic crb_real_t saturate(crb_wide_t value, output logic sat);
    logic above;
    logic below;
    above = value > WIDE_MAX;
    below = value < WIDE_MIN;
    sat   = above || below;
    if (above) begin
      return crb_real_t'(WIDE_MAX);
    end
    if (below) begin
      return crb_real_t'(WIDE_MIN);
    end
    return crb_real_t'(value);
  endfunction

  // round half up by shift bits, then saturate
  function automatic crb_real_t round_saturate(crb_wide_t value, int shift, output logic sat);
    crb_wide_t rounded;
    rounded = (value + (WIDE_W'(1) <<< (shift - 1))) >>> shift;
    return saturate(rounded, sat);
  endfunction

endpackage
