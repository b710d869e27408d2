package crb_stats_pkg;
  import crb_pkg::*;

  // sample and beat powers
  localparam int SAMPLE_POWER_W = 2 * SAMPLE_W;
  localparam int PAIR_POWER_W = SAMPLE_POWER_W + 1;
  localparam int POWER_LATENCY = 3;

  localparam int COUNT_W = 32;

  // window statistics
  localparam int NUM_THRESH = 16;
  localparam int TAP_W = 2;
  localparam int CHAIN_SEL_W = 2;
  localparam int LENGTH_W = 31;
  localparam int POWER_SUM_W = 64;
  localparam int HALF_SUM_W = POWER_SUM_W / 2;

  typedef enum logic [TAP_W-1:0] {
    TAP_CFR_IN  = 2'd0,
    TAP_CFR_OUT = 2'd1,
    TAP_DPD_OUT = 2'd2
  } crb_stats_tap_t;

  // counters per chain and stage, and per chain and carrier
  localparam int PEAK_DET = 0;
  localparam int PEAK_ALLOC = 1;
  localparam int PEAK_DROP = 2;
  localparam int NUM_PEAK_COUNTERS = 3;

  localparam int SAT_GAIN = 0;
  localparam int SAT_HALFBAND = 1;
  localparam int SAT_INTERP = 2;
  localparam int NUM_SAT_COUNTERS = 3;

  // protection windows of 2^6 to 2^12 samples
  localparam int WINDOW_LOG2_W = 4;
  localparam int WINDOW_LOG2_MIN = 6;
  localparam int WINDOW_LOG2_MAX = 12;
  localparam int WINDOW_COUNT_W = WINDOW_LOG2_MAX - 1;
  localparam int WINDOW_SUM_W = SAMPLE_POWER_W + WINDOW_LOG2_MAX;
  localparam int RATIO_W = 16;
  localparam int RATIO_FRAC_W = 12;

endpackage
