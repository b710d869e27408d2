module crb_solver
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_solver_table_pkg::*;
  import crb_solver_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_start,
    input  logic            [  BASIS_MAX-1:0] i_used,
    input  crb_solver_cfg_t                   i_cfg,
    output logic                              o_prob_rd_en,
    output logic            [PROB_ADDR_W-1:0] o_prob_rd_addr,
    input  crb_prob_entry_t                   i_prob_rd_data,
    output logic                              o_busy,
    output logic                              o_done,
    output crb_ill_t                          o_ill,
    output crb_scomplex_t                     o_coef        [BASIS_MAX]
);

  localparam int N = BASIS_MAX;
  localparam int IDX_W = BASIS_IDX_W;
  localparam int CLOCK_W = 9;
  localparam int STEP_CLOCK_W = 9;
  localparam int CPX_W = 2 * SF_W;
  localparam int BANK_WORDS = 128;
  localparam int BANK_W = 64;
  localparam int SIDE_W = CPX_W - BANK_W;
  localparam int BANKS = 3;

  // fixed schedule, in clocks
  localparam int LOAD_READS = PROB_ENTRIES;
  localparam int OP_LATENCY = 20;
  localparam int OP_STAGE = 2;
  localparam int FLOP_GAP = OP_LATENCY - OP_STAGE + 1;
  localparam int RAM_GAP = OP_LATENCY + 1;
  localparam int PREP_FIRST = 33;
  localparam int DAMP_FIRST = LOAD_READS + 1;
  localparam int FACTOR_FIRST = DAMP_FIRST + N;
  localparam int RSQRT_READY = 25;
  localparam int SCALE_FIRST = 24;
  localparam int LAST_STEP_LENGTH = SCALE_FIRST + FLOP_GAP;
  localparam int DONE_CLOCK = OP_LATENCY + 1;

  typedef logic [STEP_CLOCK_W-1:0] step_clock_t;

  typedef step_clock_t step_table_t[N];

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int update_count(input int j);
    return (N - j) * (N + 1 - j) / 2 - 1;
  endfunction

  function automatic step_table_t update_first_table();
    step_table_t table_out;
    for (int j = 0; j < N; j++) begin
      table_out[j] = step_clock_t'(SCALE_FIRST + max_int(FLOP_GAP, N - j));
    end
    return table_out;
  endfunction

  function automatic step_table_t update_end_table();
    step_table_t table_out;
    for (int j = 0; j < N; j++) begin
      table_out[j] = step_clock_t'(SCALE_FIRST + max_int(FLOP_GAP, N - j) + update_count(j));
    end
    return table_out;
  endfunction

  function automatic int step_length(input int j);
    return SCALE_FIRST + max_int(FLOP_GAP, N - j) + max_int(update_count(j), RAM_GAP);
  endfunction

  function automatic step_table_t step_last_table();
    step_table_t table_out;
    for (int j = 0; j < N - 1; j++) begin
      table_out[j] = step_clock_t'(step_length(j) - 1);
    end
    table_out[N-1] = step_clock_t'(LAST_STEP_LENGTH - 1);
    return table_out;
  endfunction

  function automatic step_table_t back_last_table();
    step_table_t table_out;
    table_out[0] = step_clock_t'(DONE_CLOCK);
    for (int i = 1; i < N; i++) begin
      table_out[i] = step_clock_t'(FLOP_GAP + max_int(FLOP_GAP, i) - 1);
    end
    return table_out;
  endfunction

  localparam step_table_t UPDATE_FIRST = update_first_table();
  localparam step_table_t UPDATE_END = update_end_table();
  localparam step_table_t STEP_LAST = step_last_table();
  localparam step_table_t BACK_LAST = back_last_table();

  typedef enum logic [1:0] {
    S_IDLE,
    S_LOAD,
    S_FACTOR,
    S_BACK
  } state_t;

  typedef enum logic [3:0] {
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

  // control state
  state_t                          state_r;
  logic            [  CLOCK_W-1:0] clock_r;
  idx_t                            step_r;
  step_clock_t                     step_clock_r;
  logic            [BASIS_MAX-1:0] used_r;
  crb_solver_cfg_t                 cfg_r;
  logic                            done_r;
  logic                            finish;

  // problem load
  logic                            load_write;
  work_addr_t                      load_addr;
  crb_scomplex_t                   load_data;
  logic                            load_cross;
  idx_t                            load_cross_index;
  crb_scomplex_t                   load_cross_value;
  crb_sfloat_t                     sum_float_r;
  crb_sfloat_t                     rmax_r;

  crb_solver_load u_load (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (state_r == S_IDLE && i_start),
      .i_used        (used_r),
      .o_prob_rd_en  (o_prob_rd_en),
      .o_prob_rd_addr(o_prob_rd_addr),
      .i_prob_rd_data(i_prob_rd_data),
      .o_write       (load_write),
      .o_write_addr  (load_addr),
      .o_write_data  (load_data),
      .o_cross       (load_cross),
      .o_cross_index (load_cross_index),
      .o_cross_value (load_cross_value),
      .o_sum         (sum_float_r),
      .o_rmax        (rmax_r)
  );

  // used count and its reciprocal
  logic        [      3:0] count_part_r[3];
  logic        [IDX_W-1:0] count_r;
  crb_sfloat_t             recip_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < 3; g++) begin
      count_part_r[g] <= 4'($countones(used_r[8*g+:8]));
    end
    count_r <= IDX_W'(count_part_r[0]) + IDX_W'(count_part_r[1]) + IDX_W'(count_part_r[2]);
    recip_r <= count_recip(count_r);
  end

  // working memory, upper bits in macros and the rest in a small array
  logic                       work_re;
  work_addr_t                 work_raddr;
  logic                       work_we;
  work_addr_t                 work_waddr;
  crb_scomplex_t              work_wdata;
  logic          [BANK_W-1:0] bank_rdata   [BANKS];
  logic          [SIDE_W-1:0] side_rdata;
  logic          [       1:0] bank_sel_r;
  crb_scomplex_t              work_rdata_r;
  logic                       work_read;
  logic                       work_write;

  // the pipelines hold random state until the first reset clock
  assign work_read  = work_re && i_rst_n;
  assign work_write = work_we && i_rst_n;

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    crb_ram_1r1w #(
        .WORDS(BANK_WORDS),
        .WIDTH(BANK_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_re   (work_read && work_raddr[WORK_ADDR_W-1-:2] == 2'(k)),
        .i_raddr(work_raddr[WORK_ADDR_W-3:0]),
        .o_rdata(bank_rdata[k]),
        .i_we   (work_write && work_waddr[WORK_ADDR_W-1-:2] == 2'(k)),
        .i_waddr(work_waddr[WORK_ADDR_W-3:0]),
        .i_wdata(work_wdata[CPX_W-1-:BANK_W]),
        .i_wmask('1)
    );
  end

  crb_ram_1r1w #(
      .WORDS(BANKS * BANK_WORDS),
      .WIDTH(SIDE_W)
  ) u_side (
      .i_clk  (i_clk),
      .i_re   (work_read),
      .i_raddr(work_raddr),
      .o_rdata(side_rdata),
      .i_we   (work_write),
      .i_waddr(work_waddr),
      .i_wdata(work_wdata[SIDE_W-1:0]),
      .i_wmask('1)
  );

  always_ff @(posedge i_clk) begin
    bank_sel_r   <= work_raddr[WORK_ADDR_W-1-:2];
    work_rdata_r <= {bank_rdata[bank_sel_r], side_rdata};
  end

  // operation issue
  op_desc_t    issue;
  logic        pivot_read;
  idx_t        scale_row_r;
  work_addr_t  scale_addr_r;
  idx_t        update_row_r;
  idx_t        update_col_r;
  work_addr_t  update_addr_r;
  idx_t        back_col_r;
  logic        in_scale;
  logic        in_update;
  logic        in_back_update;
  step_clock_t step_last;
  idx_t        damp_index;
  logic        damp_clock;

  assign in_scale = state_r == S_FACTOR && step_clock_r >= step_clock_t'(SCALE_FIRST) &&
      step_clock_r < step_clock_t'(SCALE_FIRST + N) - step_clock_t'(step_r);
  assign in_update = state_r == S_FACTOR && step_clock_r >= UPDATE_FIRST[step_r] &&
      step_clock_r < UPDATE_END[step_r];
  assign in_back_update = state_r == S_BACK && step_clock_r >= step_clock_t'(FLOP_GAP) &&
      step_clock_r < step_clock_t'(FLOP_GAP) + step_clock_t'(step_r);
  assign pivot_read = state_r == S_FACTOR && step_clock_r == '0;
  assign damp_clock = clock_r >= CLOCK_W'(DAMP_FIRST);
  assign damp_index = idx_t'(clock_r - CLOCK_W'(DAMP_FIRST));

  always_comb begin
    issue      = '0;
    issue.kind = OP_DAMP;
    work_re    = 1'b0;
    work_raddr = '0;
    case (state_r)
      S_LOAD: begin
        if (damp_clock) begin
          issue.valid = used_r[damp_index];
          issue.kind  = OP_DAMP;
          issue.row   = damp_index;
          issue.addr  = COL_BASE[damp_index];
          work_re     = 1'b1;
          work_raddr  = COL_BASE[damp_index];
        end else if (clock_r == CLOCK_W'(PREP_FIRST)) begin
          issue.valid = 1'b1;
          issue.kind  = OP_MEAN;
        end else if (clock_r == CLOCK_W'(PREP_FIRST + FLOP_GAP)) begin
          issue.valid = 1'b1;
          issue.kind  = OP_LAMBDA;
        end else if (clock_r == CLOCK_W'(PREP_FIRST + 2 * FLOP_GAP)) begin
          issue.valid = 1'b1;
          issue.kind  = OP_DMAX;
        end else if (clock_r == CLOCK_W'(PREP_FIRST + 3 * FLOP_GAP)) begin
          issue.valid = 1'b1;
          issue.kind  = OP_THR;
        end
      end
      S_FACTOR: begin
        if (pivot_read) begin
          work_re    = 1'b1;
          work_raddr = COL_BASE[step_r];
        end else if (step_clock_r == step_clock_t'(1)) begin
          issue.valid = 1'b1;
          issue.kind  = OP_NORM;
          issue.row   = step_r;
        end else if (in_scale) begin
          issue.valid = 1'b1;
          issue.kind  = OP_SCALE;
          issue.row   = scale_row_r;
          issue.col   = step_r;
          issue.addr  = scale_addr_r;
          work_re     = 1'b1;
          work_raddr  = scale_addr_r;
        end else if (in_update) begin
          issue.valid = 1'b1;
          issue.kind  = OP_UPDATE;
          issue.row   = update_row_r;
          issue.col   = update_col_r;
          issue.addr  = update_addr_r;
          work_re     = 1'b1;
          work_raddr  = update_addr_r;
        end
      end
      S_BACK: begin
        if (step_clock_r == '0) begin
          issue.valid = 1'b1;
          issue.kind  = OP_BSCALE;
          issue.row   = step_r;
        end else if (in_back_update) begin
          issue.valid = 1'b1;
          issue.kind  = OP_BUPDATE;
          issue.row   = step_r;
          issue.col   = back_col_r;
          work_re     = 1'b1;
          work_raddr  = work_addr(step_r, back_col_r);
        end
      end
      default: begin
      end
    endcase
  end

  // sequence of phases and steps
  assign step_last = (state_r == S_FACTOR) ? STEP_LAST[step_r] : BACK_LAST[step_r];
  assign finish = state_r == S_BACK && step_r == '0 && step_clock_r == step_clock_t'(DONE_CLOCK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      clock_r      <= '0;
      step_r       <= '0;
      step_clock_r <= '0;
    end else begin
      case (state_r)
        S_IDLE: begin
          clock_r <= CLOCK_W'(1);
          if (i_start) begin
            state_r <= S_LOAD;
          end
        end
        S_LOAD: begin
          clock_r <= clock_r + CLOCK_W'(1);
          if (clock_r == CLOCK_W'(FACTOR_FIRST - 1)) begin
            state_r      <= S_FACTOR;
            step_r       <= '0;
            step_clock_r <= '0;
          end
        end
        S_FACTOR: begin
          if (step_clock_r == step_last) begin
            step_clock_r <= '0;
            if (step_r == idx_t'(N - 1)) begin
              state_r <= S_BACK;
            end else begin
              step_r <= step_r + idx_t'(1);
            end
          end else begin
            step_clock_r <= step_clock_r + step_clock_t'(1);
          end
        end
        default: begin
          if (finish) begin
            state_r <= S_IDLE;
          end else if (step_clock_r == step_last) begin
            step_clock_r <= '0;
            step_r       <= step_r - idx_t'(1);
          end else begin
            step_clock_r <= step_clock_r + step_clock_t'(1);
          end
        end
      endcase
    end
  end

  // walk counters of the scale, update and back substitution streams
  always_ff @(posedge i_clk) begin
    if (state_r != S_FACTOR || step_clock_r == step_last) begin
      scale_row_r <= (state_r == S_FACTOR) ? step_r + idx_t'(2) : idx_t'(1);
      scale_addr_r  <= (state_r == S_FACTOR) ? COL_BASE[step_r+idx_t'(1)] + work_addr_t'(1) :
          work_addr_t'(1);
      update_row_r <= (state_r == S_FACTOR) ? step_r + idx_t'(2) : idx_t'(1);
      update_col_r <= (state_r == S_FACTOR) ? step_r + idx_t'(2) : idx_t'(1);
      update_addr_r <= (state_r == S_FACTOR) ? COL_BASE[step_r+idx_t'(2)] : COL_BASE[1];
    end else begin
      if (in_scale) begin
        scale_row_r  <= scale_row_r + idx_t'(1);
        scale_addr_r <= scale_addr_r + work_addr_t'(1);
      end
      if (in_update) begin
        update_addr_r <= update_addr_r + work_addr_t'(1);
        if (update_row_r == idx_t'(N)) begin
          update_col_r <= update_col_r + idx_t'(1);
          update_row_r <= update_col_r + idx_t'(1);
        end else begin
          update_row_r <= update_row_r + idx_t'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r != S_BACK) begin
      back_col_r <= idx_t'(N - 2);
    end else if (step_clock_r == step_last) begin
      back_col_r <= step_r - idx_t'(2);
    end else if (in_back_update) begin
      back_col_r <= back_col_r - idx_t'(1);
    end
  end

  // operation pipeline beside the multiply-accumulate unit
  op_desc_t op_r[OP_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < OP_LATENCY; d++) begin
        op_r[d].valid <= 1'b0;
      end
    end else begin
      op_r[0].valid <= issue.valid;
      for (int d = 1; d < OP_LATENCY; d++) begin
        op_r[d].valid <= op_r[d-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    op_r[0].kind <= issue.kind;
    op_r[0].row  <= issue.row;
    op_r[0].col  <= issue.col;
    op_r[0].addr <= issue.addr;
    for (int d = 1; d < OP_LATENCY; d++) begin
      op_r[d].kind <= op_r[d-1].kind;
      op_r[d].row  <= op_r[d-1].row;
      op_r[d].col  <= op_r[d-1].col;
      op_r[d].addr <= op_r[d-1].addr;
    end
  end

  // operands
  crb_scomplex_t column_r      [N+1];
  crb_scomplex_t work_vec_r    [  N];
  crb_sfloat_t   recip_sqrt_r  [  N];
  crb_scomplex_t norm_r;
  crb_sfloat_t   mean_r;
  crb_sfloat_t   lambda_r;
  crb_sfloat_t   dmax_r;
  crb_sfloat_t   thr_r;
  op_kind_t      operand_kind;
  idx_t          operand_row;
  idx_t          operand_col;
  logic          operand_valid;
  crb_scomplex_t mac_a;
  crb_scomplex_t mac_b;
  crb_scomplex_t mac_acc;
  logic          mac_conj;
  logic          mac_negate;

  assign operand_valid = op_r[OP_STAGE-1].valid;
  assign operand_kind  = op_r[OP_STAGE-1].kind;
  assign operand_row   = op_r[OP_STAGE-1].row;
  assign operand_col   = op_r[OP_STAGE-1].col;

  always_comb begin
    mac_a      = '0;
    mac_b      = '0;
    mac_acc    = '0;
    mac_conj   = 1'b0;
    mac_negate = 1'b0;
    case (operand_kind)
      OP_DAMP: begin
        mac_a   = real_value(lambda_r);
        mac_b   = real_value(SF_ONE);
        mac_acc = work_rdata_r;
      end
      OP_NORM: begin
        mac_a    = work_vec_r[operand_row];
        mac_b    = work_vec_r[operand_row];
        mac_acc  = norm_r;
        mac_conj = 1'b1;
      end
      OP_SCALE: begin
        mac_a = work_rdata_r;
        mac_b = real_value(recip_sqrt_r[operand_col]);
      end
      OP_UPDATE: begin
        mac_a      = column_r[operand_row];
        mac_b      = column_r[operand_col];
        mac_acc    = work_rdata_r;
        mac_conj   = 1'b1;
        mac_negate = 1'b1;
      end
      OP_BSCALE: begin
        mac_a = work_vec_r[operand_row];
        mac_b = real_value(recip_sqrt_r[operand_row]);
      end
      OP_BUPDATE: begin
        mac_a      = work_vec_r[operand_row];
        mac_b      = work_rdata_r;
        mac_acc    = work_vec_r[operand_col];
        mac_conj   = 1'b1;
        mac_negate = 1'b1;
      end
      OP_MEAN: begin
        mac_a = real_value(sum_float_r);
        mac_b = real_value(recip_r);
      end
      OP_LAMBDA: begin
        mac_a   = real_value(cfg_r.lambda);
        mac_b   = real_value(mean_r);
        mac_acc = real_value(cfg_r.damp_floor);
      end
      OP_DMAX: begin
        mac_a   = real_value(lambda_r);
        mac_b   = real_value(SF_ONE);
        mac_acc = real_value(rmax_r);
      end
      default: begin
        mac_a = real_value(cfg_r.epsilon);
        mac_b = real_value(dmax_r);
      end
    endcase
  end

  crb_scomplex_t mac_result;
  logic          mac_valid;
  logic          mac_overflow;

  crb_solver_cmac u_cmac (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (operand_valid),
      .i_a       (mac_a),
      .i_b       (mac_b),
      .i_acc     (mac_acc),
      .i_conj    (mac_conj),
      .i_negate  (mac_negate),
      .o_valid   (mac_valid),
      .o_result  (mac_result),
      .o_overflow(mac_overflow)
  );

  // results
  op_desc_t result_op;
  logic     result_ram;

  assign result_op = op_r[OP_LATENCY-1];
  assign result_ram = result_op.valid &&
      (result_op.kind == OP_DAMP || result_op.kind == OP_SCALE || result_op.kind == OP_UPDATE);

  always_comb begin
    work_we    = 1'b0;
    work_waddr = result_op.addr;
    work_wdata = mac_result;
    if (load_write) begin
      work_we    = 1'b1;
      work_waddr = load_addr;
      work_wdata = load_data;
    end else if (result_ram) begin
      work_we = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_op.valid && result_op.kind == OP_SCALE) begin
      column_r[result_op.row] <= mac_result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_cross) begin
      work_vec_r[load_cross_index] <= load_cross_value;
    end else if (result_op.valid) begin
      case (result_op.kind)
        OP_SCALE: begin
          if (result_op.row == idx_t'(N)) begin
            work_vec_r[result_op.col] <= conjugate(mac_result);
          end
        end
        OP_BSCALE:  work_vec_r[result_op.row] <= mac_result;
        OP_BUPDATE: work_vec_r[result_op.col] <= mac_result;
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE) begin
      norm_r <= '0;
    end else if (result_op.valid) begin
      case (result_op.kind)
        OP_NORM:   norm_r <= mac_result;
        OP_MEAN:   mean_r <= mac_result.re;
        OP_LAMBDA: lambda_r <= mac_result.re;
        OP_DMAX:   dmax_r <= mac_result.re;
        OP_THR:    thr_r <= mac_result.re;
        default: begin
        end
      endcase
    end
  end

  // pivots and their reciprocal square roots
  logic        [OP_STAGE-1:0] pivot_r;
  idx_t                       pivot_step_r        [OP_STAGE];
  crb_sfloat_t                pivot;
  logic                       pivot_check;
  logic                       pivot_bad;
  logic                       pivot_fail_r;
  logic                       pivot_nonpositive_r;
  logic                       overflow_r;
  crb_sfloat_t                recip_sqrt;
  logic                       recip_sqrt_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pivot_r <= '0;
    end else begin
      pivot_r <= {pivot_r[OP_STAGE-2:0], pivot_read};
    end
  end

  always_ff @(posedge i_clk) begin
    pivot_step_r[0] <= step_r;
    for (int d = 1; d < OP_STAGE; d++) begin
      pivot_step_r[d] <= pivot_step_r[d-1];
    end
  end

  assign pivot       = work_rdata_r.re;
  assign pivot_check = pivot_r[OP_STAGE-1] && used_r[pivot_step_r[OP_STAGE-1]];
  assign pivot_bad   = pivot.exp == '0 || pivot.sign || less(pivot, thr_r);

  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE) begin
      pivot_fail_r        <= 1'b0;
      pivot_nonpositive_r <= 1'b0;
      overflow_r          <= 1'b0;
    end else begin
      if (pivot_check && pivot_bad) begin
        pivot_fail_r <= 1'b1;
      end
      if (pivot_check && (pivot.exp == '0 || pivot.sign)) begin
        pivot_nonpositive_r <= 1'b1;
      end
      if (mac_overflow && result_op.valid) begin
        overflow_r <= 1'b1;
      end
    end
  end

  crb_solver_rsqrt u_rsqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pivot_r[OP_STAGE-1]),
      .i_exp  (pivot.exp),
      .i_frac (pivot.frac),
      .o_valid(recip_sqrt_valid),
      .o_recip(recip_sqrt)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == S_FACTOR && step_clock_r == step_clock_t'(RSQRT_READY)) begin
      recip_sqrt_r[step_r] <= recip_sqrt;
    end
  end

  // settings copied at start
  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && i_start) begin
      used_r <= i_used;
      cfg_r  <= i_cfg;
    end
  end

  // flags and coefficient store
  crb_ill_t ill;
  logic     rmax_empty;
  logic     norm_empty;

  // an empty diagonal or cross vector is flagged whatever the floors hold
  assign rmax_empty = count_r == '0 || rmax_r.exp == '0 || rmax_r.sign;
  assign norm_empty = norm_r.re.exp == '0;
  assign ill.no_signal = rmax_empty || less(rmax_r, cfg_r.diag_floor);
  assign ill.no_cross = norm_empty || less(norm_r.re, cfg_r.cross_floor);
  assign ill.pivot = pivot_fail_r || overflow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == S_IDLE && i_start)) begin
      o_ill <= '0;
      for (int j = 0; j < N; j++) begin
        o_coef[j] <= '0;
      end
    end else if (finish) begin
      o_ill <= ill;
      for (int j = 0; j < N; j++) begin
        o_coef[j] <= (ill == '0 && used_r[j]) ? work_vec_r[j] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= finish;
    end
  end

  assign o_done = done_r;
  assign o_busy = state_r != S_IDLE;

  // verilog_format: off
`ifndef SYNTHESIS
  function automatic logic store_zero();
    store_zero = 1'b1;
    for (int j = 0; j < N; j++) begin
      if (o_coef[j] != '0) begin
        store_zero = 1'b0;
      end
    end
  endfunction

  function automatic logic unused_zero();
    unused_zero = 1'b1;
    for (int j = 0; j < N; j++) begin
      if (!used_r[j] && o_coef[j] != '0) begin
        unused_zero = 1'b0;
      end
    end
  endfunction

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !o_busy)
  else $error("crb_solver: start while busy");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> !o_busy && $past(o_busy) ##1 !o_done)
  else $error("crb_solver: done is not a single pulse at the end of a solution");

  a_read_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_prob_rd_en |-> o_busy && state_r == S_LOAD)
  else $error("crb_solver: problem memory read outside the load phase");

  a_no_read_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> !o_prob_rd_en)
  else $error("crb_solver: problem memory read after done");

  a_store_zero_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ill != '0 |-> store_zero())
  else $error("crb_solver: coefficients held while flagged");

  a_store_unused_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_busy |-> unused_zero())
  else $error("crb_solver: coefficient of an unused entry is not zero");

  a_pivot_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    finish && !ill.pivot |-> !pivot_nonpositive_r)
  else $error("crb_solver: a pivot was not positive without the pivot flag");

  a_write_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(load_write && result_ram))
  else $error("crb_solver: load and result writes in one clock");

  a_mac_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mac_valid == result_op.valid)
  else $error("crb_solver: multiply-accumulate result out of step");

  a_rsqrt_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_FACTOR && step_clock_r == step_clock_t'(RSQRT_READY) |-> recip_sqrt_valid)
  else $error("crb_solver: reciprocal square root not ready");

`endif
  // verilog_format: on

endmodule
