module crb_tx_chain
  import crb_pkg::*;
  import crb_adapt_pkg::*;
#(
    parameter int NUM_CARRIERS = 4,
    parameter int NUM_STAGES = 3,
    parameter int NUM_GENERATORS = 8,
    parameter int NUM_BRANCHES = 12
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // input slot schedule
    input logic i_slot_start,
    input logic i_slot_sym,
    input logic i_slot_dl,

    // carrier ports
    input  logic [IQ_W-1:0] i_car_tdata [NUM_CARRIERS],
    input  logic            i_car_tvalid[NUM_CARRIERS],
    output logic            o_car_tready[NUM_CARRIERS],

    // carrier plan
    input  crb_carrier_cfg_t                    i_car_cfg      [NUM_CARRIERS],
    input  logic             [CFR_THRESH_W-1:0] i_cfr_thresh   [  NUM_STAGES],
    input  crb_cfr_cfg_t                        i_cfr_cfg      [  NUM_STAGES],
    input  logic                                i_plan_armed,
    input  logic                                i_plan_inflight,
    input  logic                                i_plan_lock,
    output logic                                o_plan_taken,
    output logic                                o_plan_done,

    // predistortion control
    input  logic         i_dpd_bypass,
    input  crb_dpd_tap_t i_dpd_tap       [NUM_BRANCHES],
    output crb_dpd_tap_t o_dpd_tap_active[NUM_BRANCHES],
    input  logic         i_swap_req,
    input  logic         i_swap_withdraw,
    output logic         o_swap_pending,
    output logic         o_swap_done,
    output logic         o_lut_bank,

    // adaptation engine
    input logic         i_lut_own,
    input crb_dpd_tap_t i_lut_tap     [NUM_BRANCHES],
    input crb_lut_wr_t  i_lut_wr,
    input logic         i_bypass_force,

    // output conditioner
    input  crb_oc_cfg_t i_oc_cfg,
    input  logic        i_trip,
    output logic        o_gate_open,

    // memory access
    input  crb_mem_req_t i_lut_req,
    output crb_mem_rsp_t o_lut_rsp,
    input  crb_mem_req_t i_pulse_req,
    output crb_mem_rsp_t o_pulse_rsp,

    // status
    output logic o_running,
    output logic o_pulse_bank,
    output logic o_pulse_draining,

    // events
    output logic          o_underflow [NUM_CARRIERS],
    output crb_event_t    o_comb_sat,
    output crb_event_t    o_cfr_sat   [  NUM_STAGES],
    output crb_event_t    o_cfr_clip  [  NUM_STAGES],
    output crb_event_t    o_peak_det  [  NUM_STAGES],
    output crb_event_t    o_peak_drop [  NUM_STAGES],
    output logic          o_drop_valid[  NUM_STAGES],
    output crb_drop_rec_t o_drop_rec  [  NUM_STAGES],
    output crb_event_t    o_dpd_sat,
    output crb_event_t    o_out_sat,
    output crb_event_t    o_dac_drop,
    output crb_duc_sat_t  o_duc_sat   [NUM_CARRIERS],

    // observed streams
    output crb_stream_t o_cfr_in,
    output crb_stream_t o_dpd_in,
    output crb_stream_t o_dpd_out,

    // DAC port
    output logic [2*IQ_W-1:0] o_dac_tdata,
    output logic              o_dac_tvalid,
    input  logic              i_dac_tready
);

  localparam int PULSE_STAGE_LSB = PULSE_TAP_W;
  localparam int SPLIT_MARK_W = 3;

  crb_stream_t                          duc_stream;
  crb_stream_t                          cfr_stream     [NUM_STAGES+1];
  crb_stream_t                          dpd_stream;
  crb_stream_t                          oc_stream;

  logic              [SPLIT_MARK_W-1:0] split_mark_in;
  crb_iq_t                              split_sample_in[       LANES];
  logic                                 split_valid;
  logic              [SPLIT_MARK_W-1:0] split_mark;
  crb_iq_t                              split_sample   [       LANES];
  crb_band_iq_t                         split_band_a   [       LANES];
  crb_band_iq_t                         split_band_b   [       LANES];
  crb_split_stream_t                    split_stream;

  logic                                 stage_bank     [  NUM_STAGES];
  logic                                 stage_draining [  NUM_STAGES];
  logic                                 stage_plan_done[  NUM_STAGES];
  crb_mem_req_t                         stage_req      [  NUM_STAGES];
  crb_mem_rsp_t                         stage_rsp      [  NUM_STAGES];

  crb_dpd_tap_t                         dpd_tap        [NUM_BRANCHES];
  logic                                 tap_engine_r;
  logic                                 dpd_bypass;

  // upconverter
  crb_duc #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_duc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_slot_start   (i_slot_start),
      .i_slot_sym     (i_slot_sym),
      .i_slot_dl      (i_slot_dl),
      .i_car_tdata    (i_car_tdata),
      .i_car_tvalid   (i_car_tvalid),
      .o_car_tready   (o_car_tready),
      .i_car_cfg      (i_car_cfg),
      .i_plan_armed   (i_plan_armed),
      .i_plan_inflight(i_plan_inflight),
      .o_plan_taken   (o_plan_taken),
      .o_stream       (duc_stream),
      .o_underflow    (o_underflow),
      .o_comb_sat     (o_comb_sat),
      .o_car_sat      (o_duc_sat)
  );

  assign cfr_stream[0] = duc_stream;

  // crest factor reduction
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    always_comb begin
      stage_req[s] = i_pulse_req;
      stage_req[s].valid = i_pulse_req.valid
                         && (i_pulse_req.addr[PULSE_STAGE_LSB+:STAGE_W] == STAGE_W'(s));
      stage_req[s].addr = MEM_ADDR_W'(i_pulse_req.addr[PULSE_TAP_W-1:0]);
    end

    crb_cfr_stage #(
        .STAGE         (s),
        .NUM_GENERATORS(NUM_GENERATORS),
        .CLIP          (s == NUM_STAGES - 1)
    ) u_cfr_stage (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_flush        (i_flush),
        .i_stream       (cfr_stream[s]),
        .o_stream       (cfr_stream[s+1]),
        .i_thresh       (i_cfr_thresh[s]),
        .i_cfg          (i_cfr_cfg[s]),
        .i_plan_inflight(i_plan_inflight),
        .i_plan_lock    (i_plan_lock),
        .o_plan_done    (stage_plan_done[s]),
        .i_mem_req      (stage_req[s]),
        .o_mem_rsp      (stage_rsp[s]),
        .o_bank         (stage_bank[s]),
        .o_draining     (stage_draining[s]),
        .o_sat          (o_cfr_sat[s]),
        .o_clip         (o_cfr_clip[s]),
        .o_peak_det     (o_peak_det[s]),
        .o_peak_drop    (o_peak_drop[s]),
        .o_drop_valid   (o_drop_valid[s]),
        .o_drop_rec     (o_drop_rec[s])
    );
  end

  // one request per clock and a fixed latency, so at most one stage answers
  always_comb begin
    o_pulse_rsp = '0;
    o_pulse_draining = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      o_pulse_rsp = o_pulse_rsp | stage_rsp[s];
      o_pulse_draining = o_pulse_draining | stage_draining[s];
    end
  end

  assign o_pulse_bank = stage_bank[0];
  assign o_plan_done  = stage_plan_done[NUM_STAGES-1];

  // band split
  always_comb begin
    split_mark_in = {
      cfr_stream[NUM_STAGES].sym, cfr_stream[NUM_STAGES].flip, cfr_stream[NUM_STAGES].dl
    };
    for (int k = 0; k < LANES; k++) begin
      split_sample_in[k] = cfr_stream[NUM_STAGES].sample[k];
    end
  end

  crb_band_split #(
      .NUM_LANES(LANES),
      .MARK_W   (SPLIT_MARK_W)
  ) u_band_split (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (cfr_stream[NUM_STAGES].valid),
      .i_mark  (split_mark_in),
      .i_sample(split_sample_in),
      .o_valid (split_valid),
      .o_mark  (split_mark),
      .o_sample(split_sample),
      .o_band_a(split_band_a),
      .o_band_b(split_band_b)
  );

  always_comb begin
    split_stream = SPLIT_STREAM_IDLE;
    split_stream.valid = split_valid;
    {split_stream.sym, split_stream.flip, split_stream.dl} = split_mark;
    for (int k = 0; k < LANES; k++) begin
      split_stream.sample[k] = split_sample[k];
      split_stream.band_a[k] = split_band_a[k];
      split_stream.band_b[k] = split_band_b[k];
    end
  end

  // predistortion, branch settings of the side whose request made the swap pending
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_engine_r <= 1'b0;
    end else if (i_swap_req && !o_swap_pending) begin
      tap_engine_r <= i_lut_own;
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      dpd_tap[b] = tap_engine_r ? i_lut_tap[b] : i_dpd_tap[b];
    end
  end

  assign dpd_bypass = i_dpd_bypass || i_bypass_force;

  crb_dpd_actuator #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_dpd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_stream       (split_stream),
      .o_stream       (dpd_stream),
      .i_bypass       (dpd_bypass),
      .i_tap          (dpd_tap),
      .o_tap_active   (o_dpd_tap_active),
      .i_swap_req     (i_swap_req),
      .i_swap_withdraw(i_swap_withdraw),
      .o_swap_pending (o_swap_pending),
      .o_swap_done    (o_swap_done),
      .o_bank         (o_lut_bank),
      .i_mem_req      (i_lut_req),
      .o_mem_rsp      (o_lut_rsp),
      .i_lut_own      (i_lut_own),
      .i_lut_wr       (i_lut_wr),
      .o_sat          (o_dpd_sat)
  );

  // output conditioning
  crb_out_cond u_out_cond (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_stream   (dpd_stream),
      .o_stream   (oc_stream),
      .i_cfg      (i_oc_cfg),
      .i_trip     (i_trip),
      .o_gate_open(o_gate_open),
      .o_sat      (o_out_sat)
  );

  crb_dac_port u_dac_port (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_stream(oc_stream),
      .o_tdata (o_dac_tdata),
      .o_tvalid(o_dac_tvalid),
      .i_tready(i_dac_tready),
      .o_drop  (o_dac_drop)
  );

  assign o_running = duc_stream.valid;

  assign o_cfr_in  = duc_stream;
  assign o_dpd_out = dpd_stream;

  // the splitter's delayed u, so that protection and statistics see the actuator's own input
  always_comb begin
    o_dpd_in.valid  = split_stream.valid;
    o_dpd_in.sym    = split_stream.sym;
    o_dpd_in.flip   = split_stream.flip;
    o_dpd_in.dl     = split_stream.dl;
    o_dpd_in.sample = split_stream.sample;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  // the engine withdraws its request before it lets the bank go
  a_engine_swap_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_swap_pending && tap_engine_r |-> i_lut_own)
  else $error("crb_tx_chain: engine swap pending without the bank");
  // verilog_format: on
`endif

endmodule
