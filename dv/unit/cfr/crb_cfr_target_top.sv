// three stages in a row, the last one with the clip, and the stage decode of the chain's pulse bus
module crb_cfr_target_top
  import crb_pkg::*;
#(
    parameter int NUM_STAGES = 3,
    parameter int NUM_GENERATORS = 8
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_valid,
    input  logic                                 i_sym,
    input  logic                                 i_flip,
    input  logic [                     IQ_W-1:0] i_sample0,
    input  logic [                     IQ_W-1:0] i_sample1,
    output logic                                 o_valid,
    output logic [                     IQ_W-1:0] o_sample0,
    output logic [                     IQ_W-1:0] o_sample1,
    input  logic [  NUM_STAGES*CFR_THRESH_W-1:0] i_thresh,
    input  logic [             CFR_WINDOW_W-1:0] i_window,
    input  logic                                 i_plan_inflight,
    input  logic                                 i_plan_lock,
    input  logic                                 i_req_valid,
    input  logic                                 i_req_write,
    input  logic [               MEM_ADDR_W-1:0] i_req_addr,
    input  logic [               MEM_DATA_W-1:0] i_req_wdata,
    output logic                                 o_rsp_valid,
    output logic                                 o_rsp_err,
    output logic [             2*NUM_STAGES-1:0] o_peak_det,
    output logic [             2*NUM_STAGES-1:0] o_peak_drop,
    output logic [             2*NUM_STAGES-1:0] o_sat,
    output logic [             2*NUM_STAGES-1:0] o_clip,
    output logic [               NUM_STAGES-1:0] o_drop_valid,
    output logic [NUM_STAGES*SAMPLE_INDEX_W-1:0] o_drop_index
);

  crb_stream_t   stream  [NUM_STAGES+1];
  crb_mem_req_t  req     [  NUM_STAGES];
  crb_mem_rsp_t  rsp     [  NUM_STAGES];
  crb_drop_rec_t drop_rec[  NUM_STAGES];
  crb_cfr_cfg_t  cfg;

  always_comb begin
    stream[0] = STREAM_IDLE;
    stream[0].valid = i_valid;
    stream[0].sym = i_sym;
    stream[0].flip = i_flip;
    stream[0].sample[0] = i_sample0;
    stream[0].sample[1] = i_sample1;
    cfg.bypass = 1'b0;
    cfg.window = i_window;
  end

  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    always_comb begin
      req[s].valid = i_req_valid && (i_req_addr[PULSE_TAP_W+:STAGE_W] == STAGE_W'(s));
      req[s].write = i_req_write;
      req[s].addr  = MEM_ADDR_W'(i_req_addr[PULSE_TAP_W-1:0]);
      req[s].wdata = i_req_wdata;
    end

    crb_cfr_stage #(
        .STAGE         (s),
        .NUM_GENERATORS(NUM_GENERATORS),
        .CLIP          (s == NUM_STAGES - 1)
    ) u_stage (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_flush        (1'b0),
        .i_stream       (stream[s]),
        .o_stream       (stream[s+1]),
        .i_thresh       (i_thresh[s*CFR_THRESH_W+:CFR_THRESH_W]),
        .i_cfg          (cfg),
        .i_plan_inflight(i_plan_inflight),
        .i_plan_lock    (i_plan_lock),
        .o_plan_done    (),
        .i_mem_req      (req[s]),
        .o_mem_rsp      (rsp[s]),
        .o_bank         (),
        .o_draining     (),
        .o_sat          (o_sat[2*s+:2]),
        .o_clip         (o_clip[2*s+:2]),
        .o_peak_det     (o_peak_det[2*s+:2]),
        .o_peak_drop    (o_peak_drop[2*s+:2]),
        .o_drop_valid   (o_drop_valid[s]),
        .o_drop_rec     (drop_rec[s])
    );

    assign o_drop_index[s*SAMPLE_INDEX_W+:SAMPLE_INDEX_W] = drop_rec[s].index;
  end

  always_comb begin
    o_valid = stream[NUM_STAGES].valid;
    o_sample0 = stream[NUM_STAGES].sample[0];
    o_sample1 = stream[NUM_STAGES].sample[1];
    o_rsp_valid = 1'b0;
    o_rsp_err = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      o_rsp_valid = o_rsp_valid | rsp[s].valid;
      o_rsp_err   = o_rsp_err | (rsp[s].valid & rsp[s].err);
    end
  end

endmodule
