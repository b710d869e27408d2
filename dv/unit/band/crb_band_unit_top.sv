module crb_band_unit_top
  import crb_pkg::*;
  import crb_band_pkg::*;
#(
    parameter int NUM_LANES = 2,
    parameter int MARK_W = 3
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush,
    input  logic                i_valid,
    input  logic [  MARK_W-1:0] i_mark,
    input  logic [    IQ_W-1:0] i_sample [NUM_LANES],
    output logic                o_valid,
    output logic [  MARK_W-1:0] o_mark,
    output logic [    IQ_W-1:0] o_sample [NUM_LANES],
    output logic [2*BAND_W-1:0] o_band_a [NUM_LANES],
    output logic [2*BAND_W-1:0] o_band_b [NUM_LANES],
    output logic [        15:0] o_latency
);

  crb_iq_t      sample_in [NUM_LANES];
  crb_iq_t      sample_out[NUM_LANES];
  crb_band_iq_t band_a    [NUM_LANES];
  crb_band_iq_t band_b    [NUM_LANES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign sample_in[l] = i_sample[l];
    assign o_sample[l]  = sample_out[l];
    assign o_band_a[l]  = band_a[l];
    assign o_band_b[l]  = band_b[l];
  end

  assign o_latency = 16'(band_split_latency(NUM_LANES));

  crb_band_split #(
      .NUM_LANES(NUM_LANES),
      .MARK_W   (MARK_W)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (i_valid),
      .i_mark  (i_mark),
      .i_sample(sample_in),
      .o_valid (o_valid),
      .o_mark  (o_mark),
      .o_sample(sample_out),
      .o_band_a(band_a),
      .o_band_b(band_b)
  );

endmodule
