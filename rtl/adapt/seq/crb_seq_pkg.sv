package crb_seq_pkg;

  import crb_pkg::*;
  import crb_adapt_pkg::*;

  localparam int LUT_SAT_COUNT_W = 12;
  localparam int ITER_CLOCKS_W = 32;
  localparam int LEAD_IN_TIMEOUT_W = 24;

  // sequencer modes
  localparam int MODE_W = 2;
  localparam logic [MODE_W-1:0] MODE_CONTINUOUS = 2'd0;
  localparam logic [MODE_W-1:0] MODE_SINGLE = 2'd1;
  localparam logic [MODE_W-1:0] MODE_CAPTURE = 2'd2;

  // rejection reasons, also the counter index
  localparam int REASON_W = 4;
  localparam int NUM_REASONS = 10;
  localparam logic [REASON_W-1:0] REASON_UPLINK = 4'd0;
  localparam logic [REASON_W-1:0] REASON_SWITCH = 4'd1;
  localparam logic [REASON_W-1:0] REASON_GAP = 4'd2;
  localparam logic [REASON_W-1:0] REASON_CLIP = 4'd3;
  localparam logic [REASON_W-1:0] REASON_LOW_POWER = 4'd4;
  localparam logic [REASON_W-1:0] REASON_LOW_PEAK = 4'd5;
  localparam logic [REASON_W-1:0] REASON_GATE = 4'd6;
  localparam logic [REASON_W-1:0] REASON_ALIGN = 4'd7;
  localparam logic [REASON_W-1:0] REASON_ILL = 4'd8;
  localparam logic [REASON_W-1:0] REASON_OVERFLOW = 4'd9;

  // sequencer states, the values read in CRB_ADAPT_STATUS.STATE
  localparam int SEQ_STATE_W = 4;

  typedef enum logic [SEQ_STATE_W-1:0] {
    SEQ_IDLE       = 4'd0,
    SEQ_SETTLE     = 4'd1,
    SEQ_LEAD_IN    = 4'd2,
    SEQ_CAPTURE    = 4'd3,
    SEQ_ALIGN      = 4'd4,
    SEQ_ACCUM      = 4'd5,
    SEQ_SOLVE      = 4'd6,
    SEQ_SYNTH_WAIT = 4'd7,
    SEQ_SYNTH      = 4'd8,
    SEQ_SWAP       = 4'd9,
    SEQ_HOLD       = 4'd10,
    SEQ_CHECK      = 4'd11,
    SEQ_END        = 4'd12,
    SEQ_DRAIN      = 4'd13
  } crb_seq_state_t;

  // step whose done pulse the check clock follows
  localparam int SEQ_STEP_W = 3;

  typedef enum logic [SEQ_STEP_W-1:0] {
    STEP_CAPTURE,
    STEP_ALIGN,
    STEP_ACCUM,
    STEP_SOLVE,
    STEP_SYNTH
  } crb_seq_step_t;

  // settings of block 0x8000
  typedef struct packed {
    logic [MODE_W-1:0]            mode;
    logic                         check_off;
    logic                         obs_override;
    logic [CAP_HOLDOFF_W-1:0]     holdoff;
    logic [CAP_LEAD_IN_W-1:0]     lead_in;
    logic [LEAD_IN_TIMEOUT_W-1:0] lead_in_timeout;
    logic [CAP_OBS_DELAY_W-1:0]   obs_delay;
    logic [SAMPLE_W-2:0]          clip_level;
    logic [CAP_COUNT_W-1:0]       clip_limit;
    logic [POWER_W-1:0]           tx_power_min;
    logic [POWER_W-1:0]           obs_power_min;
    logic [SAMPLE_W-1:0]          peak_min;
    logic [RHO_W-1:0]             rho;
    logic [LUT_SAT_COUNT_W-1:0]   sat_limit;
    crb_solver_cfg_t              solver;
  } crb_seq_cfg_t;

  // events of the sequencer for the register block
  typedef struct packed {
    logic                     finish;
    logic                     swapped;
    logic                     rejected;
    logic                     captured;
    logic [REASON_W-1:0]      reason;
    logic [CHAIN_IDX_W-1:0]   chain;
    logic [ITER_CLOCKS_W-1:0] clocks;
    logic                     capture_figures;
    logic                     align_figures;
    logic                     solve_figures;
    logic                     synth_figures;
    logic                     zero_set;
  } crb_seq_event_t;

endpackage
