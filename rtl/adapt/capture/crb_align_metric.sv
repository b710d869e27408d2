module crb_align_metric
  import crb_adapt_pkg::*;
#(
    parameter int ABS_W = 44,
    parameter int MAG_W = 15,
    parameter int EXP_W = 6
) (
    input  logic               i_clk,
    input  logic [  ABS_W-1:0] i_abs_re,
    input  logic [  ABS_W-1:0] i_abs_im,
    output logic [2*MAG_W-1:0] o_square_re,
    output logic [2*MAG_W-1:0] o_square_im,
    output logic [  EXP_W-1:0] o_exp
);

  logic [  ABS_W-1:0] abs_re_r;
  logic [  ABS_W-1:0] abs_im_r;
  logic [  EXP_W-1:0] exp_r       [1:3];
  logic [  MAG_W-1:0] mant_re_r;
  logic [  MAG_W-1:0] mant_im_r;
  logic [2*MAG_W-1:0] square_re_r;
  logic [2*MAG_W-1:0] square_im_r;
  int                 length;

  // exponent
  assign length = bit_length(64'(i_abs_re | i_abs_im));

  always_ff @(posedge i_clk) begin
    exp_r[1] <= (length > MAG_W) ? EXP_W'(length - MAG_W) : '0;
    abs_re_r <= i_abs_re;
    abs_im_r <= i_abs_im;
  end

  // mantissas
  always_ff @(posedge i_clk) begin
    mant_re_r <= MAG_W'(abs_re_r >> exp_r[1]);
    mant_im_r <= MAG_W'(abs_im_r >> exp_r[1]);
    exp_r[2]  <= exp_r[1];
  end

  // squares
  always_ff @(posedge i_clk) begin
    square_re_r <= mant_re_r * mant_re_r;
    square_im_r <= mant_im_r * mant_im_r;
    exp_r[3]    <= exp_r[2];
  end

  assign o_square_re = square_re_r;
  assign o_square_im = square_im_r;
  assign o_exp       = exp_r[3];

endmodule
