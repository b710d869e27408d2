module crb_oc_unit_top
  import crb_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic [$bits(crb_stream_t)-1:0] i_stream,
    output logic [$bits(crb_stream_t)-1:0] o_stream,
    input  logic [     OC_INT_DELAY_W-1:0] i_int_delay,
    input  logic [    OC_FRAC_DELAY_W-1:0] i_frac_delay,
    input  logic [          OC_COEF_W-1:0] i_gain,
    input  logic [          OC_COEF_W-1:0] i_iq_ii,
    input  logic [          OC_COEF_W-1:0] i_iq_iq,
    input  logic [          OC_COEF_W-1:0] i_iq_qi,
    input  logic [          OC_COEF_W-1:0] i_iq_qq,
    input  logic [           SAMPLE_W-1:0] i_dc_i,
    input  logic [           SAMPLE_W-1:0] i_dc_q,
    input  logic [     OC_RAMP_LOG2_W-1:0] i_ramp_log2,
    input  logic                           i_trip,
    output logic                           o_gate_open,
    output logic [                    1:0] o_sat,
    output logic [             2*IQ_W-1:0] o_dac_tdata,
    output logic                           o_dac_tvalid,
    input  logic                           i_dac_tready,
    output logic [                    1:0] o_dac_drop
);

  crb_oc_cfg_t cfg;
  crb_stream_t oc_stream;
  crb_event_t  sat;
  crb_event_t  drop;

  always_comb begin
    cfg.int_delay  = i_int_delay;
    cfg.frac_delay = i_frac_delay;
    cfg.gain       = i_gain;
    cfg.iq_ii      = i_iq_ii;
    cfg.iq_iq      = i_iq_iq;
    cfg.iq_qi      = i_iq_qi;
    cfg.iq_qq      = i_iq_qq;
    cfg.dc_i       = i_dc_i;
    cfg.dc_q       = i_dc_q;
    cfg.ramp_log2  = i_ramp_log2;
  end

  crb_out_cond u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_stream   (crb_stream_t'(i_stream)),
      .o_stream   (oc_stream),
      .i_cfg      (cfg),
      .i_trip     (i_trip),
      .o_gate_open(o_gate_open),
      .o_sat      (sat)
  );

  crb_dac_port u_dac_port (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_stream(oc_stream),
      .o_tdata (o_dac_tdata),
      .o_tvalid(o_dac_tvalid),
      .i_tready(i_dac_tready),
      .o_drop  (drop)
  );

  assign o_stream   = oc_stream;
  assign o_sat      = sat;
  assign o_dac_drop = drop;

endmodule
