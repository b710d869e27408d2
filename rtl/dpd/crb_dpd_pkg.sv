package crb_dpd_pkg;

  import crb_pkg::*;

  // pipeline depths
  localparam int MAG_LATENCY = 6;
  localparam int BRANCH_LATENCY = 5;
  localparam int TREE_LEVELS = 4;
  localparam int TREE_LEAVES = 2 ** TREE_LEVELS;
  localparam int DPD_LATENCY = 1 + MAG_LATENCY + 1 + BRANCH_LATENCY + TREE_LEVELS + 1;

  // stage of the beat whose sym decides a swap, in clocks after entry
  localparam int DECIDE_STAGE = 1 + MAG_LATENCY;

  // sample history, current beat plus four older beats
  localparam int HISTORY_BEATS = 5;
  localparam int WINDOW_SAMPLES = LANES * HISTORY_BEATS;
  localparam int DATA_DELAY_BASE = 2;

  // arithmetic widths
  localparam int POWER_W = 2 * SAMPLE_W;
  localparam int JOINT_POWER_W = POWER_W + 1;
  localparam int ROOT_IN_W = 16;
  localparam int ROOT_REM_W = 10;
  localparam int PRODUCT_W = BAND_W + SAMPLE_W;
  localparam int TERM_W = PRODUCT_W + 1;
  localparam int SUM_W = TERM_W + TREE_LEVELS;
  localparam int LUT_FRAC_W = 14;

  typedef logic [LUT_ADDR_W-1:0] crb_lut_index_t;

  // u, u_A, u_B and the joint index of one sample, in crb_dpd_index_e order
  localparam int INDEX_SOURCES = 4;

  typedef crb_lut_index_t [INDEX_SOURCES-1:0] crb_dpd_index_set_t;

  // u, u_A and u_B of one sample
  typedef struct packed {
    crb_iq_t      u;
    crb_band_iq_t a;
    crb_band_iq_t b;
  } crb_dpd_signal_t;

  typedef crb_dpd_signal_t [LANES-1:0] crb_dpd_signal_pair_t;

  typedef struct packed {
    logic signed [TERM_W-1:0] q;
    logic signed [TERM_W-1:0] i;
  } crb_dpd_term_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] q;
    logic signed [SUM_W-1:0] i;
  } crb_dpd_sum_t;

  // one access to the shadow bank of a branch
  typedef struct packed {
    logic                  en;
    logic                  write;
    logic [LUT_ADDR_W-1:0] addr;
    logic [MEM_DATA_W-1:0] wdata;
  } crb_lut_access_t;

  // markers that travel with a beat
  typedef struct packed {
    logic valid;
    logic sym;
    logic flip;
    logic dl;
    logic bypass;
  } crb_dpd_mark_t;

  typedef struct packed {
    logic [ROOT_REM_W-1:0] rem;
    logic [LUT_ADDR_W-1:0] root;
  } crb_root_t;

endpackage
