package crb_pkg;

  // shipped sizes
  localparam int NUM_CHAINS_MAX = 4;
  localparam int NUM_CARRIERS_MAX = 4;
  localparam int NUM_STAGES_MAX = 3;
  localparam int NUM_GENERATORS_MAX = 8;
  localparam int NUM_BRANCHES_MAX = 12;

  localparam logic [31:0] CRB_ID = 32'h4352_4244;
  localparam logic [31:0] CRB_VERSION = 32'h0001_0000;

  // samples
  localparam int SAMPLE_W = 16;
  localparam int IQ_W = 2 * SAMPLE_W;
  localparam int LANES = 2;

  typedef logic signed [SAMPLE_W-1:0] crb_real_t;

  typedef struct packed {
    crb_real_t q;
    crb_real_t i;
  } crb_iq_t;

  typedef crb_iq_t [LANES-1:0] crb_pair_t;

  // chain stream, one bundle per clock, sample[0] first in time
  typedef struct packed {
    logic              valid;
    logic              sym;
    logic              flip;
    logic              dl;
    crb_pair_t sample;
  } crb_stream_t;

  localparam crb_stream_t STREAM_IDLE = '0;

  // input slot schedule
  localparam int SLOT_CLOCKS = 3;

  // carrier plan
  localparam int CAR_GAIN_W = 16;
  localparam int NCO_W = 32;

  typedef struct packed {
    logic                  enable;
    logic [CAR_GAIN_W-1:0] gain;
    logic [NCO_W-1:0]      freq;
    logic [NCO_W-1:0]      phase;
  } crb_carrier_cfg_t;

  // crest factor reduction
  localparam int CFR_THRESH_W = 16;
  localparam int CFR_WINDOW_W = 5;
  localparam int CFR_WINDOW_MIN = 2;
  localparam int CFR_WINDOW_MAX = 16;
  localparam int PULSE_TAPS = 128;
  localparam int PULSE_TAP_W = 7;
  localparam int DROP_LOG_DEPTH = 16;
  localparam int SAMPLE_INDEX_W = 32;
  localparam int STAGE_W = 2;

  typedef struct packed {
    logic                    bypass;
    logic [CFR_WINDOW_W-1:0] window;
  } crb_cfr_cfg_t;

  typedef struct packed {
    logic [SAMPLE_INDEX_W-1:0] index;
    logic [STAGE_W-1:0]        stage;
    logic [SAMPLE_W-1:0]       magnitude;
  } crb_drop_rec_t;

  // predistortion
  localparam int LUT_ENTRIES = 256;
  localparam int LUT_ADDR_W = 8;
  localparam int BRANCH_W = 4;
  localparam int DPD_MEM_DELAY_W = 2;
  localparam int DPD_LAG_W = 3;
  localparam int DPD_LAG_MIN = -2;
  localparam int DPD_LAG_MAX = 2;

  // signal and index sources of a branch, u being the actuator input and u_A, u_B its two bands
  localparam int DPD_SOURCE_W = 2;
  localparam int DPD_INDEX_W = 2;

  typedef enum logic [DPD_SOURCE_W-1:0] {
    DPD_SOURCE_U = 2'd0,
    DPD_SOURCE_A = 2'd1,
    DPD_SOURCE_B = 2'd2
  } crb_dpd_source_e;

  // the one source code the register blocks refuse
  localparam logic [DPD_SOURCE_W-1:0] DPD_SOURCE_REFUSED = 2'd3;

  typedef enum logic [DPD_INDEX_W-1:0] {
    DPD_INDEX_U     = 2'd0,
    DPD_INDEX_A     = 2'd1,
    DPD_INDEX_B     = 2'd2,
    DPD_INDEX_JOINT = 2'd3
  } crb_dpd_index_e;

  typedef struct packed {
    crb_dpd_source_e             source;
    crb_dpd_index_e              index;
    logic [DPD_MEM_DELAY_W-1:0]  mem_delay;
    logic signed [DPD_LAG_W-1:0] lag;
  } crb_dpd_tap_t;

  function automatic logic dpd_lag_in_range(logic signed [DPD_LAG_W-1:0] lag);
    return (lag >= DPD_LAG_W'(DPD_LAG_MIN)) && (lag <= DPD_LAG_W'(DPD_LAG_MAX));
  endfunction

  function automatic logic dpd_source_valid(logic [DPD_SOURCE_W-1:0] source);
    return source != DPD_SOURCE_REFUSED;
  endfunction

  // 3:2 compression of three rows into a sum row and a carry row, at the widest add of one stage;
  // callers keep the low bits of their own width, which the wider rows do not change
  localparam int CSA_W = 48;

  typedef logic [CSA_W-1:0] crb_csa_row_t;

  typedef struct packed {
    crb_csa_row_t carry;
    crb_csa_row_t sum;
  } crb_csa_rows_t;

  function automatic crb_csa_rows_t csa_compress(crb_csa_row_t a, crb_csa_row_t b, crb_csa_row_t c);
    csa_compress.sum   = a ^ b ^ c;
    csa_compress.carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // band split stream: u delayed, and its negative (A) and positive (B) halves with u_A + u_B = u
  localparam int BAND_W = SAMPLE_W + 1;

  typedef logic signed [BAND_W-1:0] crb_band_real_t;

  typedef struct packed {
    crb_band_real_t q;
    crb_band_real_t i;
  } crb_band_iq_t;

  typedef crb_band_iq_t [LANES-1:0] crb_band_pair_t;

  typedef struct packed {
    logic           valid;
    logic           sym;
    logic           flip;
    logic           dl;
    crb_pair_t      sample;
    crb_band_pair_t band_a;
    crb_band_pair_t band_b;
  } crb_split_stream_t;

  localparam crb_split_stream_t SPLIT_STREAM_IDLE = '0;

  // output conditioner
  localparam int OC_INT_DELAY_W = 5;
  localparam int OC_FRAC_DELAY_W = 6;
  localparam int OC_COEF_W = 16;
  localparam int OC_RAMP_LOG2_W = 4;
  localparam int OC_RAMP_LOG2_MAX = 10;

  typedef struct packed {
    logic [OC_INT_DELAY_W-1:0]   int_delay;
    logic [OC_FRAC_DELAY_W-1:0]  frac_delay;
    logic signed [OC_COEF_W-1:0] gain;
    logic signed [OC_COEF_W-1:0] iq_ii;
    logic signed [OC_COEF_W-1:0] iq_iq;
    logic signed [OC_COEF_W-1:0] iq_qi;
    logic signed [OC_COEF_W-1:0] iq_qq;
    logic signed [SAMPLE_W-1:0]  dc_i;
    logic signed [SAMPLE_W-1:0]  dc_q;
    logic [OC_RAMP_LOG2_W-1:0]   ramp_log2;
  } crb_oc_cfg_t;

  // memory access from the AXI port to the units of one chain
  localparam int MEM_ADDR_W = 12;
  localparam int MEM_DATA_W = 32;
  localparam int MEM_RSP_LATENCY = 4;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [MEM_ADDR_W-1:0] addr;
    logic [MEM_DATA_W-1:0] wdata;
  } crb_mem_req_t;

  typedef struct packed {
    logic                  valid;
    logic                  err;
    logic [MEM_DATA_W-1:0] rdata;
  } crb_mem_rsp_t;

  // per-sample event counts, zero to two per clock
  typedef logic [1:0] crb_event_t;

  // saturation points inside one carrier of the upconverter
  typedef struct packed {
    crb_event_t gain;
    crb_event_t halfband;
    crb_event_t interp;
  } crb_duc_sat_t;

endpackage
