module crb_align_peak
  import crb_pkg::*;
  import crb_adapt_pkg::*;
#(
    parameter int LAGS   = 16,
    parameter int CORR_W = 44,
    parameter int MAG_W  = 15,
    parameter int EXP_W  = 6,
    parameter int SIDE   = 6
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  logic signed [     CORR_W-1:0] i_re    [    LAGS],
    input  logic signed [     CORR_W-1:0] i_im    [    LAGS],
    input  logic                          i_valid,
    output logic        [ALIGN_LAG_W-1:0] o_lag,
    output logic        [      2*MAG_W:0] o_metric[       3],
    output logic        [      EXP_W-1:0] o_exp   [       3],
    output logic signed [     CORR_W-1:0] o_sum_re[2*SIDE+1],
    output logic signed [     CORR_W-1:0] o_sum_im[2*SIDE+1]
);

  localparam int METRIC_W = 2 * MAG_W + 1;
  localparam int STAGES = 5;
  localparam int INDEX_W = $clog2(LAGS);
  localparam int SPAN = 2 * SIDE + 1;

  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [EXP_W-1:0] exp_t;
  typedef logic [CORR_W-1:0] magnitude_t;

  logic signed [        CORR_W-1:0] shift_re_r   [    LAGS];
  logic signed [        CORR_W-1:0] shift_im_r   [    LAGS];
  logic        [         INDEX_W:0] feed_count_r;
  logic                             feed;
  logic        [          STAGES:1] valid_r;
  logic        [   ALIGN_LAG_W-1:0] lag_r        [STAGES+1];

  magnitude_t                       abs_re_r;
  magnitude_t                       abs_im_r;
  logic        [       2*MAG_W-1:0] square_re;
  logic        [       2*MAG_W-1:0] square_im;
  exp_t                             square_exp;
  metric_t                          metric_r;
  exp_t                             metric_exp_r;

  metric_t                          best_r;
  exp_t                             best_exp_r;
  logic        [   ALIGN_LAG_W-1:0] best_lag_r;
  metric_t                          prev_r;
  exp_t                             prev_exp_r;
  metric_t                          minus_r;
  exp_t                             minus_exp_r;
  metric_t                          plus_r;
  exp_t                             plus_exp_r;
  logic                             want_plus_r;

  logic signed [        CORR_W-1:0] raw_re_r     [1:STAGES];
  logic signed [        CORR_W-1:0] raw_im_r     [1:STAGES];
  logic signed [        CORR_W-1:0] history_re_r [    SIDE];
  logic signed [        CORR_W-1:0] history_im_r [    SIDE];
  logic signed [        CORR_W-1:0] window_re_r  [    SPAN];
  logic signed [        CORR_W-1:0] window_im_r  [    SPAN];
  logic        [$clog2(SIDE+1)-1:0] want_after_r;
  logic                             new_best;
  logic                             keep_valid_r;
  logic signed [        CORR_W-1:0] keep_re_r;
  logic signed [        CORR_W-1:0] keep_im_r;
  logic                             keep_best_r;
  logic        [            SIDE:1] keep_slot_r;

  // exact compare of a 4^a against b 4^b, both normalized
  function automatic logic greater(metric_t a, exp_t a_exp, metric_t b, exp_t b_exp);
    logic [METRIC_W+1:0] a4;
    logic [METRIC_W+1:0] b4;
    a4 = {a, 2'b00};
    b4 = {b, 2'b00};
    if (a_exp == b_exp) begin
      return a > b;
    end else if (a_exp == b_exp + 1'b1) begin
      return a4 > (METRIC_W + 2)'(b);
    end else if (b_exp == a_exp + 1'b1) begin
      return (METRIC_W + 2)'(a) > b4;
    end else begin
      return a_exp > b_exp;
    end
  endfunction

  // one lag per clock from the pass bank
  assign feed = feed_count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_count_r <= '0;
    end else if (i_valid) begin
      feed_count_r <= (INDEX_W + 1)'(LAGS);
    end else if (feed) begin
      feed_count_r <= feed_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      shift_re_r <= i_re;
      shift_im_r <= i_im;
    end else begin
      for (int j = 0; j < LAGS - 1; j++) begin
        shift_re_r[j] <= shift_re_r[j+1];
        shift_im_r[j] <= shift_im_r[j+1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], feed};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lag_r[0] <= '0;
    end else if (feed) begin
      lag_r[0] <= lag_r[0] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    lag_r[1:STAGES] <= lag_r[0:STAGES-1];
  end

  // exact sums beside the metric pipeline
  always_ff @(posedge i_clk) begin
    raw_re_r[1] <= shift_re_r[0];
    raw_im_r[1] <= shift_im_r[0];
    for (int k = 2; k <= STAGES; k++) begin
      raw_re_r[k] <= raw_re_r[k-1];
      raw_im_r[k] <= raw_im_r[k-1];
    end
  end

  // magnitudes
  always_ff @(posedge i_clk) begin
    abs_re_r <= magnitude_t'(shift_re_r[0][CORR_W-1] ? -shift_re_r[0] : shift_re_r[0]);
    abs_im_r <= magnitude_t'(shift_im_r[0][CORR_W-1] ? -shift_im_r[0] : shift_im_r[0]);
  end

  // exponent, mantissas and squares
  crb_align_metric #(
      .ABS_W(CORR_W),
      .MAG_W(MAG_W),
      .EXP_W(EXP_W)
  ) u_metric (
      .i_clk      (i_clk),
      .i_abs_re   (abs_re_r),
      .i_abs_im   (abs_im_r),
      .o_square_re(square_re),
      .o_square_im(square_im),
      .o_exp      (square_exp)
  );

  always_ff @(posedge i_clk) begin
    metric_r     <= metric_t'(square_re) + metric_t'(square_im);
    metric_exp_r <= square_exp;
  end

  // first largest lag and its neighbours
  assign new_best = lag_r[STAGES] == '0 || greater(metric_r, metric_exp_r, best_r, best_exp_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      want_plus_r <= 1'b0;
      best_lag_r  <= '0;
    end else if (valid_r[STAGES]) begin
      prev_r     <= metric_r;
      prev_exp_r <= metric_exp_r;
      if (new_best) begin
        best_r      <= metric_r;
        best_exp_r  <= metric_exp_r;
        best_lag_r  <= lag_r[STAGES];
        minus_r     <= prev_r;
        minus_exp_r <= prev_exp_r;
        want_plus_r <= 1'b1;
      end else if (want_plus_r) begin
        plus_r      <= metric_r;
        plus_exp_r  <= metric_exp_r;
        want_plus_r <= 1'b0;
      end
    end
  end

  // exact sums of the SIDE lags on each side of the first largest
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      want_after_r <= '0;
    end else if (valid_r[STAGES]) begin
      if (new_best) begin
        want_after_r <= ($clog2(SIDE + 1))'(SIDE);
      end else if (want_after_r != '0) begin
        want_after_r <= want_after_r - 1'b1;
      end
    end
  end

  // capture one clock after the compare, the decision registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_valid_r <= 1'b0;
      keep_best_r  <= 1'b0;
      keep_slot_r  <= '0;
    end else begin
      keep_valid_r <= valid_r[STAGES];
      keep_best_r  <= new_best;
      for (int k = 1; k <= SIDE; k++) begin
        keep_slot_r[k] <= want_after_r == ($clog2(SIDE + 1))'(SIDE + 1 - k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    keep_re_r <= raw_re_r[STAGES];
    keep_im_r <= raw_im_r[STAGES];
  end

  always_ff @(posedge i_clk) begin
    if (keep_valid_r) begin
      for (int k = 0; k < SIDE - 1; k++) begin
        history_re_r[k] <= history_re_r[k+1];
        history_im_r[k] <= history_im_r[k+1];
      end
      history_re_r[SIDE-1] <= keep_re_r;
      history_im_r[SIDE-1] <= keep_im_r;
      if (keep_best_r) begin
        for (int k = 0; k < SIDE; k++) begin
          window_re_r[k] <= history_re_r[k];
          window_im_r[k] <= history_im_r[k];
        end
        window_re_r[SIDE] <= keep_re_r;
        window_im_r[SIDE] <= keep_im_r;
      end else begin
        for (int k = 1; k <= SIDE; k++) begin
          if (keep_slot_r[k]) begin
            window_re_r[SIDE+k] <= keep_re_r;
            window_im_r[SIDE+k] <= keep_im_r;
          end
        end
      end
    end
  end

  assign o_sum_re    = window_re_r;
  assign o_sum_im    = window_im_r;
  assign o_lag       = best_lag_r;
  assign o_metric[0] = minus_r;
  assign o_metric[1] = best_r;
  assign o_metric[2] = plus_r;
  assign o_exp[0]    = minus_exp_r;
  assign o_exp[1]    = best_exp_r;
  assign o_exp[2]    = plus_exp_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_bank_after_feed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !feed)
  else $error("crb_align_peak: new pass results while the last ones are still fed");
  // verilog_format: on
`endif

endmodule
