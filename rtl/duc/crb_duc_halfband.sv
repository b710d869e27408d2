module crb_duc_halfband
  import crb_pkg::*;
  import crb_duc_pkg::*;
  import crb_duc_coef_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_clear,
    input  logic    i_shift,
    input  crb_iq_t i_sample,
    input  logic    i_restart,
    input  logic    i_middle,
    output crb_iq_t o_even,
    output crb_iq_t o_odd,
    output logic    o_sat
);

  localparam int GROUPS = HB_TAPS / HB_GROUP;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int HALF_GROUP = HB_GROUP / 2;
  localparam int HALVES = 2;
  // the plain-delay phase is read two slots after its sample was shifted in
  localparam int ODD_TAP = HB_DELAY + 2;
  localparam int ROUNDED_W = HB_ACC_W - ROUND_SHIFT;
  localparam logic signed [HB_ACC_W-1:0] ROUND_HALF = HB_ACC_W'(2 ** (ROUND_SHIFT - 1));

  crb_iq_t                     history_r  [ HB_TAPS];
  logic        [  GROUP_W-1:0] group;
  crb_iq_t                     operand_r  [HB_GROUP];
  logic signed [   COEF_W-1:0] coef_r     [HB_GROUP];
  logic signed [PRODUCT_W-1:0] product_i_r[HB_GROUP];
  logic signed [PRODUCT_W-1:0] product_q_r[HB_GROUP];
  logic signed [ HB_SUM_W-1:0] sum_i_r    [  HALVES];
  logic signed [ HB_SUM_W-1:0] sum_q_r    [  HALVES];
  logic signed [ HB_ACC_W-1:0] group_i;
  logic signed [ HB_ACC_W-1:0] group_q;
  logic signed [ HB_ACC_W-1:0] acc_i_r;
  logic signed [ HB_ACC_W-1:0] acc_q_r;
  crb_iq_t                     even_nxt;
  logic                        sat_i;
  logic                        sat_q;
  crb_iq_t                     even_r;
  crb_iq_t                     odd_r;
  logic                        sat_r;

  function automatic logic signed [SAT_IN_W-1:0] hb_round(logic signed [HB_ACC_W-1:0] value);
    logic signed [ HB_ACC_W-1:0] rounded;
    logic signed [ROUNDED_W-1:0] shifted;
    rounded = value + ROUND_HALF;
    shifted = ROUNDED_W'(rounded >>> ROUND_SHIFT);
    return shifted;
  endfunction

  // input history, newest first
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int t = 0; t < HB_TAPS; t++) begin
        history_r[t] <= '0;
      end
    end else if (i_shift) begin
      history_r[0] <= i_sample;
      for (int t = 1; t < HB_TAPS; t++) begin
        history_r[t] <= history_r[t-1];
      end
    end
  end

  // one group of eight taps per clock of the slot
  always_comb begin
    group = GROUP_W'(2);
    if (i_restart) begin
      group = GROUP_W'(0);
    end else if (i_middle) begin
      group = GROUP_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < HB_GROUP; l++) begin
      operand_r[l] <= history_r[int'(group)*HB_GROUP+l];
      coef_r[l]    <= HB_COEF[int'(group)*HB_GROUP+l];
    end
  end

  // multiply
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < HB_GROUP; l++) begin
      product_i_r[l] <= operand_r[l].i * coef_r[l];
      product_q_r[l] <= operand_r[l].q * coef_r[l];
    end
  end

  // two levels of the group sum
  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HALVES; h++) begin
      sum_i_r[h] <= (HB_SUM_W'(product_i_r[h*HALF_GROUP]) + HB_SUM_W'(product_i_r[h*HALF_GROUP+1]))
                  + (HB_SUM_W'(product_i_r[h*HALF_GROUP+2])
                   + HB_SUM_W'(product_i_r[h*HALF_GROUP+3]));
      sum_q_r[h] <= (HB_SUM_W'(product_q_r[h*HALF_GROUP]) + HB_SUM_W'(product_q_r[h*HALF_GROUP+1]))
                  + (HB_SUM_W'(product_q_r[h*HALF_GROUP+2])
                   + HB_SUM_W'(product_q_r[h*HALF_GROUP+3]));
    end
  end

  // accumulate the three groups, restarting with group 0
  always_comb begin
    group_i = HB_ACC_W'(sum_i_r[0]) + HB_ACC_W'(sum_i_r[1]);
    group_q = HB_ACC_W'(sum_q_r[0]) + HB_ACC_W'(sum_q_r[1]);
  end

  always_ff @(posedge i_clk) begin
    if (i_restart) begin
      acc_i_r <= group_i;
      acc_q_r <= group_q;
    end else begin
      acc_i_r <= acc_i_r + group_i;
      acc_q_r <= acc_q_r + group_q;
    end
  end

  // round and hold one slot
  always_comb begin
    even_nxt.i = saturate_sample(hb_round(acc_i_r), sat_i);
    even_nxt.q = saturate_sample(hb_round(acc_q_r), sat_q);
  end

  always_ff @(posedge i_clk) begin
    if (i_restart) begin
      even_r <= even_nxt;
      odd_r  <= history_r[ODD_TAP];
      sat_r  <= sat_i || sat_q;
    end
  end

  assign o_even = even_r;
  assign o_odd  = odd_r;
  assign o_sat  = sat_r;

`ifndef SYNTHESIS
  a_cleared :
  assert property (@(posedge i_clk)
    i_clear |=> (history_r[0] == '0) && (history_r[HB_TAPS-1] == '0))
  else $error("crb_duc_halfband: history not cleared");
`endif

endmodule
