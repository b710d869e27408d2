module crb_align_refine
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_align_interp_pkg::*;
#(
    parameter int CORR_W  = 44,
    parameter int SIDE    = 6,
    parameter int MAG_W   = 15,
    parameter int EXP_W   = 6,
    parameter int SPACING = 16
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_start,
    input  logic        [             ALIGN_LAG_W-1:0] i_peak,
    input  logic        [ALIGN_LAG_W+ALIGN_FRAC_W-1:0] i_delay,
    input  logic signed [                  CORR_W-1:0] i_sum_re[2*SIDE+1],
    input  logic signed [                  CORR_W-1:0] i_sum_im[2*SIDE+1],
    output logic        [                   2*MAG_W:0] o_metric[       3],
    output logic        [                   EXP_W-1:0] o_exp   [       3],
    output logic                                       o_done
);

  localparam int SPAN = 2 * SIDE + 1;
  localparam int TAPS = ALIGN_INTERP_TAPS;
  localparam int POINTS = 3;
  localparam int DELAY_W = ALIGN_LAG_W + ALIGN_FRAC_W;
  localparam int PART_W = MAG_W + 1;
  localparam int COEF_W = 16;
  localparam int PRODUCT_W = PART_W + COEF_W;
  localparam int METRIC_W = 2 * MAG_W + 1;
  localparam int SHIFT_W = $clog2(CORR_W);
  localparam int INDEX_W = $clog2(SPAN);
  localparam int TAP_W = $clog2(TAPS);
  localparam int STEP_W = 7;

  // schedule in clocks after the start
  localparam int NORM_LAST = SPAN - 1;
  localparam int SHIFT_STEP = SPAN + 1;
  localparam int MAC_FIRST = SPAN + 2;
  localparam int MAC_LAST = MAC_FIRST + POINTS * TAPS - 1;
  localparam int MAG_FIRST = MAC_LAST + 4;
  localparam int MAG_LAST = MAG_FIRST + POINTS - 1;
  localparam int LAST_STEP = MAG_LAST + 4;

  typedef logic [CORR_W-1:0] magnitude_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic [PRODUCT_W-1:0] product_abs_t;
  typedef logic [1:0] point_t;

  logic                        busy_r;
  logic         [  STEP_W-1:0] step_r;
  logic                        done_r;
  logic                        norm_issue;
  logic                        mac_issue;
  logic                        mag_issue;

  // common shift of the kept sums
  logic         [ INDEX_W-1:0] norm_index_r;
  logic                        norm_valid_r;
  logic                        norm_first_r;
  logic signed  [  CORR_W-1:0] norm_re_r;
  logic signed  [  CORR_W-1:0] norm_im_r;
  magnitude_t                  norm_or_r;
  int                          norm_length;
  logic         [ SHIFT_W-1:0] shift_r;

  // interpolated correlations
  logic         [ DELAY_W-1:0] point_delay  [POINTS];
  logic                        point_late   [POINTS];
  point_t                      mac_point_r;
  logic         [   TAP_W-1:0] mac_tap_r;
  logic         [ INDEX_W-1:0] tap_index;
  logic signed  [  CORR_W-1:0] tap_re_r;
  logic signed  [  CORR_W-1:0] tap_im_r;
  logic signed  [  COEF_W-1:0] coef_r;
  logic signed  [  COEF_W-1:0] coef_d_r;
  logic signed  [  PART_W-1:0] part_re_r;
  logic signed  [  PART_W-1:0] part_im_r;
  product_t                    product_re_r;
  product_t                    product_im_r;
  product_t                    acc_re_r;
  product_t                    acc_im_r;
  logic         [         3:1] mac_valid_r;
  logic         [         3:1] mac_first_r;
  logic         [         3:1] mac_last_r;
  point_t                      mac_slot_r   [   3:1];
  product_t                    point_re_r   [POINTS];
  product_t                    point_im_r   [POINTS];

  // truncated squared magnitudes
  point_t                      mag_point_r;
  product_abs_t                mag_re_r;
  product_abs_t                mag_im_r;
  logic         [ 2*MAG_W-1:0] square_re;
  logic         [ 2*MAG_W-1:0] square_im;
  logic         [   EXP_W-1:0] square_exp;
  point_t                      mag_slot_r   [   1:4];
  logic         [         4:1] mag_valid_r;
  logic         [METRIC_W-1:0] metric_r     [POINTS];
  logic         [   EXP_W-1:0] exp_r        [POINTS];

  // sequencer
  assign norm_issue = busy_r && step_r <= STEP_W'(NORM_LAST);
  assign mac_issue  = busy_r && step_r >= STEP_W'(MAC_FIRST) && step_r <= STEP_W'(MAC_LAST);
  assign mag_issue  = busy_r && step_r >= STEP_W'(MAG_FIRST) && step_r <= STEP_W'(MAG_LAST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      step_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        step_r <= step_r + 1'b1;
        if (step_r == STEP_W'(LAST_STEP)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // points J0 - S, J0, J0 + S, and whether their taps start one lag later
  always_comb begin
    for (int s = 0; s < POINTS; s++) begin
      point_delay[s] = i_delay + DELAY_W'((s - 1) * SPACING);
      point_late[s]  = point_delay[s][DELAY_W-1:ALIGN_FRAC_W] == i_peak;
    end
  end

  // common shift, one kept sum per clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      norm_index_r <= '0;
    end else if (norm_issue) begin
      norm_index_r <= norm_index_r + 1'b1;
    end
  end

  assign norm_length = bit_length(64'(norm_or_r));

  always_ff @(posedge i_clk) begin
    if (norm_issue) begin
      norm_re_r    <= i_sum_re[norm_index_r];
      norm_im_r    <= i_sum_im[norm_index_r];
      norm_first_r <= norm_index_r == '0;
    end
    if (norm_valid_r) begin
      norm_or_r <= (norm_first_r ? '0 : norm_or_r) |
          magnitude_t'(norm_re_r[CORR_W-1] ? -norm_re_r : norm_re_r) |
          magnitude_t'(norm_im_r[CORR_W-1] ? -norm_im_r : norm_im_r);
    end
    if (busy_r && step_r == STEP_W'(SHIFT_STEP)) begin
      shift_r <= (norm_length > MAG_W) ? SHIFT_W'(norm_length - MAG_W) : '0;
    end
  end

  // tap sums, one tap of one point per clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      mac_point_r <= '0;
      mac_tap_r   <= '0;
    end else if (mac_issue) begin
      if (mac_tap_r == TAP_W'(TAPS - 1)) begin
        mac_tap_r   <= '0;
        mac_point_r <= mac_point_r + 1'b1;
      end else begin
        mac_tap_r <= mac_tap_r + 1'b1;
      end
    end
  end

  assign tap_index = mac_tap_r + INDEX_W'(point_late[mac_point_r]);

  always_ff @(posedge i_clk) begin
    if (mac_issue) begin
      tap_re_r <= i_sum_re[tap_index];
      tap_im_r <= i_sum_im[tap_index];
      coef_r   <= align_interp(point_delay[mac_point_r][ALIGN_FRAC_W-1:0], mac_tap_r);
    end
  end

  always_ff @(posedge i_clk) begin
    part_re_r <= PART_W'(tap_re_r >>> shift_r);
    part_im_r <= PART_W'(tap_im_r >>> shift_r);
    coef_d_r  <= coef_r;
  end

  always_ff @(posedge i_clk) begin
    product_re_r <= part_re_r * coef_d_r;
    product_im_r <= part_im_r * coef_d_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
    end else begin
      norm_valid_r <= norm_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_valid_r <= '0;
    end else begin
      mac_valid_r <= {mac_valid_r[2:1], mac_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    mac_first_r <= {mac_first_r[2:1], mac_tap_r == '0};
    mac_last_r <= {mac_last_r[2:1], mac_tap_r == TAP_W'(TAPS - 1)};
    mac_slot_r[1] <= mac_point_r;
    mac_slot_r[2] <= mac_slot_r[1];
    mac_slot_r[3] <= mac_slot_r[2];
  end

  always_ff @(posedge i_clk) begin
    if (mac_valid_r[3]) begin
      acc_re_r <= (mac_first_r[3] ? '0 : acc_re_r) + product_re_r;
      acc_im_r <= (mac_first_r[3] ? '0 : acc_im_r) + product_im_r;
      if (mac_last_r[3]) begin
        point_re_r[mac_slot_r[3]] <= (mac_first_r[3] ? '0 : acc_re_r) + product_re_r;
        point_im_r[mac_slot_r[3]] <= (mac_first_r[3] ? '0 : acc_im_r) + product_im_r;
      end
    end
  end

  // truncated squared magnitude of each point, as for a lag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      mag_point_r <= '0;
    end else if (mag_issue) begin
      mag_point_r <= mag_point_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_valid_r <= '0;
    end else begin
      mag_valid_r <= {mag_valid_r[3:1], mag_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    if (mag_issue) begin
      mag_re_r <= product_abs_t'(point_re_r[mag_point_r][PRODUCT_W-1] ?
                                 -point_re_r[mag_point_r] : point_re_r[mag_point_r]);
      mag_im_r <= product_abs_t'(point_im_r[mag_point_r][PRODUCT_W-1] ?
                                 -point_im_r[mag_point_r] : point_im_r[mag_point_r]);
    end
    mag_slot_r[1] <= mag_point_r;
    for (int k = 2; k <= 4; k++) begin
      mag_slot_r[k] <= mag_slot_r[k-1];
    end
  end

  crb_align_metric #(
      .ABS_W(PRODUCT_W),
      .MAG_W(MAG_W),
      .EXP_W(EXP_W)
  ) u_metric (
      .i_clk      (i_clk),
      .i_abs_re   (mag_re_r),
      .i_abs_im   (mag_im_r),
      .o_square_re(square_re),
      .o_square_im(square_im),
      .o_exp      (square_exp)
  );

  always_ff @(posedge i_clk) begin
    if (mag_valid_r[4]) begin
      metric_r[mag_slot_r[4]] <= METRIC_W'(square_re) + METRIC_W'(square_im);
      exp_r[mag_slot_r[4]]    <= square_exp;
    end
  end

  assign o_metric = metric_r;
  assign o_exp    = exp_r;
  assign o_done   = done_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("crb_align_refine: start while busy");

  a_points_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mag_issue |-> !(|mac_valid_r) && !mac_issue)
  else $error("crb_align_refine: magnitudes started before the last tap sum");

  a_metrics_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> !(|mag_valid_r))
  else $error("crb_align_refine: done before the last magnitude");
  // verilog_format: on
`endif

endmodule
