module crb_duc_carrier
  import crb_pkg::*;
  import crb_duc_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_flush_r,
    input  logic                         i_clear,
    input  logic                         i_slot,
    input  logic                         i_slot_valid,
    input  logic                         i_take,
    input  logic                         i_armed,
    input  logic                         i_inflight,
    input  crb_carrier_cfg_t             i_cfg,
    input  logic              [IQ_W-1:0] i_tdata,
    input  logic                         i_tvalid,
    output logic                         o_tready,
    output logic                         o_underflow,
    output crb_duc_mix_pair_t            o_mix,
    output crb_duc_sat_t                 o_sat
);

  localparam int GAIN_PRODUCT_W = SAMPLE_W + CAR_GAIN_W + 1;
  localparam int GAIN_ROUNDED_W = GAIN_PRODUCT_W - GAIN_FRAC_W;
  localparam logic signed [GAIN_PRODUCT_W-1:0] GAIN_HALF = GAIN_PRODUCT_W'(2 ** (GAIN_FRAC_W - 1));
  localparam int MARK_STAGES = NCO_LOAD_STAGE;

  crb_carrier_cfg_t                       cfg_r;
  logic                                   clear_hb_r;
  logic                                   clear_x3_r;
  logic              [   SLOT_CLOCKS-1:0] phase_hb_r;
  logic              [   SLOT_CLOCKS-1:0] phase_x3_r;
  logic              [     MARK_STAGES:2] valid_d_r;
  logic              [     MARK_STAGES:2] flip_d_r;
  logic                                   enable_r;
  logic              [    CAR_GAIN_W-1:0] gain_r;
  logic                                   flush_load;
  logic                                   enable_used;
  logic              [    CAR_GAIN_W-1:0] gain_used;
  logic                                   slot_enabled;
  logic                                   open;
  logic                                   pop;
  logic                                   empty;
  logic              [          IQ_W-1:0] fifo_data;
  logic                                   underflow_r;

  crb_iq_t                                sample_r;
  logic              [    CAR_GAIN_W-1:0] sample_gain_r;
  logic signed       [GAIN_PRODUCT_W-1:0] gain_i_r;
  logic signed       [GAIN_PRODUCT_W-1:0] gain_q_r;
  crb_iq_t                                gained_nxt;
  logic                                   gain_sat_i;
  logic                                   gain_sat_q;
  crb_iq_t                                gained_r;
  logic                                   gain_sat_r;
  logic                                   hb_sat;
  crb_event_t                             x3_sat;
  crb_iq_t                                hb_in;
  crb_iq_t                                hb_even;
  crb_iq_t                                hb_odd;
  crb_iq_t                                x3_even;
  crb_iq_t                                x3_odd;
  crb_pair_t                              x3_pair;
  logic                                   nco_load;
  crb_duc_osc_pair_t                      osc;

  function automatic logic signed [SAT_IN_W-1:0] gain_round(
      logic signed [GAIN_PRODUCT_W-1:0] value);
    logic signed [GAIN_PRODUCT_W-1:0] rounded;
    logic signed [GAIN_ROUNDED_W-1:0] shifted;
    rounded = value + GAIN_HALF;
    shifted = GAIN_ROUNDED_W'(rounded >>> GAIN_FRAC_W);
    return SAT_IN_W'(shifted);
  endfunction

  // local copies of the shared controls, one per filter because each drives its whole history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
      clear_hb_r <= 1'b1;
      clear_x3_r <= 1'b1;
      phase_hb_r <= '0;
      phase_x3_r <= '0;
    end else begin
      cfg_r <= i_cfg;
      clear_hb_r <= i_clear;
      clear_x3_r <= i_clear;
      phase_hb_r <= {phase_hb_r[1], i_slot, phase_hb_r[2]};
      phase_x3_r <= {phase_x3_r[1], i_slot, phase_x3_r[2]};
    end
  end

  // slot markers, removed by a flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush_r) begin
      valid_d_r <= '0;
      flip_d_r  <= '0;
    end else begin
      valid_d_r <= {valid_d_r[MARK_STAGES-1:2], i_slot_valid};
      flip_d_r  <= {flip_d_r[MARK_STAGES-1:2], i_take};
    end
  end

  // active gain and enable
  assign flush_load  = i_flush_r && (i_inflight || (|flip_d_r));
  assign enable_used = i_take ? cfg_r.enable : enable_r;
  assign gain_used   = i_take ? cfg_r.gain : gain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      gain_r   <= '0;
    end else if (i_take || flush_load) begin
      enable_r <= cfg_r.enable;
      gain_r   <= cfg_r.gain;
    end
  end

  // input port
  assign slot_enabled = i_slot_valid && enable_used;
  assign open         = enable_r || (i_armed && cfg_r.enable);
  assign pop          = slot_enabled && !empty;

  crb_duc_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(IQ_W)
  ) u_fifo (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_open  (open),
      .i_tdata (i_tdata),
      .i_tvalid(i_tvalid),
      .o_tready(o_tready),
      .i_pop   (pop),
      .o_data  (fifo_data),
      .o_empty (empty)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      underflow_r <= 1'b0;
    end else begin
      underflow_r <= slot_enabled && empty;
    end
  end

  assign o_underflow = underflow_r;

  // gain
  always_ff @(posedge i_clk) begin
    sample_r      <= pop ? crb_iq_t'(fifo_data) : '0;
    sample_gain_r <= gain_used;
  end

  always_ff @(posedge i_clk) begin
    gain_i_r <= $signed({sample_r.i[SAMPLE_W-1], sample_r.i}) * $signed({1'b0, sample_gain_r});
    gain_q_r <= $signed({sample_r.q[SAMPLE_W-1], sample_r.q}) * $signed({1'b0, sample_gain_r});
  end

  always_comb begin
    gained_nxt.i = saturate_sample(gain_round(gain_i_r), gain_sat_i);
    gained_nxt.q = saturate_sample(gain_round(gain_q_r), gain_sat_q);
  end

  always_ff @(posedge i_clk) begin
    gained_r   <= gained_nxt;
    gain_sat_r <= gain_sat_i || gain_sat_q;
  end

  // half-band, fed with zero for invalid slots
  assign hb_in = valid_d_r[HIST_WRITE_STAGE] ? gained_r : '0;

  crb_duc_halfband u_halfband (
      .i_clk   (i_clk),
      .i_clear (clear_hb_r),
      .i_shift (phase_hb_r[0]),
      .i_sample(hb_in),
      .i_restart(phase_hb_r[1]),
      .i_middle(phase_hb_r[2]),
      .o_even  (hb_even),
      .o_odd   (hb_odd),
      .o_sat   (hb_sat)
  );

  // x3 interpolator
  assign x3_even = valid_d_r[UH_WRITE_STAGE] ? hb_even : '0;
  assign x3_odd  = valid_d_r[UH_WRITE_STAGE] ? hb_odd : '0;

  crb_duc_x3 u_x3 (
      .i_clk(i_clk),
      .i_clear(clear_x3_r),
      .i_shift(phase_x3_r[2]),
      .i_first(phase_x3_r[0]),
      .i_second(phase_x3_r[1]),
      .i_even(x3_even),
      .i_odd(x3_odd),
      .o_pair(x3_pair),
      .o_sat(x3_sat)
  );

  // oscillator, switched where the marker reaches it
  assign nco_load = flip_d_r[NCO_LOAD_STAGE] || flush_load;

  crb_duc_nco u_nco (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (nco_load),
      .i_freq  (cfg_r.freq),
      .i_offset(cfg_r.phase),
      .o_osc   (osc)
  );

  // saturation events of the samples that enter the next filter
  always_comb begin
    o_sat.gain     = crb_event_t'(gain_sat_r && valid_d_r[HIST_WRITE_STAGE]);
    o_sat.halfband = crb_event_t'(hb_sat && valid_d_r[UH_WRITE_STAGE]);
    o_sat.interp   = x3_sat;
  end

  crb_duc_mixer u_mixer (
      .i_clk (i_clk),
      .i_pair(x3_pair),
      .i_osc (osc),
      .o_mix (o_mix)
  );

`ifndef SYNTHESIS
  a_phase_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      phase_hb_r
  ) && (phase_x3_r == phase_hb_r))
  else $error("crb_duc_carrier: slot phase is not one-hot");

  a_slot_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot |=> !i_slot ##1 !i_slot ##1 i_slot)
  else $error("crb_duc_carrier: slot period is not %0d clocks", SLOT_CLOCKS);

  a_pop_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> i_slot_valid && enable_used)
  else $error("crb_duc_carrier: pop outside a valid slot");

  a_underflow_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pop && (i_slot_valid && enable_used && empty)))
  else $error("crb_duc_carrier: pop and underflow in one slot");

  a_take_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> i_slot_valid)
  else $error("crb_duc_carrier: plan taken outside a valid slot");

  a_open_when_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_valid && enable_used |-> open)
  else $error("crb_duc_carrier: enabled slot with the port closed");
`endif

endmodule
