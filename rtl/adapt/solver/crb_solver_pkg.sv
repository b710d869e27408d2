package crb_solver_pkg;

  import crb_adapt_pkg::*;

  localparam int SOLVER_ROWS = BASIS_MAX + 1;
  localparam int WORK_ENTRIES = PROB_ENTRIES;
  localparam int WORK_ADDR_W = 9;
  localparam int CONV_LATENCY = 5;
  localparam int LOAD_LATENCY = PROB_RD_LATENCY + 1 + CONV_LATENCY;
  localparam crb_sfloat_t SF_ONE = '{sign: 1'b0, exp: SF_EXP_W'(SF_BIAS), frac: '0};

  typedef logic [WORK_ADDR_W-1:0] work_addr_t;
  typedef logic [BASIS_IDX_W-1:0] idx_t;
  typedef work_addr_t work_addr_table_t[SOLVER_ROWS+1];

  // entry (i, k) of the working matrix sits at COL_BASE[k] + i - k, column by column
  function automatic work_addr_table_t col_base_table();
    work_addr_table_t table_out;
    for (int k = 0; k <= SOLVER_ROWS; k++) begin
      table_out[k] = work_addr_t'(SOLVER_ROWS * k - k * (k - 1) / 2);
    end
    return table_out;
  endfunction

  localparam work_addr_table_t COL_BASE = col_base_table();

  function automatic work_addr_t work_addr(input idx_t row, input idx_t col);
    return COL_BASE[col] + work_addr_t'(row) - work_addr_t'(col);
  endfunction

  function automatic crb_sfloat_t negate(input crb_sfloat_t value);
    negate = value;
    if (value.exp != '0) begin
      negate.sign = ~value.sign;
    end
  endfunction

  function automatic crb_scomplex_t conjugate(input crb_scomplex_t value);
    conjugate.re = value.re;
    conjugate.im = negate(value.im);
  endfunction

  function automatic crb_scomplex_t real_value(input crb_sfloat_t value);
    real_value.re = value;
    real_value.im = '0;
  endfunction

  // exact comparison a < b, a zero exponent is zero
  function automatic logic less(input crb_sfloat_t a, input crb_sfloat_t b);
    logic [SF_EXP_W+SF_FRAC_W-1:0] a_mag;
    logic [SF_EXP_W+SF_FRAC_W-1:0] b_mag;
    logic                          a_neg;
    logic                          b_neg;
    a_mag = (a.exp == '0) ? '0 : {a.exp, a.frac};
    b_mag = (b.exp == '0) ? '0 : {b.exp, b.frac};
    a_neg = a.sign && (a.exp != '0);
    b_neg = b.sign && (b.exp != '0);
    if (a_neg != b_neg) begin
      less = a_neg;
    end else if (a_neg) begin
      less = a_mag > b_mag;
    end else begin
      less = a_mag < b_mag;
    end
  endfunction

  // operation pipeline beside the multiply-accumulate unit
  localparam int OP_LATENCY = 20;
  localparam int OP_STAGE = 2;

  localparam int OP_KIND_W = 4;

  typedef enum logic [OP_KIND_W-1:0] {
    OP_DAMP,
    OP_NORM,
    OP_SCALE,
    OP_UPDATE,
    OP_BSCALE,
    OP_BUPDATE,
    OP_MEAN,
    OP_LAMBDA,
    OP_DMAX,
    OP_THR
  } op_kind_t;

  typedef struct packed {
    logic       valid;
    op_kind_t   kind;
    idx_t       row;
    idx_t       col;
    work_addr_t addr;
  } op_desc_t;

endpackage
