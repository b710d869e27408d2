package crb_cfr_pkg;

  import crb_pkg::*;

  // detector
  localparam int CFR_POINTS = 2 * LANES;
  localparam int CFR_POINT_W = $clog2(CFR_POINTS);
  localparam int CFR_POWER_W = 2 * SAMPLE_W;
  localparam int CFR_MID_W = SAMPLE_W + 1;
  localparam int CFR_MID_ACC_W = SAMPLE_W + 10;
  localparam int CFR_MID_SHIFT = 8;
  localparam int CFR_GROUP_MAX = 8;
  localparam int CFR_GROUP_W = $clog2(CFR_GROUP_MAX + 1);
  localparam int CFR_KEEP_DEPTH = CFR_GROUP_MAX + 1;
  localparam int CFR_HALFBAND_LATENCY = 7;

  // reciprocal square root and excess
  localparam int CFR_NORM_W = 4;
  localparam int CFR_RECIP_W = 16;
  localparam int CFR_GAIN_W = 15;
  localparam int CFR_RATIO_W = CFR_POWER_W + 15;
  localparam int CFR_RSQRT_LATENCY = 7;
  localparam int CFR_EXCESS_LATENCY = 11;

  // output clip of the last stage
  localparam int CFR_CLIP_LATENCY = 13;
  localparam int CFR_CLIP_MARGIN = 3;
  localparam int CFR_CLIP_QUEUE_DEPTH = 2;
  localparam int CFR_CLIP_QUEUE_W = $clog2(CFR_CLIP_QUEUE_DEPTH + 1);

  // active threshold after reset
  localparam logic [CFR_THRESH_W-1:0] CFR_THRESH_RESET = '1;
  localparam logic [CFR_POWER_W-1:0] CFR_THRESH_SQUARE_RESET =
      CFR_POWER_W'(CFR_THRESH_RESET) * CFR_POWER_W'(CFR_THRESH_RESET);

  // pulse memories
  localparam int CFR_PAIRS = PULSE_TAPS / LANES;
  localparam int CFR_PAIR_W = $clog2(CFR_PAIRS);
  localparam int CFR_GEN_WORDS = 2 * CFR_PAIRS;
  localparam int CFR_GEN_ADDR_W = $clog2(CFR_GEN_WORDS);
  localparam int CFR_GEN_DATA_W = LANES * IQ_W;
  localparam int CFR_SOFT_WORDS = 2 * PULSE_TAPS;
  localparam int CFR_SOFT_ADDR_W = $clog2(CFR_SOFT_WORDS);
  localparam int CFR_PLAY_W = $clog2(CFR_PAIRS + 1);

  // cancellation arithmetic
  localparam int CFR_TERM_W = 2 * SAMPLE_W + 1;
  localparam int CFR_TREE_LEVELS = 3;
  localparam int CFR_TREE_LEAVES = 1 << CFR_TREE_LEVELS;
  localparam int CFR_SUM_W = CFR_TERM_W + CFR_TREE_LEVELS;
  localparam int CFR_DIFF_W = CFR_SUM_W + 1;
  localparam int CFR_FRAC_W = SAMPLE_W - 1;

  // delay line
  localparam int CFR_DELAY_WORDS = 128;
  localparam int CFR_DELAY_ADDR_W = $clog2(CFR_DELAY_WORDS);

  // clocks from the input register to each point of use
  localparam int CFR_CMP_OFFSET = 10;
  localparam int CFR_BEST_OFFSET = 11;
  localparam int CFR_ALLOC_OFFSET = 32;
  localparam int CFR_GEN_PIPE = 9;
  localparam int CFR_PULSE_LEAD = CFR_PAIRS / 2;
  localparam int CFR_SUB_OFFSET = CFR_ALLOC_OFFSET + CFR_GEN_PIPE + CFR_PULSE_LEAD;
  localparam int CFR_OUT_OFFSET = CFR_SUB_OFFSET + 1;
  localparam int CFR_CTL_DEPTH = CFR_OUT_OFFSET + 1;

  // per-beat control carried beside the samples
  typedef struct packed {
    logic valid;
    logic sym;
    logic flip;
    logic dl;
    logic bypass;
  } crb_cfr_ctl_t;

  // stream control and saturation of a beat in the clip
  typedef struct packed {
    logic       valid;
    logic       sym;
    logic       flip;
    logic       dl;
    crb_event_t sat;
  } crb_cfr_out_ctl_t;

  // best candidate of one beat
  typedef struct packed {
    logic                    keep;
    logic                    lane;
    logic [CFR_POWER_W-1:0]  power;
    crb_iq_t                 point;
    logic [CFR_THRESH_W-1:0] thresh;
  } crb_cfr_cand_t;

  // peak at the allocation point
  typedef struct packed {
    logic                valid;
    logic                lane;
    crb_iq_t             excess;
    logic [SAMPLE_W-1:0] magnitude;
  } crb_cfr_peak_t;

  // one pulse contribution, exact product
  typedef struct packed {
    logic signed [CFR_TERM_W-1:0] q;
    logic signed [CFR_TERM_W-1:0] i;
  } crb_cfr_term_t;

  typedef crb_cfr_term_t [LANES-1:0] crb_cfr_term_pair_t;

  // write broadcast to the generator copies
  typedef struct packed {
    logic                      en;
    logic [CFR_GEN_ADDR_W-1:0] addr;
    logic [CFR_GEN_DATA_W-1:0] data;
    logic [CFR_GEN_DATA_W-1:0] mask;
  } crb_cfr_gen_write_t;

endpackage
