module crb_dfe_top
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_ctrl_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int NUM_CARRIERS = 4,
    parameter int NUM_STAGES = 3,
    parameter int NUM_GENERATORS = 8,
    parameter int NUM_BRANCHES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // carrier inputs
    input  logic [IQ_W-1:0] i_car_tdata [NUM_CHAINS][NUM_CARRIERS],
    input  logic            i_car_tvalid[NUM_CHAINS][NUM_CARRIERS],
    output logic            o_car_tready[NUM_CHAINS][NUM_CARRIERS],

    // DAC outputs
    output logic [2*IQ_W-1:0] o_dac_tdata [NUM_CHAINS],
    output logic              o_dac_tvalid[NUM_CHAINS],
    input  logic              i_dac_tready[NUM_CHAINS],

    // observation receiver
    input  logic [     2*IQ_W-1:0] i_obs_tdata,
    input  logic                   i_obs_tvalid,
    output logic                   o_obs_tready,
    output logic [CHAIN_IDX_W-1:0] o_obs_chain_sel,

    // timing
    input logic i_tdd_dl_en,
    input logic i_symbol_strobe,

    // APB4 registers
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    input  logic [APB_PROT_W-1:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // AXI4 memory port
    input  logic [   AXI_ID_W-1:0] i_awid,
    input  logic [ AXI_ADDR_W-1:0] i_awaddr,
    input  logic [  AXI_LEN_W-1:0] i_awlen,
    input  logic [ AXI_SIZE_W-1:0] i_awsize,
    input  logic [AXI_BURST_W-1:0] i_awburst,
    input  logic                   i_awvalid,
    output logic                   o_awready,
    input  logic [ AXI_DATA_W-1:0] i_wdata,
    input  logic [ AXI_STRB_W-1:0] i_wstrb,
    input  logic                   i_wlast,
    input  logic                   i_wvalid,
    output logic                   o_wready,
    output logic [   AXI_ID_W-1:0] o_bid,
    output logic [ AXI_RESP_W-1:0] o_bresp,
    output logic                   o_bvalid,
    input  logic                   i_bready,
    input  logic [   AXI_ID_W-1:0] i_arid,
    input  logic [ AXI_ADDR_W-1:0] i_araddr,
    input  logic [  AXI_LEN_W-1:0] i_arlen,
    input  logic [ AXI_SIZE_W-1:0] i_arsize,
    input  logic [AXI_BURST_W-1:0] i_arburst,
    input  logic                   i_arvalid,
    output logic                   o_arready,
    output logic [   AXI_ID_W-1:0] o_rid,
    output logic [ AXI_DATA_W-1:0] o_rdata,
    output logic [ AXI_RESP_W-1:0] o_rresp,
    output logic                   o_rlast,
    output logic                   o_rvalid,
    input  logic                   i_rready,

    // interrupt
    output logic o_irq
);

  logic                                slot_start;
  logic                                slot_sym;
  logic                                slot_dl;
  logic                                started;
  logic                                strobe_err;

  logic                                chain_flush   [NUM_CHAINS];
  crb_carrier_cfg_t                    car_cfg       [NUM_CHAINS] [NUM_CARRIERS];
  logic             [CFR_THRESH_W-1:0] cfr_thresh    [NUM_CHAINS] [  NUM_STAGES];
  crb_cfr_cfg_t                        cfr_cfg       [NUM_CHAINS] [  NUM_STAGES];
  logic                                plan_armed    [NUM_CHAINS];
  logic                                plan_inflight [NUM_CHAINS];
  logic                                plan_lock     [NUM_CHAINS];
  logic                                plan_taken    [NUM_CHAINS];
  logic                                plan_done     [NUM_CHAINS];
  logic                                dpd_bypass    [NUM_CHAINS];
  crb_dpd_tap_t                        dpd_tap       [NUM_CHAINS] [NUM_BRANCHES];
  crb_dpd_tap_t                        dpd_tap_active[NUM_CHAINS] [NUM_BRANCHES];
  logic                                swap_req      [NUM_CHAINS];
  logic                                swap_pending  [NUM_CHAINS];
  logic                                swap_done     [NUM_CHAINS];
  logic                                lut_bank      [NUM_CHAINS];
  crb_oc_cfg_t                         oc_cfg        [NUM_CHAINS];
  logic                                trip          [NUM_CHAINS];
  logic                                gate_open     [NUM_CHAINS];
  crb_mem_req_t                        lut_req       [NUM_CHAINS];
  crb_mem_rsp_t                        lut_rsp       [NUM_CHAINS];
  crb_mem_req_t                        pulse_req     [NUM_CHAINS];
  crb_mem_rsp_t                        pulse_rsp     [NUM_CHAINS];
  logic                                running       [NUM_CHAINS];
  logic                                pulse_bank    [NUM_CHAINS];
  logic                                pulse_draining[NUM_CHAINS];
  logic                                underflow     [NUM_CHAINS] [NUM_CARRIERS];
  crb_event_t                          comb_sat      [NUM_CHAINS];
  crb_event_t                          cfr_sat       [NUM_CHAINS] [  NUM_STAGES];
  crb_event_t                          cfr_clip      [NUM_CHAINS] [  NUM_STAGES];
  crb_event_t                          peak_det      [NUM_CHAINS] [  NUM_STAGES];
  crb_event_t                          peak_drop     [NUM_CHAINS] [  NUM_STAGES];
  logic                                drop_valid    [NUM_CHAINS] [  NUM_STAGES];
  crb_drop_rec_t                       drop_rec      [NUM_CHAINS] [  NUM_STAGES];
  crb_event_t                          dpd_sat       [NUM_CHAINS];
  crb_event_t                          out_sat       [NUM_CHAINS];
  crb_event_t                          dac_drop      [NUM_CHAINS];

  // register blocks from 0x8000
  localparam logic [EXT_BLOCKS-1:0] EXT_PRESENT =
      EXT_BLOCKS'((1 << EXT_ADAPT) | (1 << (EXT_ADAPT + 1)) | (1 << EXT_STATS) | (1 << EXT_PROTECT));

  crb_reg_cmd_t       ext_cmd          [      EXT_BLOCKS];
  crb_reg_rsp_t       ext_rsp          [      EXT_BLOCKS];
  logic               ext_irq          [      EXT_BLOCKS];
  crb_reg_cmd_t       adapt_cmd        [EXT_ADAPT_BLOCKS];
  crb_reg_rsp_t       adapt_rsp        [EXT_ADAPT_BLOCKS];
  logic               adapt_irq;
  crb_reg_rsp_t       stats_rsp;
  logic               stats_irq;
  crb_reg_rsp_t       protect_rsp;
  logic               protect_irq;

  // adaptation engine
  logic         [1:0] sw_obs_chain_sel;
  logic               reg_swap_req     [      NUM_CHAINS];
  logic               engine_swap_req  [      NUM_CHAINS];
  logic               lut_own          [      NUM_CHAINS];
  crb_dpd_tap_t       lut_tap          [      NUM_CHAINS] [NUM_BRANCHES];
  crb_lut_wr_t        engine_lut_wr;
  crb_lut_wr_t        lut_wr_r         [      NUM_CHAINS];
  logic               swap_withdraw    [      NUM_CHAINS];
  crb_cap_req_t       cap_req;
  crb_mem_rsp_t       cap_rsp;

  // statistics and protection
  logic               bypass_force     [      NUM_CHAINS];
  crb_duc_sat_t       duc_sat          [      NUM_CHAINS] [NUM_CARRIERS];
  crb_stream_t        cfr_in           [      NUM_CHAINS];
  crb_stream_t        dpd_in           [      NUM_CHAINS];
  crb_stream_t        dpd_out          [      NUM_CHAINS];

  // slot schedule and strobes
  crb_timing u_timing (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_symbol_strobe(i_symbol_strobe),
      .i_tdd_dl_en    (i_tdd_dl_en),
      .o_slot_start   (slot_start),
      .o_slot_sym     (slot_sym),
      .o_slot_dl      (slot_dl),
      .o_started      (started),
      .o_strobe_err   (strobe_err)
  );

  // register file
  crb_regs #(
      .NUM_CHAINS    (NUM_CHAINS),
      .NUM_CARRIERS  (NUM_CARRIERS),
      .NUM_STAGES    (NUM_STAGES),
      .NUM_GENERATORS(NUM_GENERATORS),
      .NUM_BRANCHES  (NUM_BRANCHES),
      .EXT_PRESENT   (EXT_PRESENT)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
      .i_started       (started),
      .i_strobe_err    (strobe_err),
      .o_obs_chain_sel (sw_obs_chain_sel),
      .o_chain_flush   (chain_flush),
      .o_ext_cmd       (ext_cmd),
      .i_ext_rsp       (ext_rsp),
      .i_ext_irq       (ext_irq),
      .o_car_cfg       (car_cfg),
      .o_cfr_thresh    (cfr_thresh),
      .o_cfr_cfg       (cfr_cfg),
      .o_plan_armed    (plan_armed),
      .o_plan_inflight (plan_inflight),
      .o_plan_lock     (plan_lock),
      .i_plan_taken    (plan_taken),
      .i_plan_done     (plan_done),
      .o_dpd_bypass    (dpd_bypass),
      .o_dpd_tap       (dpd_tap),
      .i_dpd_tap_active(dpd_tap_active),
      .o_swap_req      (reg_swap_req),
      .i_swap_pending  (swap_pending),
      .i_swap_done     (swap_done),
      .i_lut_bank      (lut_bank),
      .i_lut_own       (lut_own),
      .o_oc_cfg        (oc_cfg),
      .i_running       (running),
      .i_pulse_bank    (pulse_bank),
      .i_pulse_draining(pulse_draining),
      .i_underflow     (underflow),
      .i_comb_sat      (comb_sat),
      .i_cfr_sat       (cfr_sat),
      .i_cfr_clip      (cfr_clip),
      .i_peak_det      (peak_det),
      .i_peak_drop     (peak_drop),
      .i_drop_valid    (drop_valid),
      .i_drop_rec      (drop_rec),
      .i_dpd_sat       (dpd_sat),
      .i_out_sat       (out_sat),
      .i_dac_drop      (dac_drop)
  );

  // memory port
  crb_axi_mem #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_STAGES  (NUM_STAGES),
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_axi_mem (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_awid     (i_awid),
      .i_awaddr   (i_awaddr),
      .i_awlen    (i_awlen),
      .i_awsize   (i_awsize),
      .i_awburst  (i_awburst),
      .i_awvalid  (i_awvalid),
      .o_awready  (o_awready),
      .i_wdata    (i_wdata),
      .i_wstrb    (i_wstrb),
      .i_wlast    (i_wlast),
      .i_wvalid   (i_wvalid),
      .o_wready   (o_wready),
      .o_bid      (o_bid),
      .o_bresp    (o_bresp),
      .o_bvalid   (o_bvalid),
      .i_bready   (i_bready),
      .i_arid     (i_arid),
      .i_araddr   (i_araddr),
      .i_arlen    (i_arlen),
      .i_arsize   (i_arsize),
      .i_arburst  (i_arburst),
      .i_arvalid  (i_arvalid),
      .o_arready  (o_arready),
      .o_rid      (o_rid),
      .o_rdata    (o_rdata),
      .o_rresp    (o_rresp),
      .o_rlast    (o_rlast),
      .o_rvalid   (o_rvalid),
      .i_rready   (i_rready),
      .o_lut_req  (lut_req),
      .i_lut_rsp  (lut_rsp),
      .o_pulse_req(pulse_req),
      .i_pulse_rsp(pulse_rsp),
      .o_cap_req  (cap_req),
      .i_cap_rsp  (cap_rsp)
  );

  // transmit chains
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    assign swap_req[c] = reg_swap_req[c] || engine_swap_req[c];

    // engine writes, registered per chain
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lut_wr_r[c].valid <= 1'b0;
      end else begin
        lut_wr_r[c].valid <= engine_lut_wr.valid && (32'(engine_lut_wr.chain) == c);
      end
    end

    always_ff @(posedge i_clk) begin
      lut_wr_r[c].chain <= CHAIN_IDX_W'(c);
      lut_wr_r[c].entry <= engine_lut_wr.entry;
      lut_wr_r[c].data  <= engine_lut_wr.data;
    end

    crb_tx_chain #(
        .NUM_CARRIERS  (NUM_CARRIERS),
        .NUM_STAGES    (NUM_STAGES),
        .NUM_GENERATORS(NUM_GENERATORS),
        .NUM_BRANCHES  (NUM_BRANCHES)
    ) u_chain (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_flush         (chain_flush[c]),
        .i_slot_start    (slot_start),
        .i_slot_sym      (slot_sym),
        .i_slot_dl       (slot_dl),
        .i_car_tdata     (i_car_tdata[c]),
        .i_car_tvalid    (i_car_tvalid[c]),
        .o_car_tready    (o_car_tready[c]),
        .i_car_cfg       (car_cfg[c]),
        .i_cfr_thresh    (cfr_thresh[c]),
        .i_cfr_cfg       (cfr_cfg[c]),
        .i_plan_armed    (plan_armed[c]),
        .i_plan_inflight (plan_inflight[c]),
        .i_plan_lock     (plan_lock[c]),
        .o_plan_taken    (plan_taken[c]),
        .o_plan_done     (plan_done[c]),
        .i_dpd_bypass    (dpd_bypass[c]),
        .i_dpd_tap       (dpd_tap[c]),
        .o_dpd_tap_active(dpd_tap_active[c]),
        .i_swap_req      (swap_req[c]),
        .i_swap_withdraw (swap_withdraw[c]),
        .o_swap_pending  (swap_pending[c]),
        .o_swap_done     (swap_done[c]),
        .o_lut_bank      (lut_bank[c]),
        .i_lut_own       (lut_own[c]),
        .i_lut_tap       (lut_tap[c]),
        .i_lut_wr        (lut_wr_r[c]),
        .i_bypass_force  (bypass_force[c]),
        .i_oc_cfg        (oc_cfg[c]),
        .i_trip          (trip[c]),
        .o_gate_open     (gate_open[c]),
        .i_lut_req       (lut_req[c]),
        .o_lut_rsp       (lut_rsp[c]),
        .i_pulse_req     (pulse_req[c]),
        .o_pulse_rsp     (pulse_rsp[c]),
        .o_running       (running[c]),
        .o_pulse_bank    (pulse_bank[c]),
        .o_pulse_draining(pulse_draining[c]),
        .o_underflow     (underflow[c]),
        .o_comb_sat      (comb_sat[c]),
        .o_cfr_sat       (cfr_sat[c]),
        .o_cfr_clip      (cfr_clip[c]),
        .o_peak_det      (peak_det[c]),
        .o_peak_drop     (peak_drop[c]),
        .o_drop_valid    (drop_valid[c]),
        .o_drop_rec      (drop_rec[c]),
        .o_dpd_sat       (dpd_sat[c]),
        .o_out_sat       (out_sat[c]),
        .o_dac_drop      (dac_drop[c]),
        .o_duc_sat       (duc_sat[c]),
        .o_cfr_in        (cfr_in[c]),
        .o_dpd_in        (dpd_in[c]),
        .o_dpd_out       (dpd_out[c]),
        .o_dac_tdata     (o_dac_tdata[c]),
        .o_dac_tvalid    (o_dac_tvalid[c]),
        .i_dac_tready    (i_dac_tready[c])
    );
  end

  // adaptation engine
  assign adapt_cmd[0] = ext_cmd[EXT_ADAPT];
  assign adapt_cmd[1] = ext_cmd[EXT_ADAPT+1];

  crb_adapt_engine #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_adapt (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_dpd_out         (dpd_out),
      .i_gate_open       (gate_open),
      .i_chain_flush     (chain_flush),
      .i_swap_pending    (swap_pending),
      .i_swap_done       (swap_done),
      .o_lut_own         (lut_own),
      .o_swap_req        (engine_swap_req),
      .o_swap_withdraw   (swap_withdraw),
      .o_lut_tap         (lut_tap),
      .o_lut_wr          (engine_lut_wr),
      .i_obs_tdata       (i_obs_tdata),
      .i_obs_tvalid      (i_obs_tvalid),
      .o_obs_tready      (o_obs_tready),
      .i_sw_obs_chain_sel(sw_obs_chain_sel),
      .o_obs_chain_sel   (o_obs_chain_sel),
      .i_reg_cmd         (adapt_cmd),
      .o_reg_rsp         (adapt_rsp),
      .o_irq             (adapt_irq),
      .i_cap_req         (cap_req),
      .o_cap_rsp         (cap_rsp)
  );

  // statistics
  crb_stats #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CARRIERS(NUM_CARRIERS),
      .NUM_STAGES  (NUM_STAGES)
  ) u_stats (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfr_in   (cfr_in),
      .i_dpd_in   (dpd_in),
      .i_dpd_out  (dpd_out),
      .i_peak_det (peak_det),
      .i_peak_drop(peak_drop),
      .i_duc_sat  (duc_sat),
      .i_reg_cmd  (ext_cmd[EXT_STATS]),
      .o_reg_rsp  (stats_rsp),
      .o_irq      (stats_irq)
  );

  // protection
  crb_protect #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_protect (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_chain_flush(chain_flush),
      .i_dpd_in     (dpd_in),
      .i_dpd_out    (dpd_out),
      .o_trip       (trip),
      .o_bypass     (bypass_force),
      .i_reg_cmd    (ext_cmd[EXT_PROTECT]),
      .o_reg_rsp    (protect_rsp),
      .o_irq        (protect_irq)
  );

  // the engine has one interrupt for its two blocks, shown at block 0
  always_comb begin
    for (int k = 0; k < EXT_BLOCKS; k++) begin
      ext_rsp[k] = '0;
      ext_irq[k] = 1'b0;
    end
    ext_rsp[EXT_ADAPT]   = adapt_rsp[0];
    ext_rsp[EXT_ADAPT+1] = adapt_rsp[1];
    ext_rsp[EXT_STATS]   = stats_rsp;
    ext_rsp[EXT_PROTECT] = protect_rsp;
    ext_irq[EXT_ADAPT]   = adapt_irq;
    ext_irq[EXT_STATS]   = stats_irq;
    ext_irq[EXT_PROTECT] = protect_irq;
  end

  // build sizes within the register and memory maps
  if (NUM_CHAINS < 1 || NUM_CHAINS > NUM_CHAINS_MAX) begin : g_chains_range
    $error("NUM_CHAINS must be 1 to %0d", NUM_CHAINS_MAX);
  end
  if (NUM_CARRIERS < 1 || NUM_CARRIERS > NUM_CARRIERS_MAX) begin : g_carriers_range
    $error("NUM_CARRIERS must be 1 to %0d", NUM_CARRIERS_MAX);
  end
  if (NUM_STAGES < 1 || NUM_STAGES > NUM_STAGES_MAX) begin : g_stages_range
    $error("NUM_STAGES must be 1 to %0d", NUM_STAGES_MAX);
  end
  if (NUM_GENERATORS < 1 || NUM_GENERATORS > NUM_GENERATORS_MAX) begin : g_generators_range
    $error("NUM_GENERATORS must be 1 to %0d", NUM_GENERATORS_MAX);
  end
  if (NUM_BRANCHES < 1 || NUM_BRANCHES > NUM_BRANCHES_MAX) begin : g_branches_range
    $error("NUM_BRANCHES must be 1 to %0d", NUM_BRANCHES_MAX);
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_lut_wr_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    engine_lut_wr.valid |-> 32'(engine_lut_wr.chain) < NUM_CHAINS)
  else $error("crb_dfe_top: engine write to chain %0d, which is not built", engine_lut_wr.chain);

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_check
    a_engine_swap_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) engine_swap_req[c] |-> lut_own[c])
    else $error("crb_dfe_top: engine swap request for chain %0d without ownership", c);

    a_one_swap_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(engine_swap_req[c] && reg_swap_req[c]))
    else $error("crb_dfe_top: software and engine swap requests for chain %0d in one clock", c);
  end
`endif
  // verilog_format: on

endmodule
