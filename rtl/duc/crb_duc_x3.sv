module crb_duc_x3
  import crb_pkg::*;
  import crb_duc_pkg::*;
  import crb_duc_coef_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_clear,
    input  logic       i_shift,
    input  crb_iq_t    i_even,
    input  crb_iq_t    i_odd,
    input  logic       i_first,
    input  logic       i_second,
    output crb_pair_t  o_pair,
    output crb_event_t o_sat
);
  // u[2n + 1] at index 0, u[2n] at index 1, older samples behind
  localparam int HISTORY = X3_PHASE_TAPS + 1;
  localparam int HALF_TAPS = X3_PHASE_TAPS / 2;
  localparam int HALVES = 2;
  localparam int PHASE_W = $clog2(X3_PHASES);
  localparam int ROUNDED_W = X3_SUM_W - ROUND_SHIFT;
  localparam logic signed [X3_SUM_W-1:0] ROUND_HALF = X3_SUM_W'(2 ** (ROUND_SHIFT - 1));

  crb_iq_t                     history_r   [HISTORY];
  logic                        offset      [  LANES];
  logic        [  PHASE_W-1:0] filter_phase[  LANES];
  crb_iq_t                     operand_r   [  LANES] [X3_PHASE_TAPS];
  logic signed [   COEF_W-1:0] coef_r      [  LANES] [X3_PHASE_TAPS];
  logic signed [PRODUCT_W-1:0] product_i_r [  LANES] [X3_PHASE_TAPS];
  logic signed [PRODUCT_W-1:0] product_q_r [  LANES] [X3_PHASE_TAPS];
  logic signed [ X3_SUM_W-1:0] half_i_r    [  LANES] [       HALVES];
  logic signed [ X3_SUM_W-1:0] half_q_r    [  LANES] [       HALVES];
  logic signed [ X3_SUM_W-1:0] total_i_r   [  LANES];
  logic signed [ X3_SUM_W-1:0] total_q_r   [  LANES];
  crb_pair_t                   pair_nxt;
  logic        [    LANES-1:0] sat_nxt;
  crb_pair_t                   pair_r;
  crb_event_t                  sat_r;

  // the rounding constant is already in the last adder level
  function automatic logic signed [SAT_IN_W-1:0] x3_shift(logic signed [X3_SUM_W-1:0] rounded);
    logic signed [ROUNDED_W-1:0] shifted;
    shifted = ROUNDED_W'(rounded >>> ROUND_SHIFT);
    return SAT_IN_W'(shifted);
  endfunction

  // history, two samples per slot
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int t = 0; t < HISTORY; t++) begin
        history_r[t] <= '0;
      end
    end else if (i_shift) begin
      history_r[0] <= i_odd;
      history_r[1] <= i_even;
      for (int t = 2; t < HISTORY; t++) begin
        history_r[t] <= history_r[t-2];
      end
    end
  end

  // phase schedule: window offset 1 selects m = 2n, offset 0 selects m = 2n + 1
  always_comb begin
    offset[0]       = 1'b0;
    filter_phase[0] = PHASE_W'(1);
    offset[1]       = 1'b0;
    filter_phase[1] = PHASE_W'(2);
    if (i_first) begin
      offset[0]       = 1'b1;
      filter_phase[0] = PHASE_W'(0);
      offset[1]       = 1'b1;
      filter_phase[1] = PHASE_W'(1);
    end else if (i_second) begin
      offset[0]       = 1'b1;
      filter_phase[0] = PHASE_W'(2);
      offset[1]       = 1'b0;
      filter_phase[1] = PHASE_W'(0);
    end
  end

  // operands
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < X3_PHASE_TAPS; t++) begin
        operand_r[l][t] <= history_r[t+int'(offset[l])];
        coef_r[l][t]    <= X3_COEF[X3_PHASES*t+int'(filter_phase[l])];
      end
    end
  end

  // multiply
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < X3_PHASE_TAPS; t++) begin
        product_i_r[l][t] <= operand_r[l][t].i * coef_r[l][t];
        product_q_r[l][t] <= operand_r[l][t].q * coef_r[l][t];
      end
    end
  end

  // two levels, then the last level with the rounding constant
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int h = 0; h < HALVES; h++) begin
        half_i_r[l][h] <= (X3_SUM_W'(product_i_r[l][h*HALF_TAPS])
                         + X3_SUM_W'(product_i_r[l][h*HALF_TAPS+1]))
                        + (X3_SUM_W'(product_i_r[l][h*HALF_TAPS+2])
                         + X3_SUM_W'(product_i_r[l][h*HALF_TAPS+3]));
        half_q_r[l][h] <= (X3_SUM_W'(product_q_r[l][h*HALF_TAPS])
                         + X3_SUM_W'(product_q_r[l][h*HALF_TAPS+1]))
                        + (X3_SUM_W'(product_q_r[l][h*HALF_TAPS+2])
                         + X3_SUM_W'(product_q_r[l][h*HALF_TAPS+3]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      total_i_r[l] <= half_i_r[l][0] + half_i_r[l][1] + ROUND_HALF;
      total_q_r[l] <= half_q_r[l][0] + half_q_r[l][1] + ROUND_HALF;
    end
  end

  // saturate and count the saturated lanes
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic sat_i;
      logic sat_q;
      pair_nxt[l].i = saturate_sample(x3_shift(total_i_r[l]), sat_i);
      pair_nxt[l].q = saturate_sample(x3_shift(total_q_r[l]), sat_q);
      sat_nxt[l]    = sat_i || sat_q;
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r <= pair_nxt;
    sat_r  <= crb_event_t'($countones(sat_nxt));
  end

  assign o_pair = pair_r;
  assign o_sat  = sat_r;

`ifndef SYNTHESIS
  a_cleared :
  assert property (@(posedge i_clk)
    i_clear |=> (history_r[0] == '0) && (history_r[HISTORY-1] == '0))
  else $error("crb_duc_x3: history not cleared");

  a_shift_pair :
  assert property (@(posedge i_clk) !i_clear && i_shift |=> (history_r[0] == $past(
      i_odd
  )) && (history_r[1] == $past(
      i_even
  )))
  else $error("crb_duc_x3: history did not take the sample pair");
`endif

endmodule
