module crb_out_cond
  import crb_pkg::*;
  import crb_oc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  crb_stream_t i_stream,
    output crb_stream_t o_stream,
    input  crb_oc_cfg_t i_cfg,

    // gate
    input  logic i_trip,
    output logic o_gate_open,

    output crb_event_t o_sat
);

  localparam int LATENCY = OC_LATENCY;

  localparam int OUTPUT_STAGE = LATENCY;
  localparam int GATE_SHIFT = SAMPLE_W - 1;

  typedef logic signed [PRODUCT_W-1:0] product_t;

  crb_oc_mark_t mark_r      [1:OUTPUT_STAGE-1];
  crb_pair_t    input_r;
  crb_pair_t    delayed;
  logic         delay_sat   [           LANES];
  crb_iq_t      corrected   [           LANES];
  logic         correct_sat [           LANES];
  crb_gate_t    gate_gain   [           LANES];
  logic         gate_open;

  product_t     gated_i_r   [           LANES];
  product_t     gated_q_r   [           LANES];
  crb_iq_t      passed_r    [           LANES];
  logic         pass_r      [           LANES];
  logic         closed_r    [           LANES];
  logic         sat_r       [           LANES];
  logic         open_r;

  crb_stream_t  stream_r;
  crb_event_t   event_r;
  logic         gate_open_r;

  // markers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int p = 1; p < OUTPUT_STAGE; p++) begin
        mark_r[p] <= '0;
      end
    end else begin
      mark_r[1] <= '{
          valid: i_stream.valid,
          sym: i_stream.sym,
          flip: i_stream.flip,
          dl: i_stream.dl
      };
      for (int p = 2; p < OUTPUT_STAGE; p++) begin
        mark_r[p] <= mark_r[p-1];
      end
    end
  end

  // input, invalid and flushed samples are zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || !i_stream.valid) begin
      input_r <= '0;
    end else begin
      input_r <= i_stream.sample;
    end
  end

  // integer and fractional delay
  crb_oc_delay u_delay (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_pair      (input_r),
      .i_int_delay (i_cfg.int_delay),
      .i_frac_delay(i_cfg.frac_delay),
      .o_pair      (delayed),
      .o_sat       (delay_sat)
  );

  // gain, iq correction and dc offset
  for (genvar l = 0; l < LANES; l++) begin : g_correct
    crb_oc_correct u_correct (
        .i_clk   (i_clk),
        .i_sample(delayed[l]),
        .i_sat   (delay_sat[l]),
        .i_gain  (i_cfg.gain),
        .i_iq_ii (i_cfg.iq_ii),
        .i_iq_iq (i_cfg.iq_iq),
        .i_iq_qi (i_cfg.iq_qi),
        .i_iq_qq (i_cfg.iq_qq),
        .i_dc_i  (i_cfg.dc_i),
        .i_dc_q  (i_cfg.dc_q),
        .o_sample(corrected[l]),
        .o_sat   (correct_sat[l])
    );
  end

  // gate gains
  crb_oc_gate u_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_valid    (mark_r[GATE_STAGE].valid),
      .i_dl       (mark_r[GATE_STAGE].dl),
      .i_trip     (i_trip),
      .i_ramp_log2(i_cfg.ramp_log2),
      .o_gain     (gate_gain),
      .o_open     (gate_open)
  );

  // gate product, a full gain passes the sample unchanged
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      gated_i_r[l] <= corrected[l].i * signed'(gate_gain[l][SAMPLE_W-1:0]);
      gated_q_r[l] <= corrected[l].q * signed'(gate_gain[l][SAMPLE_W-1:0]);
      passed_r[l] <= corrected[l];
      pass_r[l] <= gate_gain[l][GATE_W-1];
      closed_r[l] <= (gate_gain[l] == '0);
      sat_r[l] <= correct_sat[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      open_r <= 1'b0;
    end else begin
      open_r <= gate_open;
    end
  end

  // output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stream_r <= STREAM_IDLE;
      event_r <= '0;
      gate_open_r <= 1'b0;
    end else begin
      stream_r.valid <= mark_r[OUTPUT_STAGE-1].valid;
      stream_r.sym <= mark_r[OUTPUT_STAGE-1].sym;
      stream_r.flip <= mark_r[OUTPUT_STAGE-1].flip;
      stream_r.dl <= mark_r[OUTPUT_STAGE-1].dl;
      stream_r.sample <= '0;
      event_r <= '0;
      gate_open_r <= open_r;
      if (mark_r[OUTPUT_STAGE-1].valid) begin
        for (int l = 0; l < LANES; l++) begin
          if (pass_r[l]) begin
            stream_r.sample[l] <= passed_r[l];
          end else begin
            stream_r.sample[l].i <= crb_real_t'((gated_i_r[l] + product_t'(2 ** (GATE_SHIFT - 1))) >>> GATE_SHIFT);
            stream_r.sample[l].q <= crb_real_t'((gated_q_r[l] + product_t'(2 ** (GATE_SHIFT - 1))) >>> GATE_SHIFT);
          end
        end
        event_r <= crb_event_t'(sat_r[0]) + crb_event_t'(sat_r[1]);
      end
    end
  end

  assign o_stream = stream_r;
  assign o_sat = event_r;
  assign o_gate_open = gate_open_r;

`ifndef SYNTHESIS
  for (genvar l = 0; l < LANES; l++) begin : g_check
    a_closed_is_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) closed_r[l] |=> (o_stream.sample[l] == '0))
    else $error("crb_out_cond: closed gate leaks sample %0d", l);
  end

  a_open_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_open |-> o_stream.valid)
  else $error("crb_out_cond: gate open on a beat that is not valid");

  a_invalid_is_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_stream.valid |-> ((o_stream.sample == '0) && (o_sat == '0) && !o_gate_open))
  else $error("crb_out_cond: invalid beat carries data");
`endif

endmodule
