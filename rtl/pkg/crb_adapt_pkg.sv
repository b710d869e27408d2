package crb_adapt_pkg;

  import crb_pkg::*;

  // shipped engine sizes
  localparam int BASIS_MAX = 24;
  localparam int BASIS_IDX_W = 5;
  localparam int BASIS_POWER_W = 3;
  localparam int CHAIN_IDX_W = 2;

  // capture buffers, two samples per word
  localparam int CAP_SAMPLES = 16384;
  localparam int CAP_WORDS = CAP_SAMPLES / LANES;
  localparam int CAP_WORD_ADDR_W = 13;
  localparam int CAP_SAMPLE_ADDR_W = 14;
  localparam int CAP_WORD_W = 2 * IQ_W;
  localparam int CAP_RD_LATENCY = 2;

  // capture settings
  localparam int CAP_OBS_DELAY_W = 10;
  localparam int CAP_HOLDOFF_W = 16;
  localparam int CAP_LEAD_IN_W = 16;
  localparam int CAP_COUNT_W = CAP_SAMPLE_ADDR_W + 1;
  localparam int POWER_W = 32;

  // aligned pairs
  localparam int FIT_PAIRS = 8192;
  localparam int FIT_INDEX_W = 13;
  localparam int ALIGN_LAGS = 256;
  localparam int ALIGN_LAG_W = 8;
  localparam int ALIGN_FRAC_W = 6;
  localparam int ALIGN_GAIN_W = 18;
  localparam int ALIGN_GAIN_FRAC_W = 14;
  localparam int RHO_W = 16;

  // correlation accumulator
  localparam int ACC_LANES = 64;
  localparam int ACC_PASSES = 6;
  localparam int ACC_W = 48;
  localparam int BLOCK_EXP_W = 8;
  localparam int MATRIX_ENTRIES = BASIS_MAX * (BASIS_MAX + 1) / 2;
  localparam int PROB_ENTRIES = MATRIX_ENTRIES + BASIS_MAX;
  localparam int PROB_ADDR_W = 9;
  localparam int PROB_RD_LATENCY = 2;

  // solver floating point, exponent 0 is zero and there are no subnormals
  localparam int SF_EXP_W = 8;
  localparam int SF_FRAC_W = 27;
  localparam int SF_W = 1 + SF_EXP_W + SF_FRAC_W;
  localparam int SF_BIAS = 127;

  // basis table entry
  typedef struct packed {
    logic                     used;
    logic [BRANCH_W-1:0]      branch;
    logic [BASIS_POWER_W-1:0] power;
  } crb_basis_t;

  // configuration of one iteration, copied at capture start
  typedef struct packed {
    crb_basis_t [BASIS_MAX-1:0]          basis;
    crb_dpd_tap_t [NUM_BRANCHES_MAX-1:0] tap;
  } crb_fit_cfg_t;

  // capture settings
  typedef struct packed {
    logic [CAP_OBS_DELAY_W-1:0] obs_delay;
    logic [CAP_HOLDOFF_W-1:0]   holdoff;
    logic [CAP_LEAD_IN_W-1:0]   lead_in;
    logic [SAMPLE_W-2:0]        clip_level;
  } crb_cap_cfg_t;

  // figures of one capture window
  typedef struct packed {
    logic                   uplink;
    logic                   gap;
    logic                   switch_moved;
    logic                   gate_closed;
    logic [CAP_COUNT_W-1:0] clip_count;
    logic [POWER_W-1:0]     tx_power;
    logic [POWER_W-1:0]     obs_power;
    logic [POWER_W-1:0]     obs_peak;
  } crb_cap_meas_t;

  // capture buffer read port of the alignment engine
  typedef struct packed {
    logic                       en;
    logic [CAP_WORD_ADDR_W-1:0] tx_addr;
    logic [CAP_WORD_ADDR_W-1:0] obs_addr;
  } crb_cap_rd_t;

  typedef struct packed {
    logic [CAP_WORD_W-1:0] tx;
    logic [CAP_WORD_W-1:0] obs;
  } crb_cap_rdata_t;

  // capture region access from the memory port
  typedef struct packed {
    logic                         valid;
    logic                         write;
    logic                         obs;
    logic [CAP_SAMPLE_ADDR_W-1:0] addr;
  } crb_cap_req_t;

  // alignment settings, quality threshold rho in Q0.16
  typedef struct packed {logic [RHO_W-1:0] rho;} crb_align_cfg_t;

  // alignment estimates
  typedef struct packed {
    logic signed [ALIGN_GAIN_W-1:0] q;
    logic signed [ALIGN_GAIN_W-1:0] i;
  } crb_gain_t;

  typedef struct packed {
    logic [ALIGN_LAG_W-1:0]  lag;
    logic [ALIGN_FRAC_W-1:0] frac;
    crb_gain_t               gain_inv;
    logic                    gain_sat;
    logic                    quality_low;
    logic                    lag_edge;
    logic [SAMPLE_W-1:0]     v_peak;
  } crb_align_res_t;

  // aligned pair stream, one pair per clock, no backpressure
  typedef struct packed {
    logic    valid;
    logic    first;
    logic    last;
    crb_iq_t v;
    crb_iq_t x;
  } crb_fit_pair_t;

  // problem memory entry, value = mantissa * 2^-30 in block-scaled units
  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } crb_prob_entry_t;

  typedef logic signed [BLOCK_EXP_W-1:0] crb_block_exp_t;

  // solver floating point
  typedef struct packed {
    logic                 sign;
    logic [SF_EXP_W-1:0]  exp;
    logic [SF_FRAC_W-1:0] frac;
  } crb_sfloat_t;

  typedef struct packed {
    crb_sfloat_t im;
    crb_sfloat_t re;
  } crb_scomplex_t;

  typedef struct packed {
    crb_sfloat_t lambda;
    crb_sfloat_t damp_floor;
    crb_sfloat_t diag_floor;
    crb_sfloat_t cross_floor;
    crb_sfloat_t epsilon;
  } crb_solver_cfg_t;

  typedef struct packed {
    logic no_signal;
    logic no_cross;
    logic pivot;
  } crb_ill_t;

  // shadow bank writes of the LUT synthesizer, one entry of every branch per clock
  typedef struct packed {
    logic                                        valid;
    logic [CHAIN_IDX_W-1:0]                      chain;
    logic [LUT_ADDR_W-1:0]                       entry;
    logic [NUM_BRANCHES_MAX-1:0][MEM_DATA_W-1:0] data;
  } crb_lut_wr_t;

  // bitlen() of the specification: position of the highest one plus one, zero for zero
  function automatic int bit_length(input logic [63:0] value);
    int length;
    length = 0;
    for (int b = 0; b < 64; b++) begin
      if (value[b]) begin
        length = b + 1;
      end
    end
    return length;
  endfunction

  // binary32 register image to the solver format, subnormals flush to zero
  function automatic crb_sfloat_t sfloat_from_bits(input logic [31:0] bits);
    crb_sfloat_t value;
    value.sign = bits[31];
    value.exp  = bits[30:23];
    value.frac = {bits[22:0], 4'b0000};
    if (bits[30:23] == '0) begin
      value = '0;
    end
    return value;
  endfunction

  // solver format to a binary32 register image, fraction truncated
  function automatic logic [31:0] sfloat_to_bits(input crb_sfloat_t value);
    return {value.sign, value.exp, value.frac[SF_FRAC_W-1-:23]};
  endfunction

endpackage
