// flat ports around one stage, so the C++ side needs no struct packing
module crb_cfr_tb_top
  import crb_pkg::*;
#(
    parameter int STAGE = 0,
    parameter int NUM_GENERATORS = 8,
    parameter bit CLIP = 1'b0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_valid,
    input  logic                      i_sym,
    input  logic                      i_flip,
    input  logic                      i_dl,
    input  logic [          IQ_W-1:0] i_sample0,
    input  logic [          IQ_W-1:0] i_sample1,
    output logic                      o_valid,
    output logic                      o_sym,
    output logic                      o_flip,
    output logic                      o_dl,
    output logic [          IQ_W-1:0] o_sample0,
    output logic [          IQ_W-1:0] o_sample1,
    input  logic [  CFR_THRESH_W-1:0] i_thresh,
    input  logic                      i_bypass,
    input  logic [  CFR_WINDOW_W-1:0] i_window,
    input  logic                      i_plan_inflight,
    input  logic                      i_plan_lock,
    output logic                      o_plan_done,
    input  logic                      i_req_valid,
    input  logic                      i_req_write,
    input  logic [    MEM_ADDR_W-1:0] i_req_addr,
    input  logic [    MEM_DATA_W-1:0] i_req_wdata,
    output logic                      o_rsp_valid,
    output logic                      o_rsp_err,
    output logic [    MEM_DATA_W-1:0] o_rsp_rdata,
    output logic                      o_bank,
    output logic                      o_draining,
    output logic [               1:0] o_sat,
    output logic [               1:0] o_clip,
    output logic [               1:0] o_peak_det,
    output logic [               1:0] o_peak_drop,
    output logic                      o_drop_valid,
    output logic [SAMPLE_INDEX_W-1:0] o_drop_index,
    output logic [       STAGE_W-1:0] o_drop_stage,
    output logic [      SAMPLE_W-1:0] o_drop_magnitude
);

  crb_stream_t   stream_in;
  crb_stream_t   stream_out;
  crb_cfr_cfg_t  cfg;
  crb_mem_req_t  req;
  crb_mem_rsp_t  rsp;
  crb_drop_rec_t drop_rec;

  always_comb begin
    stream_in.valid = i_valid;
    stream_in.sym = i_sym;
    stream_in.flip = i_flip;
    stream_in.dl = i_dl;
    stream_in.sample[0] = i_sample0;
    stream_in.sample[1] = i_sample1;
    cfg.bypass = i_bypass;
    cfg.window = i_window;
    req.valid = i_req_valid;
    req.write = i_req_write;
    req.addr = i_req_addr;
    req.wdata = i_req_wdata;
  end

  crb_cfr_stage #(
      .STAGE         (STAGE),
      .NUM_GENERATORS(NUM_GENERATORS),
      .CLIP          (CLIP)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_stream       (stream_in),
      .o_stream       (stream_out),
      .i_thresh       (i_thresh),
      .i_cfg          (cfg),
      .i_plan_inflight(i_plan_inflight),
      .i_plan_lock    (i_plan_lock),
      .o_plan_done    (o_plan_done),
      .i_mem_req      (req),
      .o_mem_rsp      (rsp),
      .o_bank         (o_bank),
      .o_draining     (o_draining),
      .o_sat          (o_sat),
      .o_clip         (o_clip),
      .o_peak_det     (o_peak_det),
      .o_peak_drop    (o_peak_drop),
      .o_drop_valid   (o_drop_valid),
      .o_drop_rec     (drop_rec)
  );

  always_comb begin
    o_valid = stream_out.valid;
    o_sym = stream_out.sym;
    o_flip = stream_out.flip;
    o_dl = stream_out.dl;
    o_sample0 = stream_out.sample[0];
    o_sample1 = stream_out.sample[1];
    o_rsp_valid = rsp.valid;
    o_rsp_err = rsp.err;
    o_rsp_rdata = rsp.rdata;
    o_drop_index = drop_rec.index;
    o_drop_stage = drop_rec.stage;
    o_drop_magnitude = drop_rec.magnitude;
  end

endmodule
