module crb_solver_work
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_solver_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_idle,
    input  logic          [BASIS_MAX-1:0] i_used,
    input  crb_sfloat_t                   i_lambda,
    input  crb_sfloat_t                   i_damp_floor,
    input  crb_sfloat_t                   i_epsilon,
    input  crb_sfloat_t                   i_sum,
    input  crb_sfloat_t                   i_rmax,
    input  crb_sfloat_t                   i_recip,
    input  logic                          i_load_write,
    input  work_addr_t                    i_load_addr,
    input  crb_scomplex_t                 i_load_data,
    input  logic                          i_load_cross,
    input  idx_t                          i_load_cross_index,
    input  crb_scomplex_t                 i_load_cross_value,
    input  logic                          i_work_re,
    input  work_addr_t                    i_work_raddr,
    input  logic                          i_operand_valid,
    input  op_kind_t                      i_operand_kind,
    input  idx_t                          i_operand_row,
    input  idx_t                          i_operand_col,
    input  op_desc_t                      i_result,
    input  logic                          i_pivot_valid,
    input  idx_t                          i_pivot_step,
    input  logic                          i_rsqrt_take,
    input  idx_t                          i_step,
    output crb_scomplex_t                 o_vec             [BASIS_MAX],
    output crb_sfloat_t                   o_norm,
    output logic                          o_pivot_fail,
    output logic                          o_overflow
);

  localparam int N = BASIS_MAX;
  localparam int CPX_W = 2 * SF_W;
  localparam int BANK_WORDS = 128;
  localparam int BANK_W = 64;
  localparam int SIDE_W = CPX_W - BANK_W;
  localparam int BANKS = 3;
  localparam int BANK_SEL_W = $clog2(BANKS);

  // working memory, upper bits in macros and the rest in a small array
  logic                           work_we;
  work_addr_t                     work_waddr;
  crb_scomplex_t                  work_wdata;
  logic          [    BANK_W-1:0] bank_rdata   [BANKS];
  logic          [    SIDE_W-1:0] side_rdata;
  logic          [BANK_SEL_W-1:0] bank_sel_r;
  crb_scomplex_t                  work_rdata_r;
  work_addr_t                     work_raddr;
  logic                           work_read;
  logic                           work_write;

  assign work_raddr = i_work_raddr;

  // the pipelines hold random state until the first reset clock
  assign work_read  = i_work_re && i_rst_n;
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
    bank_sel_r   <= work_raddr[WORK_ADDR_W-1-:BANK_SEL_W];
    work_rdata_r <= {bank_rdata[bank_sel_r], side_rdata};
  end

  // operands
  crb_scomplex_t column_r    [N+1];
  crb_scomplex_t work_vec_r  [  N];
  crb_sfloat_t   recip_sqrt_r[  N];
  crb_scomplex_t norm_r;
  crb_sfloat_t   mean_r;
  crb_sfloat_t   lambda_r;
  crb_sfloat_t   dmax_r;
  crb_sfloat_t   thr_r;
  crb_scomplex_t mac_a;
  crb_scomplex_t mac_b;
  crb_scomplex_t mac_acc;
  logic          mac_conj;
  logic          mac_negate;

  always_comb begin
    mac_a      = '0;
    mac_b      = '0;
    mac_acc    = '0;
    mac_conj   = 1'b0;
    mac_negate = 1'b0;
    case (i_operand_kind)
      OP_DAMP: begin
        mac_a   = real_value(lambda_r);
        mac_b   = real_value(SF_ONE);
        mac_acc = work_rdata_r;
      end
      OP_NORM: begin
        mac_a    = work_vec_r[i_operand_row];
        mac_b    = work_vec_r[i_operand_row];
        mac_acc  = norm_r;
        mac_conj = 1'b1;
      end
      OP_SCALE: begin
        mac_a = work_rdata_r;
        mac_b = real_value(recip_sqrt_r[i_operand_col]);
      end
      OP_UPDATE: begin
        mac_a      = column_r[i_operand_row];
        mac_b      = column_r[i_operand_col];
        mac_acc    = work_rdata_r;
        mac_conj   = 1'b1;
        mac_negate = 1'b1;
      end
      OP_BSCALE: begin
        mac_a = work_vec_r[i_operand_row];
        mac_b = real_value(recip_sqrt_r[i_operand_row]);
      end
      OP_BUPDATE: begin
        mac_a      = work_vec_r[i_operand_row];
        mac_b      = work_rdata_r;
        mac_acc    = work_vec_r[i_operand_col];
        mac_conj   = 1'b1;
        mac_negate = 1'b1;
      end
      OP_MEAN: begin
        mac_a = real_value(i_sum);
        mac_b = real_value(i_recip);
      end
      OP_LAMBDA: begin
        mac_a   = real_value(i_lambda);
        mac_b   = real_value(mean_r);
        mac_acc = real_value(i_damp_floor);
      end
      OP_DMAX: begin
        mac_a   = real_value(lambda_r);
        mac_b   = real_value(SF_ONE);
        mac_acc = real_value(i_rmax);
      end
      default: begin
        mac_a = real_value(i_epsilon);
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
      .i_valid   (i_operand_valid),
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
  logic result_ram;

  assign result_ram = i_result.valid &&
      (i_result.kind == OP_DAMP || i_result.kind == OP_SCALE || i_result.kind == OP_UPDATE);

  always_comb begin
    work_we    = 1'b0;
    work_waddr = i_result.addr;
    work_wdata = mac_result;
    if (i_load_write) begin
      work_we    = 1'b1;
      work_waddr = i_load_addr;
      work_wdata = i_load_data;
    end else if (result_ram) begin
      work_we = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_result.valid && i_result.kind == OP_SCALE) begin
      column_r[i_result.row] <= mac_result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_cross) begin
      work_vec_r[i_load_cross_index] <= i_load_cross_value;
    end else if (i_result.valid) begin
      case (i_result.kind)
        OP_SCALE: begin
          if (i_result.row == idx_t'(N)) begin
            work_vec_r[i_result.col] <= conjugate(mac_result);
          end
        end
        OP_BSCALE:  work_vec_r[i_result.row] <= mac_result;
        OP_BUPDATE: work_vec_r[i_result.col] <= mac_result;
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_idle) begin
      norm_r <= '0;
    end else if (i_result.valid) begin
      case (i_result.kind)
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
  crb_sfloat_t pivot;
  logic        pivot_check;
  logic        pivot_bad;
  logic        pivot_fail_r;
  logic        overflow_r;
  crb_sfloat_t recip_sqrt;
  logic        recip_sqrt_valid;

  assign pivot       = work_rdata_r.re;
  assign pivot_check = i_pivot_valid && i_used[i_pivot_step];
  assign pivot_bad   = pivot.exp == '0 || pivot.sign || less(pivot, thr_r);

  always_ff @(posedge i_clk) begin
    if (i_idle) begin
      pivot_fail_r <= 1'b0;
      overflow_r   <= 1'b0;
    end else begin
      if (pivot_check && pivot_bad) begin
        pivot_fail_r <= 1'b1;
      end
      if (mac_overflow && i_result.valid) begin
        overflow_r <= 1'b1;
      end
    end
  end

  crb_solver_rsqrt u_rsqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_pivot_valid),
      .i_exp  (pivot.exp),
      .i_frac (pivot.frac),
      .o_valid(recip_sqrt_valid),
      .o_recip(recip_sqrt)
  );

  always_ff @(posedge i_clk) begin
    if (i_rsqrt_take) begin
      recip_sqrt_r[i_step] <= recip_sqrt;
    end
  end

  // outputs
  assign o_vec        = work_vec_r;
  assign o_norm       = norm_r.re;
  assign o_pivot_fail = pivot_fail_r;
  assign o_overflow   = overflow_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_write_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_load_write && result_ram))
  else $error("crb_solver_work: load and result writes in one clock");

  a_mac_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mac_valid == i_result.valid)
  else $error("crb_solver_work: multiply-accumulate result out of step");

  a_rsqrt_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsqrt_take |-> recip_sqrt_valid)
  else $error("crb_solver_work: reciprocal square root not ready");

  logic pivot_nonpositive_r;

  always_ff @(posedge i_clk) begin
    if (i_idle) begin
      pivot_nonpositive_r <= 1'b0;
    end else if (pivot_check && (pivot.exp == '0 || pivot.sign)) begin
      pivot_nonpositive_r <= 1'b1;
    end
  end

  a_pivot_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pivot_nonpositive_r |-> pivot_fail_r || overflow_r)
  else $error("crb_solver_work: a pivot was not positive without the pivot flag");
`endif
  // verilog_format: on

endmodule
