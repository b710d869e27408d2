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
  localparam int COUNT_GROUP = 8;
  localparam int COUNT_GROUPS = 3;
  localparam int COUNT_PART_W = $clog2(COUNT_GROUP + 1);

  // control state
  logic            [BASIS_MAX-1:0] used_r;
  crb_solver_cfg_t                 cfg_r;
  logic                            done_r;
  logic                            busy;
  logic                            loading;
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
      .i_start       (!busy && i_start),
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
  logic        [COUNT_PART_W-1:0] count_part_r[COUNT_GROUPS];
  logic        [       IDX_W-1:0] count_r;
  crb_sfloat_t                    recip_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < COUNT_GROUPS; g++) begin
      count_part_r[g] <= COUNT_PART_W'($countones(used_r[COUNT_GROUP*g+:COUNT_GROUP]));
    end
    count_r <= IDX_W'(count_part_r[0]) + IDX_W'(count_part_r[1]) + IDX_W'(count_part_r[2]);
    recip_r <= count_recip(count_r);
  end

  // schedule and operation issue
  logic       work_re;
  work_addr_t work_raddr;
  logic       operand_valid;
  op_kind_t   operand_kind;
  idx_t       operand_row;
  idx_t       operand_col;
  op_desc_t   result;
  logic       pivot_valid;
  idx_t       pivot_step;
  logic       rsqrt_take;
  idx_t       step;

  crb_solver_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_used         (used_r),
      .o_busy         (busy),
      .o_loading      (loading),
      .o_finish       (finish),
      .o_work_re      (work_re),
      .o_work_raddr   (work_raddr),
      .o_operand_valid(operand_valid),
      .o_operand_kind (operand_kind),
      .o_operand_row  (operand_row),
      .o_operand_col  (operand_col),
      .o_result       (result),
      .o_pivot_valid  (pivot_valid),
      .o_pivot_step   (pivot_step),
      .o_rsqrt_take   (rsqrt_take),
      .o_step         (step)
  );

  // working memory, operands and solution vector
  crb_scomplex_t work_vec   [N];
  crb_sfloat_t   norm;
  logic          pivot_fail;
  logic          overflow;

  crb_solver_work u_work (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_idle            (!busy),
      .i_used            (used_r),
      .i_lambda          (cfg_r.lambda),
      .i_damp_floor      (cfg_r.damp_floor),
      .i_epsilon         (cfg_r.epsilon),
      .i_sum             (sum_float_r),
      .i_rmax            (rmax_r),
      .i_recip           (recip_r),
      .i_load_write      (load_write),
      .i_load_addr       (load_addr),
      .i_load_data       (load_data),
      .i_load_cross      (load_cross),
      .i_load_cross_index(load_cross_index),
      .i_load_cross_value(load_cross_value),
      .i_work_re         (work_re),
      .i_work_raddr      (work_raddr),
      .i_operand_valid   (operand_valid),
      .i_operand_kind    (operand_kind),
      .i_operand_row     (operand_row),
      .i_operand_col     (operand_col),
      .i_result          (result),
      .i_pivot_valid     (pivot_valid),
      .i_pivot_step      (pivot_step),
      .i_rsqrt_take      (rsqrt_take),
      .i_step            (step),
      .o_vec             (work_vec),
      .o_norm            (norm),
      .o_pivot_fail      (pivot_fail),
      .o_overflow        (overflow)
  );

  // settings copied at start
  always_ff @(posedge i_clk) begin
    if (!busy && i_start) begin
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
  assign norm_empty = norm.exp == '0;
  assign ill.no_signal = rmax_empty || less(rmax_r, cfg_r.diag_floor);
  assign ill.no_cross = norm_empty || less(norm, cfg_r.cross_floor);
  assign ill.pivot = pivot_fail || overflow;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (!busy && i_start)) begin
      o_ill <= '0;
      for (int j = 0; j < N; j++) begin
        o_coef[j] <= '0;
      end
    end else if (finish) begin
      o_ill <= ill;
      for (int j = 0; j < N; j++) begin
        o_coef[j] <= (ill == '0 && used_r[j]) ? work_vec[j] : '0;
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
  assign o_busy = busy;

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
    o_prob_rd_en |-> o_busy && loading)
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

`endif
  // verilog_format: on

endmodule
