module crb_lut_synth_step
  import crb_pkg::*;
#(
    parameter int NUM_BRANCHES = 12,
    parameter int P_W = 32,
    parameter int COEF_W = 29,
    parameter int U_W = 9
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_flush,
    input  logic                                       i_valid,
    input  logic        [    BRANCH_W-1:0]             i_branch,
    input  logic        [         U_W-1:0]             i_u,
    input  logic signed [         P_W-1:0]             i_p,
    input  logic        [NUM_BRANCHES-1:0][COEF_W-1:0] i_coef,
    output logic                                       o_valid,
    output logic        [    BRANCH_W-1:0]             o_branch,
    output logic        [         U_W-1:0]             o_u,
    output logic signed [         P_W-1:0]             o_p
);

  localparam int HALF_W = P_W / 2;
  localparam int PART_W = HALF_W + U_W + 1;
  localparam int SUM_W = P_W + U_W + 1;
  localparam logic [U_W-1:0] ROUND = U_W'(1) << (U_W - 1);
  localparam int STAGES = 3;

  logic                       valid_r  [STAGES];
  logic        [BRANCH_W-1:0] branch_r [STAGES];
  logic        [     U_W-1:0] u_r      [STAGES];
  logic        [  PART_W-1:0] low_1_r;
  logic signed [  PART_W-1:0] high_1_r;
  logic signed [   SUM_W-1:0] sum_2_r;
  logic signed [     P_W-1:0] p_3_r;
  logic signed [  COEF_W-1:0] coef;
  logic signed [   SUM_W-1:0] addend;
  logic signed [   SUM_W-1:0] total;

  // partial products
  always_ff @(posedge i_clk) begin
    low_1_r  <= PART_W'(i_p[HALF_W-1:0] * i_u);
    high_1_r <= $signed(i_p[P_W-1:HALF_W]) * $signed({1'b0, i_u});
  end

  always_ff @(posedge i_clk) begin
    sum_2_r <= (SUM_W'(high_1_r) <<< HALF_W) + SUM_W'($signed({1'b0, low_1_r}));
  end

  // the rounding half of 512 sits below the coefficient, so it is no extra add
  always_comb begin
    coef = i_coef[0];
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (32'(branch_r[1]) == b) coef = i_coef[b];
    end
    addend = SUM_W'($signed({coef, ROUND}));
    total  = sum_2_r + addend;
  end

  always_ff @(posedge i_clk) begin
    p_3_r <= P_W'(total >>> U_W);
  end

  // control pipe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int s = 0; s < STAGES; s++) valid_r[s] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
      valid_r[1] <= valid_r[0];
      valid_r[2] <= valid_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    branch_r[0] <= i_branch;
    branch_r[1] <= branch_r[0];
    branch_r[2] <= branch_r[1];
    u_r[0]      <= i_u;
    u_r[1]      <= u_r[0];
    u_r[2]      <= u_r[1];
  end

  assign o_valid  = valid_r[STAGES-1];
  assign o_branch = branch_r[STAGES-1];
  assign o_u      = u_r[STAGES-1];
  assign o_p      = p_3_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_result_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[1] |-> (total[SUM_W-1:U_W+P_W-1] == '0) || (total[SUM_W-1:U_W+P_W-1] == '1))
  else $error("crb_lut_synth_step: Horner sum outside %0d bits", P_W);
  // verilog_format: on
`endif

endmodule
