module crb_duc_nco
  import crb_pkg::*;
  import crb_duc_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_load,
    input  logic              [NCO_W-1:0] i_freq,
    input  logic              [NCO_W-1:0] i_offset,
    output crb_duc_osc_pair_t             o_osc
);

  crb_duc_phase_t acc_r;
  crb_duc_phase_t step_r;
  crb_duc_phase_t offset_r;
  crb_duc_phase_t freq_offset_r;
  crb_duc_phase_t shadow_sum_r;
  crb_duc_phase_t theta_r       [LANES];

  // active step (twice the frequency word) and offset, and their sum for sample 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_sum_r  <= '0;
      step_r        <= '0;
      offset_r      <= '0;
      freq_offset_r <= '0;
    end else begin
      shadow_sum_r <= i_freq + i_offset;
      if (i_load) begin
        step_r        <= {i_freq[NCO_W-2:0], 1'b0};
        offset_r      <= i_offset;
        freq_offset_r <= shadow_sum_r;
      end
    end
  end

  // accumulator, two steps per clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else begin
      acc_r <= acc_r + step_r;
    end
  end

  // phases of the two samples
  always_ff @(posedge i_clk) begin
    theta_r[0] <= acc_r + offset_r;
    theta_r[1] <= acc_r + freq_offset_r;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    crb_duc_sincos u_sincos (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_phase(theta_r[l]),
        .o_osc  (o_osc[l])
    );
  end

`ifndef SYNTHESIS
  // clocks from the accumulator to o_osc
  localparam int DEPTH = 5;
  localparam int SETTLE_W = $clog2(DEPTH + 1);
  localparam logic [SETTLE_W-1:0] SETTLED = SETTLE_W'(DEPTH);
  localparam logic [SETTLE_W-1:0] SETTLE_ONE = SETTLE_W'(1);

  logic [SETTLE_W-1:0] settle_r;

  // pipeline filled from the reset value of the accumulator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (settle_r != SETTLED) begin
      settle_r <= settle_r + SETTLE_ONE;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_check
    a_osc_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || (settle_r != SETTLED))
      (o_osc[l].cos != crb_real_t'(-32768)) && (o_osc[l].sin != crb_real_t'(-32768)))
    else $error("crb_duc_nco: oscillator output out of range");
  end

  // the plan shadow is locked, so the precomputed sum is current at every load
  a_shadow_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> shadow_sum_r == i_freq + i_offset)
  else $error("crb_duc_nco: plan shadow changed just before a load");
`endif

endmodule
