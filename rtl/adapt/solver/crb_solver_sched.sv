module crb_solver_sched
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_solver_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic       [BASIS_MAX-1:0] i_used,
    output logic                       o_busy,
    output logic                       o_loading,
    output logic                       o_finish,
    output logic                       o_work_re,
    output work_addr_t                 o_work_raddr,
    output logic                       o_operand_valid,
    output op_kind_t                   o_operand_kind,
    output idx_t                       o_operand_row,
    output idx_t                       o_operand_col,
    output op_desc_t                   o_result,
    output logic                       o_pivot_valid,
    output idx_t                       o_pivot_step,
    output logic                       o_rsqrt_take,
    output idx_t                       o_step
);

  localparam int N = BASIS_MAX;
  localparam int CLOCK_W = 9;
  localparam int STEP_CLOCK_W = 9;

  // fixed schedule, in clocks
  localparam int LOAD_READS = PROB_ENTRIES;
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

  localparam int STATE_W = 2;

  typedef enum logic [STATE_W-1:0] {
    S_IDLE,
    S_LOAD,
    S_FACTOR,
    S_BACK
  } state_t;

  // control state
  state_t                    state_r;
  logic        [CLOCK_W-1:0] clock_r;
  idx_t                      step_r;
  step_clock_t               step_clock_r;
  logic                      finish;

  // operation issue
  op_desc_t                  issue;
  logic                      work_re;
  work_addr_t                work_raddr;
  logic                      pivot_read;
  idx_t                      scale_row_r;
  work_addr_t                scale_addr_r;
  idx_t                      update_row_r;
  idx_t                      update_col_r;
  work_addr_t                update_addr_r;
  idx_t                      back_col_r;
  idx_t                      walk_row_first;
  logic                      in_scale;
  logic                      in_update;
  logic                      in_back_update;
  step_clock_t               step_last;
  idx_t                      damp_index;
  logic                      damp_clock;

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
    work_re    = 1'b0;
    work_raddr = '0;
    case (state_r)
      S_LOAD: begin
        if (damp_clock) begin
          issue.valid = i_used[damp_index];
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
  assign walk_row_first = (state_r == S_FACTOR) ? step_r + idx_t'(2) : idx_t'(1);

  always_ff @(posedge i_clk) begin
    if (state_r != S_FACTOR || step_clock_r == step_last) begin
      scale_row_r <= walk_row_first;
      scale_addr_r  <= (state_r == S_FACTOR) ? COL_BASE[step_r+idx_t'(1)] + work_addr_t'(1) :
          work_addr_t'(1);
      update_row_r <= walk_row_first;
      update_col_r <= walk_row_first;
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

  // pivot reads, checked when the memory output arrives
  logic [OP_STAGE-1:0] pivot_r;
  idx_t                pivot_step_r[OP_STAGE];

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

  // outputs
  assign o_busy          = state_r != S_IDLE;
  assign o_loading       = state_r == S_LOAD;
  assign o_finish        = finish;
  assign o_work_re       = work_re;
  assign o_work_raddr    = work_raddr;
  assign o_operand_valid = op_r[OP_STAGE-1].valid;
  assign o_operand_kind  = op_r[OP_STAGE-1].kind;
  assign o_operand_row   = op_r[OP_STAGE-1].row;
  assign o_operand_col   = op_r[OP_STAGE-1].col;
  assign o_result        = op_r[OP_LATENCY-1];
  assign o_pivot_valid   = pivot_r[OP_STAGE-1];
  assign o_pivot_step    = pivot_step_r[OP_STAGE-1];
  assign o_rsqrt_take    = state_r == S_FACTOR && step_clock_r == step_clock_t'(RSQRT_READY);
  assign o_step          = step_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_step_within_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {S_FACTOR, S_BACK} |-> step_clock_r <= step_last)
  else $error("crb_solver_sched: step clock past the end of its step");

  a_step_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {S_FACTOR, S_BACK} |-> step_r < idx_t'(N))
  else $error("crb_solver_sched: step outside the basis");

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_IDLE |-> !work_re && !issue.valid)
  else $error("crb_solver_sched: memory read or operation issued while idle");

`endif
  // verilog_format: on

endmodule
