module crb_band_split_props
  import crb_pkg::*;
#(
    parameter int NUM_LANES = 2,
    parameter int MARK_W = 3
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_flush,
    input logic                 i_valid,
    input logic    [MARK_W-1:0] i_mark,
    input crb_iq_t              i_sample[NUM_LANES]
);

  localparam int SUM_W = BAND_W + 1;

  logic                      valid;
  logic         [MARK_W-1:0] mark;
  crb_iq_t                   sample     [NUM_LANES];
  crb_band_iq_t              band_a     [NUM_LANES];
  crb_band_iq_t              band_b     [NUM_LANES];
  logic                      past_valid;

  crb_band_split #(
      .NUM_LANES(NUM_LANES),
      .MARK_W   (MARK_W)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (i_valid),
      .i_mark  (i_mark),
      .i_sample(i_sample),
      .o_valid (valid),
      .o_mark  (mark),
      .o_sample(sample),
      .o_band_a(band_a),
      .o_band_b(band_b)
  );

  // no history before the first clock, also in the simulation twin
  initial past_valid = 1'b0;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
  end

  m_start_in_reset :
  assume property (@(posedge i_clk) past_valid || !i_rst_n);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    // the halves add up to the delayed sample exactly, without wrapping, in every clock
    a_halves_sum :
    assert property (@(posedge i_clk)
      !past_valid
      || ((SUM_W'(band_a[l].i) + SUM_W'(band_b[l].i) == SUM_W'(sample[l].i))
          && (SUM_W'(band_a[l].q) + SUM_W'(band_b[l].q) == SUM_W'(sample[l].q))));
  end

  // a valid beat and a near-extreme half are reachable
  c_valid :
  cover property (@(posedge i_clk) past_valid && valid);

  c_large_half :
  cover property (@(posedge i_clk) past_valid && valid && (band_b[0].i > 17'sd50000));

  // verilog_format: off
`ifndef FORMAL
  // concurrent twins of the property above
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_twin
    s_halves_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid |-> (SUM_W'(band_a[l].i) + SUM_W'(band_b[l].i) == SUM_W'(sample[l].i))
             && (SUM_W'(band_a[l].q) + SUM_W'(band_b[l].q) == SUM_W'(sample[l].q)));

    s_idle_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      past_valid && !valid |-> (sample[l] == '0) && (band_a[l] == '0) && (band_b[l] == '0));
  end
`endif
  // verilog_format: on

endmodule
