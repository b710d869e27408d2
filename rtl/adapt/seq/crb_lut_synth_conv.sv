module crb_lut_synth_conv
  import crb_pkg::*;
  import crb_adapt_pkg::*;
#(
    parameter int MAG_W = 28
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_valid,
    input  crb_sfloat_t                i_value,
    input  crb_block_exp_t             i_exp_basis,
    input  crb_block_exp_t             i_exp_x,
    output logic                       o_valid,
    output logic                       o_sign,
    output logic           [MAG_W-1:0] o_mag
);

  localparam int SHIFT_W = 11;
  localparam int SIG_W = SF_FRAC_W + 1;
  localparam int OFFSET = 136;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  // stage 1, right shift n = 136 + e_x - e_j - E
  logic                      valid_1_r;
  logic                      sign_1_r;
  logic                      zero_1_r;
  logic        [  SIG_W-1:0] sig_1_r;
  logic signed [SHIFT_W-1:0] shift_1_r;
  logic signed [SHIFT_W-1:0] exp_diff;
  logic signed [SHIFT_W-1:0] exp_part;

  // stage 2, shifted significand with one guard bit
  logic                      valid_2_r;
  logic                      sign_2_r;
  logic                      zero_2_r;
  logic                      sat_2_r;
  logic        [    SIG_W:0] shifted_2_r;
  logic        [    SIG_W:0] shifted;

  // stage 3, rounded magnitude
  logic                      valid_3_r;
  logic                      sign_3_r;
  logic        [  MAG_W-1:0] mag_3_r;
  logic        [    SIG_W:0] rounded;

  always_comb begin
    exp_diff = SHIFT_W'(i_exp_x) - SHIFT_W'(i_exp_basis);
    exp_part = SHIFT_W'(OFFSET) - SHIFT_W'({1'b0, i_value.exp});
  end

  always_ff @(posedge i_clk) begin
    sign_1_r  <= i_value.sign;
    zero_1_r  <= i_value.exp == '0;
    sig_1_r   <= {1'b1, i_value.frac};
    shift_1_r <= exp_diff + exp_part;
  end

  always_comb begin
    shifted = '0;
    if (shift_1_r <= SHIFT_W'(SIG_W)) begin
      shifted = {sig_1_r, 1'b0} >> shift_1_r[4:0];
    end
  end

  always_ff @(posedge i_clk) begin
    sign_2_r    <= sign_1_r;
    zero_2_r    <= zero_1_r;
    sat_2_r     <= shift_1_r < 0;
    shifted_2_r <= shift_1_r < 0 ? '0 : shifted;
  end

  assign rounded = shifted_2_r + (SIG_W + 1)'(1);

  always_ff @(posedge i_clk) begin
    sign_3_r <= sign_2_r;
    if (zero_2_r) begin
      mag_3_r <= '0;
    end else if (sat_2_r) begin
      mag_3_r <= MAG_MAX;
    end else begin
      mag_3_r <= MAG_W'(rounded >> 1);
    end
  end

  // valid pipe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      valid_3_r <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
      valid_3_r <= valid_2_r;
    end
  end

  assign o_valid = valid_3_r;
  assign o_sign  = sign_3_r;
  assign o_mag   = mag_3_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_3_r |-> !$isunknown({sign_3_r, mag_3_r}))
  else $error("crb_lut_synth_conv: unknown coefficient for a valid entry");

  a_zero_exponent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_2_r && zero_2_r |=> mag_3_r == '0)
  else $error("crb_lut_synth_conv: zero coefficient converted to a non-zero magnitude");

  a_empty_after_flush :
  assert property (@(posedge i_clk) !i_rst_n || i_flush |=> !o_valid)
  else $error("crb_lut_synth_conv: valid entry in the clock after a reset or flush");
  // verilog_format: on
`endif

endmodule
