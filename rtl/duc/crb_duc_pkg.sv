package crb_duc_pkg;
  import crb_pkg::*;

  localparam int FIFO_DEPTH = 8;

  // arithmetic widths
  localparam int PRODUCT_W = 2 * SAMPLE_W;
  localparam int ROUND_SHIFT = SAMPLE_W - 1;
  localparam int GAIN_FRAC_W = 14;
  localparam int HB_GROUP = 8;
  localparam int HB_SUM_W = PRODUCT_W + 2;
  localparam int HB_ACC_W = PRODUCT_W + 5;
  localparam int X3_SUM_W = PRODUCT_W + 3;
  localparam int MIX_W = PRODUCT_W + 1;
  localparam int COMB_W = MIX_W + 2;
  localparam int COMB_INPUTS = 4;

  // pipeline positions, in clocks after the slot clock at the ports
  localparam int HIST_WRITE_STAGE = 4;
  localparam int UH_WRITE_STAGE = 12;
  localparam int NCO_LOAD_STAGE = 12;
  localparam int DUC_LATENCY = 22;

  // saturation to the sample range, the half-band accumulator gives the widest rounded value
  localparam int SAT_IN_W = HB_ACC_W - ROUND_SHIFT;
  localparam logic signed [SAT_IN_W-1:0] SAT_IN_MAX = SAT_IN_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [SAT_IN_W-1:0] SAT_IN_MIN = -SAT_IN_MAX - SAT_IN_W'(1);

  typedef logic signed [MIX_W-1:0] crb_duc_mix_real_t;

  typedef struct packed {
    crb_duc_mix_real_t q;
    crb_duc_mix_real_t i;
  } crb_duc_mix_t;

  typedef crb_duc_mix_t [LANES-1:0] crb_duc_mix_pair_t;

  typedef struct packed {
    logic valid;
    logic sym;
    logic flip;
    logic dl;
  } crb_duc_mark_t;

  typedef logic [NCO_W-1:0] crb_duc_phase_t;

  typedef struct packed {
    crb_real_t cos;
    crb_real_t sin;
  } crb_duc_osc_t;

  typedef crb_duc_osc_t [LANES-1:0] crb_duc_osc_pair_t;

  function automatic crb_real_t saturate_sample(input logic signed [SAT_IN_W-1:0] value,
                                                output logic sat);
    logic above;
    logic below;
    above = value > SAT_IN_MAX;
    below = value < SAT_IN_MIN;
    sat   = above || below;
    if (above) begin
      return crb_real_t'(SAT_IN_MAX);
    end
    if (below) begin
      return crb_real_t'(SAT_IN_MIN);
    end
    return crb_real_t'(value);
  endfunction

endpackage
