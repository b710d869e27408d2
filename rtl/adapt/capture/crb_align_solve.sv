module crb_align_solve
  import crb_pkg::*;
  import crb_adapt_pkg::*;
#(
    parameter int CROSS_W = 46,
    parameter int POWER_SUM_W = 45
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic        [      RHO_W-1:0] i_rho,
    input  logic signed [    CROSS_W-1:0] i_cross_re,
    input  logic signed [    CROSS_W-1:0] i_cross_im,
    input  logic        [POWER_SUM_W-1:0] i_tx_power,
    input  logic        [POWER_SUM_W-1:0] i_obs_power,
    input  logic        [    POWER_W-1:0] i_obs_peak,
    output crb_gain_t                     o_gain,
    output logic                          o_gain_sat,
    output logic                          o_quality_low,
    output logic        [   SAMPLE_W-1:0] o_v_peak,
    output logic                          o_done
);

  localparam int NORM_W = 22;
  localparam int OPERAND_W = 24;
  localparam int PRODUCT_W = 2 * OPERAND_W;
  localparam int QUOTIENT_W = 19;
  localparam int REMAINDER_W = PRODUCT_W - 3;
  localparam int RADICAND_W = 36;
  localparam int ROOT_W = RADICAND_W / 2;
  localparam int ROOT_REM_W = ROOT_W + 3;
  localparam int MAG_W = ALIGN_GAIN_W - 1;
  localparam int SHIFT_W = 6;
  localparam int STEP_W = $clog2(OPERAND_W + 1);
  localparam int PEAK_SHIFT = 14;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;
  localparam logic [SAMPLE_W-1:0] PEAK_LIMIT = 16'd46341;

  typedef enum logic [4:0] {
    OP_ABS,
    OP_NORM,
    OP_SHIFT,
    OP_SQUARE_RE,
    OP_SQUARE_IM,
    OP_DENOMINATOR,
    OP_NUMERATOR_RE,
    OP_NUMERATOR_IM,
    OP_CROSS,
    OP_RHO,
    OP_QUALITY,
    OP_DIVIDE_RE,
    OP_DIVIDE_IM,
    OP_SIGN,
    OP_GAIN_RE,
    OP_GAIN_IM,
    OP_GAIN_POWER,
    OP_ROOT_GAIN,
    OP_ROOT_PEAK,
    OP_BOUND_PRODUCT,
    OP_BOUND
  } op_t;

  typedef logic [PRODUCT_W-1:0] product_t;

  // one pass of each operation, a fixed number of clocks
  function automatic logic [STEP_W-1:0] op_length(op_t op);
    case (op)
      OP_SQUARE_RE, OP_SQUARE_IM, OP_NUMERATOR_RE, OP_NUMERATOR_IM, OP_CROSS,
      OP_GAIN_RE, OP_GAIN_IM, OP_BOUND_PRODUCT:
      return STEP_W'(OPERAND_W);
      OP_RHO: return STEP_W'(RHO_W);
      OP_DIVIDE_RE, OP_DIVIDE_IM: return STEP_W'(QUOTIENT_W + 2);
      OP_ROOT_GAIN, OP_ROOT_PEAK: return STEP_W'(ROOT_W);
      default: return STEP_W'(1);
    endcase
  endfunction

  logic                                 busy_r;
  op_t                                  op_r;
  logic      [              STEP_W-1:0] step_r;
  logic                                 last_step;
  logic                                 done_r;

  logic      [             CROSS_W-1:0] abs_re_r;
  logic      [             CROSS_W-1:0] abs_im_r;
  logic                                 negative_re_r;
  logic                                 negative_im_r;
  logic      [             SHIFT_W-1:0] shift_r;
  logic      [              NORM_W-1:0] cross_re_r;
  logic      [              NORM_W-1:0] cross_im_r;
  logic      [              NORM_W-1:0] tx_power_r;
  logic      [              NORM_W-1:0] obs_power_r;
  logic      [             CROSS_W-1:0] joined;
  int                                   norm_length;

  product_t                             accumulator_r;
  logic      [           OPERAND_W-1:0] operand_a;
  logic      [           OPERAND_W-1:0] operand_b;
  product_t                             product_next;
  // the two squares of |c|^2, later of |g|^2, shared for area
  product_t                             power_term_re_r;
  product_t                             power_term_im_r;
  product_t                             denominator_r;
  product_t                             numerator_re_r;
  product_t                             numerator_im_r;
  product_t                             power_product_r;

  product_t                             rho_sum;
  product_t                             threshold_r;
  logic                                 sticky_r;
  logic                                 quality_low_r;

  product_t                             numerator;
  // shared by the divide and both square roots for area
  logic      [         REMAINDER_W-1:0] remainder_r;
  logic      [           REMAINDER_W:0] trial_remainder;
  logic      [          QUOTIENT_W-1:0] quotient_r;
  logic      [            QUOTIENT_W:0] rounded;
  logic                                 overflow_r;
  logic      [               MAG_W-1:0] magnitude_re_r;
  logic      [               MAG_W-1:0] magnitude_im_r;
  logic                                 limit_re_r;
  logic                                 limit_im_r;
  crb_gain_t                            gain_r;
  logic                                 gain_sat_r;

  logic      [          RADICAND_W-1:0] radicand;
  logic      [          RADICAND_W-1:0] gain_power_r;
  logic      [              ROOT_W-1:0] root_r;
  logic      [              ROOT_W-1:0] root_next;
  logic      [          ROOT_REM_W-1:0] root_remainder_next;
  logic      [              ROOT_W-1:0] root_gain_r;
  logic      [              ROOT_W-1:0] root_peak_r;
  logic      [            SAMPLE_W-1:0] v_peak_r;
  logic      [PRODUCT_W-PEAK_SHIFT-1:0] bound;

  // program counter
  assign last_step = step_r == op_length(op_r) - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      op_r   <= OP_ABS;
      step_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (!busy_r) begin
        if (i_start) begin
          busy_r <= 1'b1;
          op_r   <= OP_ABS;
          step_r <= '0;
        end
      end else if (last_step) begin
        step_r <= '0;
        if (op_r == OP_BOUND) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end else begin
          op_r <= op_t'(op_r + 1'b1);
        end
      end else begin
        step_r <= step_r + 1'b1;
      end
    end
  end

  // shift-and-add multiplier, operand b from its top bit down
  always_comb begin
    case (op_r)
      OP_SQUARE_RE: begin
        operand_a = OPERAND_W'(cross_re_r);
        operand_b = OPERAND_W'(cross_re_r);
      end
      OP_SQUARE_IM: begin
        operand_a = OPERAND_W'(cross_im_r);
        operand_b = OPERAND_W'(cross_im_r);
      end
      OP_NUMERATOR_RE: begin
        operand_a = OPERAND_W'(tx_power_r);
        operand_b = OPERAND_W'(cross_re_r);
      end
      OP_NUMERATOR_IM: begin
        operand_a = OPERAND_W'(tx_power_r);
        operand_b = OPERAND_W'(cross_im_r);
      end
      OP_CROSS: begin
        operand_a = OPERAND_W'(tx_power_r);
        operand_b = OPERAND_W'(obs_power_r);
      end
      OP_GAIN_RE: begin
        operand_a = OPERAND_W'(magnitude_re_r);
        operand_b = OPERAND_W'(magnitude_re_r);
      end
      OP_GAIN_IM: begin
        operand_a = OPERAND_W'(magnitude_im_r);
        operand_b = OPERAND_W'(magnitude_im_r);
      end
      default: begin
        operand_a = OPERAND_W'(root_gain_r) + 1'b1;
        operand_b = OPERAND_W'(root_peak_r) + 1'b1;
      end
    endcase
  end

  assign product_next = ((step_r == '0) ? '0 : (accumulator_r << 1)) +
      (operand_b[STEP_W'(OPERAND_W-1)-step_r] ? PRODUCT_W'(operand_a) : '0);

  // rho times px py from the low bit up, the bits shifted out kept as sticky
  assign rho_sum = ((step_r == '0) ? '0 : accumulator_r) + (i_rho[step_r[3:0]] ? power_product_r : '0);

  // restoring divide of numerator 2^15 by the denominator
  assign numerator = (op_r == OP_DIVIDE_IM) ? numerator_im_r : numerator_re_r;
  assign trial_remainder = {
    remainder_r, (step_r <= STEP_W'(4)) ? numerator[6'(STEP_W'(4)-step_r)] : 1'b0
  };
  assign rounded = ((QUOTIENT_W + 1)'(quotient_r) + 1'b1) >> 1;

  // square root of |g|^2, then of the observation peak
  assign radicand = (op_r == OP_ROOT_PEAK) ? RADICAND_W'(i_obs_peak) : gain_power_r;

  crb_align_sqrt_step #(
      .ROOT_W(ROOT_W)
  ) u_sqrt_step (
      .i_step     (step_r),
      .i_radicand (radicand),
      .i_root     (root_r),
      .i_remainder(remainder_r[ROOT_W:0]),
      .o_root     (root_next),
      .o_remainder(root_remainder_next)
  );

  // normalizing shift of the four sums
  assign joined = abs_re_r | abs_im_r | CROSS_W'(i_tx_power) | CROSS_W'(i_obs_power);
  assign norm_length = bit_length(64'(joined));

  assign bound = (PRODUCT_W - PEAK_SHIFT)'(accumulator_r >> PEAK_SHIFT) + (PRODUCT_W - PEAK_SHIFT)'(2);

  always_ff @(posedge i_clk) begin
    case (op_r)
      OP_ABS: begin
        abs_re_r      <= i_cross_re[CROSS_W-1] ? unsigned'(-i_cross_re) : unsigned'(i_cross_re);
        abs_im_r      <= i_cross_im[CROSS_W-1] ? unsigned'(-i_cross_im) : unsigned'(i_cross_im);
        negative_re_r <= i_cross_re[CROSS_W-1];
        negative_im_r <= i_cross_im[CROSS_W-1];
      end
      OP_NORM:        shift_r <= (norm_length > NORM_W) ? SHIFT_W'(norm_length - NORM_W) : '0;
      OP_SHIFT: begin
        cross_re_r  <= NORM_W'(abs_re_r >> shift_r);
        cross_im_r  <= NORM_W'(abs_im_r >> shift_r);
        tx_power_r  <= NORM_W'(i_tx_power >> shift_r);
        obs_power_r <= NORM_W'(i_obs_power >> shift_r);
      end
      OP_SQUARE_RE, OP_SQUARE_IM, OP_NUMERATOR_RE, OP_NUMERATOR_IM, OP_CROSS,
      OP_GAIN_RE, OP_GAIN_IM, OP_BOUND_PRODUCT: begin
        accumulator_r <= product_next;
        if (last_step) begin
          case (op_r)
            OP_SQUARE_RE, OP_GAIN_RE: power_term_re_r <= product_next;
            OP_SQUARE_IM, OP_GAIN_IM: power_term_im_r <= product_next;
            OP_NUMERATOR_RE: numerator_re_r <= product_next;
            OP_NUMERATOR_IM: numerator_im_r <= product_next;
            OP_CROSS: power_product_r <= product_next;
            default: ;
          endcase
        end
      end
      OP_DENOMINATOR: denominator_r <= power_term_re_r + power_term_im_r;
      OP_RHO: begin
        accumulator_r <= rho_sum >> 1;
        sticky_r      <= (step_r == '0) ? rho_sum[0] : (sticky_r || rho_sum[0]);
        threshold_r   <= rho_sum >> 1;
      end
      OP_QUALITY: begin
        quality_low_r <= !((denominator_r > threshold_r) || (denominator_r == threshold_r && !sticky_r));
      end
      OP_DIVIDE_RE, OP_DIVIDE_IM: begin
        if (step_r == '0) begin
          remainder_r <= REMAINDER_W'(numerator >> 4);
          overflow_r  <= (numerator >> 4) >= denominator_r;
          quotient_r  <= '0;
        end else if (!last_step) begin
          if (PRODUCT_W'(trial_remainder) >= denominator_r) begin
            remainder_r <= REMAINDER_W'(trial_remainder - (REMAINDER_W + 1)'(denominator_r));
            quotient_r  <= {quotient_r[QUOTIENT_W-2:0], 1'b1};
          end else begin
            remainder_r <= REMAINDER_W'(trial_remainder);
            quotient_r  <= {quotient_r[QUOTIENT_W-2:0], 1'b0};
          end
        end else if (op_r == OP_DIVIDE_RE) begin
          magnitude_re_r <= (overflow_r || rounded > (QUOTIENT_W + 1)'(MAG_MAX)) ? MAG_MAX : MAG_W'(rounded);
          limit_re_r <= overflow_r || rounded > (QUOTIENT_W + 1)'(MAG_MAX);
        end else begin
          magnitude_im_r <= (overflow_r || rounded > (QUOTIENT_W + 1)'(MAG_MAX)) ? MAG_MAX : MAG_W'(rounded);
          limit_im_r <= overflow_r || rounded > (QUOTIENT_W + 1)'(MAG_MAX);
        end
      end
      OP_SIGN: begin
        if (denominator_r == '0) begin
          gain_r.i       <= ALIGN_GAIN_W'(MAG_MAX);
          gain_r.q       <= '0;
          gain_sat_r     <= 1'b1;
          magnitude_re_r <= MAG_MAX;
          magnitude_im_r <= '0;
        end else begin
          gain_r.i   <= negative_re_r ? -ALIGN_GAIN_W'(magnitude_re_r) : ALIGN_GAIN_W'(magnitude_re_r);
          gain_r.q   <= negative_im_r ? ALIGN_GAIN_W'(magnitude_im_r) : -ALIGN_GAIN_W'(magnitude_im_r);
          gain_sat_r <= limit_re_r || limit_im_r;
        end
      end
      OP_GAIN_POWER:  gain_power_r <= RADICAND_W'(power_term_re_r + power_term_im_r);
      OP_ROOT_GAIN, OP_ROOT_PEAK: begin
        root_r <= root_next;
        remainder_r <= REMAINDER_W'(root_remainder_next);
        if (last_step) begin
          if (op_r == OP_ROOT_GAIN) begin
            root_gain_r <= root_next;
          end else begin
            root_peak_r <= root_next;
          end
        end
      end
      default: begin
        v_peak_r <= (bound > (PRODUCT_W - PEAK_SHIFT)'(PEAK_LIMIT)) ? PEAK_LIMIT : SAMPLE_W'(bound);
      end
    endcase
  end

  assign o_gain        = gain_r;
  assign o_gain_sat    = gain_sat_r;
  assign o_quality_low = quality_low_r;
  assign o_v_peak      = v_peak_r;
  assign o_done        = done_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("crb_align_solve: start while busy");

  a_root_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && op_r == OP_BOUND_PRODUCT && step_r == '0 |->
                   (64'(root_gain_r) * 64'(root_gain_r) <= 64'(gain_power_r)) &&
                   ((64'(root_gain_r) + 64'd1) * (64'(root_gain_r) + 64'd1) > 64'(gain_power_r)))
  else $error("crb_align_solve: gain root not the floor square root");
  // verilog_format: on
`endif

endmodule
