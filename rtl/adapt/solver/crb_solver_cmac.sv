module crb_solver_cmac
  import crb_adapt_pkg::*;
  import crb_solver_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_valid,
    input  crb_scomplex_t i_a,
    input  crb_scomplex_t i_b,
    input  crb_scomplex_t i_acc,
    input  logic          i_conj,
    input  logic          i_negate,
    output logic          o_valid,
    output crb_scomplex_t o_result,
    output logic          o_overflow
);

  localparam int MUL_LATENCY = 5;
  localparam int ADD_LATENCY = 6;
  localparam int CONJ_DEPTH = MUL_LATENCY + 1;
  localparam int ACC_DEPTH = MUL_LATENCY + ADD_LATENCY + 1;
  localparam int PRODUCTS = 4;

  logic          valid_r;
  crb_scomplex_t a_r;
  crb_scomplex_t b_r;
  logic          conj_r  [CONJ_DEPTH];
  logic          negate_r[ ACC_DEPTH];
  crb_scomplex_t acc_r   [ ACC_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    a_r         <= i_a;
    b_r         <= i_b;
    conj_r[0]   <= i_conj;
    negate_r[0] <= i_negate;
    acc_r[0]    <= i_acc;
    for (int d = 1; d < CONJ_DEPTH; d++) begin
      conj_r[d] <= conj_r[d-1];
    end
    for (int d = 1; d < ACC_DEPTH; d++) begin
      negate_r[d] <= negate_r[d-1];
      acc_r[d]    <= acc_r[d-1];
    end
  end

  // four real products
  crb_sfloat_t                mul_a         [PRODUCTS];
  crb_sfloat_t                mul_b         [PRODUCTS];
  crb_sfloat_t                product       [PRODUCTS];
  logic        [PRODUCTS-1:0] product_valid;
  logic        [PRODUCTS-1:0] product_ovf;

  assign mul_a[0] = a_r.re;
  assign mul_b[0] = b_r.re;
  assign mul_a[1] = a_r.im;
  assign mul_b[1] = b_r.im;
  assign mul_a[2] = a_r.re;
  assign mul_b[2] = b_r.im;
  assign mul_a[3] = a_r.im;
  assign mul_b[3] = b_r.re;

  for (genvar p = 0; p < PRODUCTS; p++) begin : g_product
    crb_solver_fmul u_fmul (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (valid_r),
        .i_a       (mul_a[p]),
        .i_b       (mul_b[p]),
        .o_valid   (product_valid[p]),
        .o_p       (product[p]),
        .o_overflow(product_ovf[p])
    );
  end

  // sums of products, conj(b) moves the signs
  crb_sfloat_t   term_re_b;
  crb_sfloat_t   term_im_b;
  crb_scomplex_t term;
  logic          term_valid;
  logic          term_valid_im;
  logic          term_ovf_re;
  logic          term_ovf_im;
  logic          product_ovf_any;

  assign product_ovf_any = |product_ovf;
  assign term_re_b = conj_r[CONJ_DEPTH-1] ? product[1] : negate(product[1]);
  assign term_im_b = conj_r[CONJ_DEPTH-1] ? negate(product[2]) : product[2];

  crb_solver_fadd u_term_re (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (product_valid[0]),
      .i_a       (product[0]),
      .i_b       (term_re_b),
      .o_valid   (term_valid),
      .o_sum     (term.re),
      .o_overflow(term_ovf_re)
  );

  crb_solver_fadd u_term_im (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (product_valid[0]),
      .i_a       (product[3]),
      .i_b       (term_im_b),
      .o_valid   (term_valid_im),
      .o_sum     (term.im),
      .o_overflow(term_ovf_im)
  );

  // accumulate
  crb_scomplex_t addend;
  logic          acc_ovf_re;
  logic          acc_ovf_im;
  logic          valid_im;

  assign addend.re = negate_r[ACC_DEPTH-1] ? negate(term.re) : term.re;
  assign addend.im = negate_r[ACC_DEPTH-1] ? negate(term.im) : term.im;

  crb_solver_fadd u_acc_re (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (term_valid),
      .i_a       (acc_r[ACC_DEPTH-1].re),
      .i_b       (addend.re),
      .o_valid   (o_valid),
      .o_sum     (o_result.re),
      .o_overflow(acc_ovf_re)
  );

  crb_solver_fadd u_acc_im (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (term_valid),
      .i_a       (acc_r[ACC_DEPTH-1].im),
      .i_b       (addend.im),
      .o_valid   (valid_im),
      .o_sum     (o_result.im),
      .o_overflow(acc_ovf_im)
  );

  // overflow of any stage, aligned with the result
  logic product_ovf_r[2*ADD_LATENCY];
  logic term_ovf_r   [ADD_LATENCY];

  always_ff @(posedge i_clk) begin
    product_ovf_r[0] <= product_ovf_any;
    term_ovf_r[0]    <= term_ovf_re || term_ovf_im;
    for (int d = 1; d < 2 * ADD_LATENCY; d++) begin
      product_ovf_r[d] <= product_ovf_r[d-1];
    end
    for (int d = 1; d < ADD_LATENCY; d++) begin
      term_ovf_r[d] <= term_ovf_r[d-1];
    end
  end

  assign o_overflow = o_valid &&
      (product_ovf_r[2*ADD_LATENCY-1] || term_ovf_r[ADD_LATENCY-1] || acc_ovf_re || acc_ovf_im);

  // verilog_format: off
`ifndef SYNTHESIS
  a_valid_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    product_valid == {PRODUCTS{product_valid[0]}} && term_valid == term_valid_im && o_valid == valid_im)
  else $error("crb_solver_cmac: stages out of step");
`endif
  // verilog_format: on

endmodule
