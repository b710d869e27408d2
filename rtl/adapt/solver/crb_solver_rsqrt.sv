module crb_solver_rsqrt
  import crb_adapt_pkg::*;
  import crb_rsqrt_seed_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic        [ SF_EXP_W-1:0] i_exp,
    input  logic        [SF_FRAC_W-1:0] i_frac,
    output logic                        o_valid,
    output crb_sfloat_t                 o_recip
);

  localparam int X_W = SF_FRAC_W + 2;
  localparam int Y_W = 29;
  localparam int SEED_W = 16;
  localparam int NEWTON_LATENCY = 10;
  localparam int LATENCY = 2 * NEWTON_LATENCY + 3;
  localparam int EXP_DEPTH = LATENCY - 1;
  localparam int SEED_STAGES = 2;
  localparam logic [SF_EXP_W-1:0] EXP_HALF_SUM = SF_EXP_W'(190);

  logic [        X_W-1:0] x_1_r;
  logic [   SF_EXP_W-1:0] exp_r        [EXP_DEPTH];
  logic [        X_W-1:0] x_2_r;
  logic [        Y_W-1:0] seed_2_r;
  logic [SEED_STAGES-1:0] valid_r;
  logic                   first_valid;
  logic [        X_W-1:0] first_x;
  logic [        Y_W-1:0] first_y;
  logic                   second_valid;
  logic [        Y_W-1:0] second_y;
  logic [        X_W-1:0] second_x;
  logic [   SF_EXP_W-1:0] half_exp;

  // odd exponent keeps the significand, even doubles it, result exponent floor((380 - e) / 2)
  assign half_exp = {1'b0, i_exp[SF_EXP_W-1:1]} + SF_EXP_W'(i_exp[0]);

  always_ff @(posedge i_clk) begin
    if (i_exp[0]) begin
      x_1_r <= {2'b01, i_frac};
    end else begin
      x_1_r <= {1'b1, i_frac, 1'b0};
    end
    exp_r[0] <= EXP_HALF_SUM - half_exp;
    for (int d = 1; d < EXP_DEPTH; d++) begin
      exp_r[d] <= exp_r[d-1];
    end
  end

  // seed
  always_ff @(posedge i_clk) begin
    x_2_r    <= x_1_r;
    seed_2_r <= {rsqrt_seed(x_1_r[X_W-1-:8]), (Y_W - SEED_W)'(0)};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[SEED_STAGES-2:0], i_valid};
    end
  end

  // two newton steps
  crb_solver_newton #(
      .X_W(X_W),
      .Y_W(Y_W)
  ) u_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[SEED_STAGES-1]),
      .i_x    (x_2_r),
      .i_y    (seed_2_r),
      .o_valid(first_valid),
      .o_x    (first_x),
      .o_y    (first_y)
  );

  crb_solver_newton #(
      .X_W(X_W),
      .Y_W(Y_W)
  ) u_second (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(first_valid),
      .i_x    (first_x),
      .i_y    (first_y),
      .o_valid(second_valid),
      .o_x    (second_x),
      .o_y    (second_y)
  );

  // the result lies in [2^27, 2^28), so it needs no normalization
  always_ff @(posedge i_clk) begin
    o_recip.sign <= 1'b0;
    o_recip.exp  <= exp_r[EXP_DEPTH-1];
    o_recip.frac <= second_y[SF_FRAC_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= second_valid;
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_x_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    second_valid |-> second_x == $past(first_x, NEWTON_LATENCY))
  else $error("crb_solver_rsqrt: significand out of step with the newton steps");

  a_result_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    second_valid |-> second_y[Y_W-1:SF_FRAC_W] == 2'b01)
  else $error("crb_solver_rsqrt: result outside [2^27, 2^28)");
`endif
  // verilog_format: on

endmodule
