module crb_duc
  import crb_pkg::*;
  import crb_duc_pkg::*;
#(
    parameter int NUM_CARRIERS = 4
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  logic                        i_slot_start,
    input  logic                        i_slot_sym,
    input  logic                        i_slot_dl,
    input  logic             [IQ_W-1:0] i_car_tdata    [NUM_CARRIERS],
    input  logic                        i_car_tvalid   [NUM_CARRIERS],
    output logic                        o_car_tready   [NUM_CARRIERS],
    input  crb_carrier_cfg_t            i_car_cfg      [NUM_CARRIERS],
    input  logic                        i_plan_armed,
    input  logic                        i_plan_inflight,
    output logic                        o_plan_taken,
    output crb_stream_t                 o_stream,
    output logic                        o_underflow    [NUM_CARRIERS],
    output crb_event_t                  o_comb_sat,
    output crb_duc_sat_t                o_car_sat      [NUM_CARRIERS]
);

  localparam int LATENCY = DUC_LATENCY;
  // x3 events leave the carrier this many clocks ahead of their pair
  localparam int SAT_LEAD = 4;

  logic              slot_r;
  logic              sym_r;
  logic              dl_r;
  logic              flush_r;
  logic              armed_r;
  logic              inflight_r;
  logic              take_r;
  logic              slot_valid;
  logic              run_r;
  logic              dl_hold_r;
  logic              clear;
  logic              pair_valid;
  crb_duc_mark_t     mark_in;
  crb_duc_mark_t     mark_r     [   LATENCY:2];
  crb_duc_mix_pair_t mix        [NUM_CARRIERS];
  crb_pair_t         comb_pair;
  crb_duc_sat_t      car_sat    [NUM_CARRIERS];
  crb_event_t        interp_d_r [NUM_CARRIERS] [SAT_LEAD-1];
  crb_duc_sat_t      car_sat_r  [NUM_CARRIERS];

  // slot schedule and plan inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r     <= 1'b0;
      sym_r      <= 1'b0;
      dl_r       <= 1'b0;
      flush_r    <= 1'b0;
      armed_r    <= 1'b0;
      inflight_r <= 1'b0;
      take_r     <= 1'b0;
    end else begin
      slot_r     <= i_slot_start;
      sym_r      <= i_slot_sym;
      dl_r       <= i_slot_dl;
      flush_r    <= i_flush;
      armed_r    <= i_plan_armed;
      inflight_r <= i_plan_inflight;
      take_r     <= i_slot_start && i_slot_sym && i_plan_armed && !i_flush;
    end
  end

  assign o_plan_taken = take_r;
  assign slot_valid   = slot_r && !flush_r;

  // markers of the three pairs of a slot
  always_comb begin
    mark_in.valid = (slot_r || run_r) && !flush_r;
    mark_in.sym   = slot_valid && sym_r;
    mark_in.flip  = take_r;
    mark_in.dl    = mark_in.valid && (slot_r ? dl_r : dl_hold_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r     <= 1'b0;
      dl_hold_r <= 1'b0;
    end else begin
      run_r <= mark_in.valid;
      if (slot_r) begin
        dl_hold_r <= dl_r;
      end
    end
  end

  // histories are held at zero until the first valid slot after a reset or flush
  assign clear = flush_r || !run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_r) begin
      for (int p = 2; p <= LATENCY; p++) begin
        mark_r[p] <= '0;
      end
    end else begin
      mark_r[2] <= mark_in;
      for (int p = 3; p <= LATENCY; p++) begin
        mark_r[p] <= mark_r[p-1];
      end
    end
  end

  // carriers
  for (genvar k = 0; k < NUM_CARRIERS; k++) begin : g_carrier
    crb_duc_carrier u_carrier (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (i_flush),
        .i_flush_r   (flush_r),
        .i_clear     (clear),
        .i_slot      (slot_r),
        .i_slot_valid(slot_valid),
        .i_take      (take_r),
        .i_armed     (armed_r),
        .i_inflight  (inflight_r),
        .i_cfg       (i_car_cfg[k]),
        .i_tdata     (i_car_tdata[k]),
        .i_tvalid    (i_car_tvalid[k]),
        .o_tready    (o_car_tready[k]),
        .o_underflow (o_underflow[k]),
        .o_mix       (mix[k]),
        .o_sat       (car_sat[k])
    );
  end

  // combiner
  assign pair_valid = mark_r[LATENCY-1].valid && !flush_r;

  crb_duc_combiner #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_combiner (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_mix  (mix),
      .i_valid(pair_valid),
      .o_pair (comb_pair),
      .o_sat  (o_comb_sat)
  );

  // saturation events, x3 counts aligned with their pair on the stream
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_CARRIERS; k++) begin
      interp_d_r[k][0] <= car_sat[k].interp;
      for (int d = 1; d < SAT_LEAD - 1; d++) begin
        interp_d_r[k][d] <= interp_d_r[k][d-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_CARRIERS; k++) car_sat_r[k] <= '0;
    end else begin
      for (int k = 0; k < NUM_CARRIERS; k++) begin
        car_sat_r[k].gain <= car_sat[k].gain;
        car_sat_r[k].halfband <= car_sat[k].halfband;
        car_sat_r[k].interp <= pair_valid ? interp_d_r[k][SAT_LEAD-2] : '0;
      end
    end
  end

  assign o_car_sat = car_sat_r;

  always_comb begin
    o_stream.valid  = mark_r[LATENCY].valid;
    o_stream.sym    = mark_r[LATENCY].sym;
    o_stream.flip   = mark_r[LATENCY].flip;
    o_stream.dl     = mark_r[LATENCY].dl;
    o_stream.sample = comb_pair;
  end

`ifndef SYNTHESIS
  a_slot_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_start |=> !i_slot_start ##1 !i_slot_start ##1 i_slot_start)
  else $error("crb_duc: slot period is not %0d clocks", SLOT_CLOCKS);

  a_sym_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_sym |-> i_slot_start)
  else $error("crb_duc: slot sym outside a slot clock");

  a_valid_continuous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stream.valid && !flush_r |=> o_stream.valid)
  else $error("crb_duc: valid fell without a flush");

  a_valid_low_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |=> !o_stream.valid)
  else $error("crb_duc: valid high during a flush");

  a_markers_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_stream.sym || o_stream.flip || o_stream.dl) |-> o_stream.valid)
  else $error("crb_duc: marker on an invalid pair");

  a_flip_with_sym :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stream.flip |-> o_stream.sym)
  else $error("crb_duc: flip without sym");

  a_sym_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stream.sym |=> !o_stream.sym ##1 !o_stream.sym)
  else $error("crb_duc: sym on two pairs of one slot");

  a_zero_when_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_stream.valid |-> (o_stream.sample == '0))
  else $error("crb_duc: nonzero samples on an invalid pair");

  for (genvar k = 0; k < NUM_CARRIERS; k++) begin : g_sat_check
    a_interp_sat_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_stream.valid |-> (o_car_sat[k].interp == '0))
    else $error("crb_duc: x3 saturation of carrier %0d on an invalid pair", k);
  end

  a_taken_when_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_plan_taken |-> $past(i_plan_armed))
  else $error("crb_duc: plan taken while not armed");

  // verilog_format: off
  // a plan armed between strobes waits for the next one
  c_plan_armed_mid_symbol :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_start && !i_slot_sym && i_plan_armed && !i_flush);

  c_plan_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_plan_taken);
  // verilog_format: on
`endif

endmodule
