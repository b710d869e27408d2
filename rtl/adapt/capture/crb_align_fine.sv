module crb_align_fine
  import crb_pkg::*;
  import crb_adapt_pkg::*;
#(
    parameter int METRIC_W = 31,
    parameter int EXP_W = 6
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  logic                                i_refine,
    input  logic [             ALIGN_LAG_W-1:0] i_peak,
    input  logic [ALIGN_LAG_W+ALIGN_FRAC_W-1:0] i_base,
    input  logic [                METRIC_W-1:0] i_metric[3],
    input  logic [                   EXP_W-1:0] i_exp   [3],
    output logic [             ALIGN_LAG_W-1:0] o_lag,
    output logic [            ALIGN_FRAC_W-1:0] o_frac,
    output logic                                o_done
);

  localparam int QUOTIENT_W = ALIGN_FRAC_W;
  localparam int ROOT_SCALE_W = 16;
  localparam int RADICAND_W = METRIC_W + ROOT_SCALE_W + 1;
  localparam int ROOT_W = RADICAND_W / 2;
  localparam int ROOT_REM_W = ROOT_W + 3;
  localparam int CURVE_W = ROOT_W + 3;
  localparam int DIVIDEND_W = CURVE_W + ALIGN_FRAC_W;
  localparam int REFINE_SCALE_W = 4;
  localparam int REFINE_LIMIT = 16;
  localparam int STEPS = QUOTIENT_W;
  localparam int STEP_W = $clog2(ROOT_W);
  localparam int DELAY_W = ALIGN_LAG_W + ALIGN_FRAC_W;
  localparam logic [ALIGN_LAG_W-1:0] LAG_LAST = '1;

  typedef enum logic [3:0] {
    IDLE,
    ALIGN,
    SHIFT,
    ROOT,
    SLOPE,
    CURVE,
    DIVIDEND,
    DIVIDE,
    RESULT
  } state_t;

  typedef logic [RADICAND_W-1:0] radicand_t;
  typedef logic [ROOT_W-1:0] root_t;
  typedef logic [ROOT_REM_W-1:0] root_rem_t;

  state_t                         state_r;
  logic        [      STEP_W-1:0] step_r;
  logic        [       EXP_W-1:0] top_exp_r;
  logic        [    METRIC_W-1:0] value_r       [3];
  radicand_t   [             2:0] radicand;
  logic        [      ROOT_W-1:0] root_r        [3];
  logic        [  ROOT_REM_W-1:0] root_rem_r    [3];
  root_t       [             2:0] root_next;
  root_rem_t   [             2:0] root_rem_next;
  logic signed [     CURVE_W-1:0] slope_r;
  logic signed [     CURVE_W-1:0] partial_r;
  logic signed [     CURVE_W-1:0] curve_r;
  logic        [     CURVE_W-1:0] slope_abs_r;
  logic                           negative_r;
  logic                           flat_r;
  logic                           limit_r;
  logic        [  DIVIDEND_W-1:0] remainder_r;
  logic        [  QUOTIENT_W-1:0] quotient_r;
  logic                           edge_peak;
  logic        [  DIVIDEND_W-1:0] divisor;
  logic signed [       DELAY_W:0] delay;
  logic        [ ALIGN_LAG_W-1:0] lag_r;
  logic        [ALIGN_FRAC_W-1:0] frac_r;
  logic                           done_r;

  assign edge_peak = !i_refine && ((i_peak == '0) || (i_peak == LAG_LAST));
  assign divisor   = DIVIDEND_W'({curve_r, 1'b0}) << (STEP_W'(STEPS - 1) - step_r);

  // square roots of the three values scaled by 2^16
  for (genvar k = 0; k < 3; k++) begin : g_radicands
    assign radicand[k] = {1'b0, value_r[k], ROOT_SCALE_W'(0)};
  end

  crb_align_sqrt_step #(
      .ROOT_W(ROOT_W),
      .ROOTS (3)
  ) u_sqrt_step (
      .i_step     (step_r),
      .i_radicand (radicand),
      .i_root     ({root_r[2], root_r[1], root_r[0]}),
      .i_remainder({root_rem_r[2][ROOT_W:0], root_rem_r[1][ROOT_W:0], root_rem_r[0][ROOT_W:0]}),
      .o_root     (root_next),
      .o_remainder(root_rem_next)
  );

  // common exponent, shifted values, their roots, slope and curvature, then q in six steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      step_r  <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        IDLE: begin
          if (i_start) begin
            state_r <= ALIGN;
          end
        end
        ALIGN: state_r <= SHIFT;
        SHIFT: begin
          state_r <= ROOT;
          step_r  <= '0;
        end
        ROOT: begin
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(ROOT_W - 1)) begin
            state_r <= SLOPE;
          end
        end
        SLOPE: state_r <= CURVE;
        CURVE: state_r <= DIVIDEND;
        DIVIDEND: begin
          state_r <= DIVIDE;
          step_r  <= '0;
        end
        DIVIDE: begin
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(STEPS - 1)) begin
            state_r <= RESULT;
          end
        end
        default: begin
          state_r <= IDLE;
          done_r  <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      ALIGN: begin
        top_exp_r <= i_exp[1];
        if (i_exp[0] > i_exp[1] && i_exp[0] >= i_exp[2]) begin
          top_exp_r <= i_exp[0];
        end else if (i_exp[2] > i_exp[1] && i_exp[2] > i_exp[0]) begin
          top_exp_r <= i_exp[2];
        end
      end
      SHIFT: begin
        for (int k = 0; k < 3; k++) begin
          value_r[k] <= i_metric[k] >> {top_exp_r - i_exp[k], 1'b0};
        end
      end
      ROOT: begin
        for (int k = 0; k < 3; k++) begin
          root_r[k]     <= root_next[k];
          root_rem_r[k] <= root_rem_next[k];
        end
      end
      SLOPE: begin
        slope_r   <= CURVE_W'(root_r[2]) - CURVE_W'(root_r[0]);
        partial_r <= CURVE_W'({root_r[1], 1'b0}) - CURVE_W'(root_r[0]);
      end
      CURVE: begin
        curve_r     <= partial_r - CURVE_W'(root_r[2]);
        slope_abs_r <= slope_r[CURVE_W-1] ? unsigned'(-slope_r) : unsigned'(slope_r);
        negative_r  <= slope_r[CURVE_W-1];
      end
      DIVIDEND: begin
        if (i_refine) begin
          remainder_r <= DIVIDEND_W'({slope_abs_r, REFINE_SCALE_W'(0)}) + DIVIDEND_W'(curve_r);
        end else begin
          remainder_r <= {slope_abs_r, ALIGN_FRAC_W'(0)} + DIVIDEND_W'(curve_r);
        end
        flat_r     <= curve_r <= 0;
        quotient_r <= '0;
      end
      DIVIDE: begin
        if (step_r == '0) begin
          limit_r <= i_refine && remainder_r >= DIVIDEND_W'({curve_r, 5'b00000});
        end
        if (remainder_r >= divisor) begin
          remainder_r <= remainder_r - divisor;
          quotient_r  <= {quotient_r[QUOTIENT_W-2:0], 1'b1};
        end else begin
          quotient_r <= {quotient_r[QUOTIENT_W-2:0], 1'b0};
        end
      end
      RESULT: begin
        {lag_r, frac_r} <= DELAY_W'(delay);
      end
      default: ;
    endcase
  end

  // base plus the vertex, zero on the edge or on a flat or hollow top
  always_comb begin
    logic [QUOTIENT_W-1:0] step;
    step  = limit_r ? QUOTIENT_W'(REFINE_LIMIT) : quotient_r;
    delay = (DELAY_W + 1)'(i_base);
    if (!edge_peak && !flat_r) begin
      if (negative_r) begin
        delay = delay - (DELAY_W + 1)'(step);
      end else begin
        delay = delay + (DELAY_W + 1)'(step);
      end
    end
  end

  assign o_lag  = lag_r;
  assign o_frac = frac_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_vertex_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == DIVIDEND && !i_refine && !edge_peak |-> slope_abs_r <= unsigned'(curve_r))
  else $error("crb_align_fine: peak value below a neighbour");

  a_quotient_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == RESULT && !i_refine && !edge_peak && !flat_r |-> quotient_r <= 6'd32)
  else $error("crb_align_fine: fine delay beyond half a sample");

  a_refined_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == RESULT && i_refine && !flat_r && !limit_r |-> quotient_r < 6'(REFINE_LIMIT))
  else $error("crb_align_fine: refinement quotient beyond its limit");

  a_mode_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != IDLE |=> $stable(i_refine) && $stable(i_base))
  else $error("crb_align_fine: mode or base changed during a run");
  // verilog_format: on
`endif

endmodule
