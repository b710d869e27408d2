module crb_adapt_engine
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_ctrl_pkg::*;
  import crb_seq_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int NUM_BRANCHES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // chains
    input  crb_stream_t  i_dpd_out      [NUM_CHAINS],
    input  logic         i_gate_open    [NUM_CHAINS],
    input  logic         i_chain_flush  [NUM_CHAINS],
    input  logic         i_swap_pending [NUM_CHAINS],
    input  logic         i_swap_done    [NUM_CHAINS],
    output logic         o_lut_own      [NUM_CHAINS],
    output logic         o_swap_req     [NUM_CHAINS],
    output logic         o_swap_withdraw[NUM_CHAINS],
    output crb_dpd_tap_t o_lut_tap      [NUM_CHAINS][NUM_BRANCHES],
    output crb_lut_wr_t  o_lut_wr,

    // observation port
    input  logic [     2*IQ_W-1:0] i_obs_tdata,
    input  logic                   i_obs_tvalid,
    output logic                   o_obs_tready,
    input  logic [CHAIN_IDX_W-1:0] i_sw_obs_chain_sel,
    output logic [CHAIN_IDX_W-1:0] o_obs_chain_sel,

    // register blocks 0x8000 (index 0) and 0x9000 (index 1)
    input  crb_reg_cmd_t i_reg_cmd[EXT_ADAPT_BLOCKS],
    output crb_reg_rsp_t o_reg_rsp[EXT_ADAPT_BLOCKS],
    output logic         o_irq,

    // capture regions of the memory port
    input  crb_cap_req_t i_cap_req,
    output crb_mem_rsp_t o_cap_rsp
);

  // adaptation reset
  logic                                  reset_bit;
  logic                                  unit_rst_n;

  // registers
  crb_seq_cfg_t                          cfg;
  logic                                  enable          [  NUM_CHAINS];
  logic                                  start;
  logic            [    CHAIN_IDX_W-1:0] start_chain;
  logic                                  release_buffers;
  crb_basis_t      [      BASIS_MAX-1:0] basis;
  crb_dpd_tap_t                          tap             [NUM_BRANCHES];

  // ownership
  logic                                  held            [  NUM_CHAINS];
  logic                                  tap_load        [  NUM_CHAINS];
  crb_dpd_tap_t                          fit_tap         [NUM_BRANCHES];
  logic                                  swap_req        [  NUM_CHAINS];

  // sequencer
  logic                                  obs_drive;
  logic            [    CHAIN_IDX_W-1:0] seq_chain;
  crb_seq_state_t                        seq_state;
  logic                                  buffers;
  crb_seq_event_t                        seq_event;
  logic                                  dl              [  NUM_CHAINS];
  logic            [    CHAIN_IDX_W-1:0] obs_chain_sel;

  // capture
  logic                                  cap_start;
  crb_cap_cfg_t                          cap_cfg;
  logic                                  cap_busy;
  logic                                  cap_done;
  crb_cap_meas_t                         cap_meas;
  crb_cap_rd_t                           cap_rd;
  crb_cap_rdata_t                        cap_rdata;

  // alignment
  logic                                  align_start;
  crb_align_cfg_t                        align_cfg;
  logic                                  align_busy;
  logic                                  align_est_done;
  crb_align_res_t                        align_res;
  logic                                  pass_req;
  crb_fit_pair_t                         pair;

  // accumulation
  logic                                  accum_start;
  crb_fit_cfg_t                          fit_cfg;
  logic            [       SAMPLE_W-1:0] v_peak;
  logic                                  accum_busy;
  logic                                  accum_done;
  logic                                  prob_rd_en;
  logic            [    PROB_ADDR_W-1:0] prob_rd_addr;
  crb_prob_entry_t                       prob_rd_data;
  crb_block_exp_t                        block_exp       [ BASIS_MAX+1];

  // solution
  logic                                  solver_start;
  logic            [      BASIS_MAX-1:0] used;
  crb_solver_cfg_t                       solver_cfg;
  logic                                  solver_busy;
  logic                                  solver_done;
  crb_ill_t                              ill;
  crb_scomplex_t                         coef            [   BASIS_MAX];

  // synthesis
  logic                                  synth_start;
  logic                                  synth_abort;
  logic                                  synth_busy;
  logic                                  synth_done;
  logic            [LUT_SAT_COUNT_W-1:0] sat_count;

  // the reset bit is a register, so the units see it one clock after its apply clock
  assign unit_rst_n = i_rst_n && !reset_bit;

  // register blocks
  crb_regs_adapt #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_regs_adapt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd        (i_reg_cmd[0]),
      .o_rsp        (o_reg_rsp[0]),
      .o_irq        (o_irq),
      .o_cfg        (cfg),
      .o_enable     (enable),
      .o_reset      (reset_bit),
      .o_start      (start),
      .o_start_chain(start_chain),
      .o_release    (release_buffers),
      .i_state      (seq_state),
      .i_chain      (seq_chain),
      .i_buffers    (buffers),
      .i_own        (o_lut_own),
      .i_event      (seq_event),
      .i_meas       (cap_meas),
      .i_align      (align_res),
      .i_ill        (ill),
      .i_sat_count  (sat_count)
  );

  crb_regs_basis #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_regs_basis (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd  (i_reg_cmd[1]),
      .o_rsp  (o_reg_rsp[1]),
      .o_basis(basis),
      .o_tap  (tap),
      .i_coef (coef)
  );

  // lut ownership per chain
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_own
    crb_adapt_own #(
        .NUM_BRANCHES(NUM_BRANCHES)
    ) u_own (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_hold     (enable[c] && !reset_bit),
        .i_flush    (i_chain_flush[c]),
        .i_swap_req (swap_req[c]),
        .i_swap_done(i_swap_done[c]),
        .i_tap_load (tap_load[c]),
        .i_tap      (fit_tap),
        .o_own      (o_lut_own[c]),
        .o_held     (held[c]),
        .o_withdraw (o_swap_withdraw[c]),
        .o_tap      (o_lut_tap[c])
    );

    assign dl[c] = i_dpd_out[c].dl;
  end

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_fit_tap
    assign fit_tap[b] = fit_cfg.tap[b];
  end

  assign o_swap_req = swap_req;

  // observation switch
  assign obs_chain_sel = obs_drive ? seq_chain : i_sw_obs_chain_sel;
  assign o_obs_chain_sel = obs_chain_sel;

  // sequencer
  crb_adapt_seq #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n),
      .i_cfg           (cfg),
      .i_start         (start),
      .i_start_chain   (start_chain),
      .i_release       (release_buffers),
      .i_enable        (enable),
      .i_basis         (basis),
      .i_tap           (tap),
      .i_held          (held),
      .i_chain_flush   (i_chain_flush),
      .i_dl            (dl),
      .i_swap_pending  (i_swap_pending),
      .i_swap_done     (i_swap_done),
      .i_obs_chain_sel (obs_chain_sel),
      .o_cap_start     (cap_start),
      .o_cap_cfg       (cap_cfg),
      .i_cap_busy      (cap_busy),
      .i_cap_done      (cap_done),
      .i_cap_meas      (cap_meas),
      .o_align_start   (align_start),
      .o_align_cfg     (align_cfg),
      .i_align_busy    (align_busy),
      .i_align_est_done(align_est_done),
      .i_align_res     (align_res),
      .o_accum_start   (accum_start),
      .o_fit_cfg       (fit_cfg),
      .o_v_peak        (v_peak),
      .i_accum_busy    (accum_busy),
      .i_accum_done    (accum_done),
      .o_solver_start  (solver_start),
      .o_used          (used),
      .o_solver_cfg    (solver_cfg),
      .i_solver_busy   (solver_busy),
      .i_solver_done   (solver_done),
      .i_ill           (ill),
      .i_coef          (coef),
      .o_synth_start   (synth_start),
      .o_synth_abort   (synth_abort),
      .i_synth_busy    (synth_busy),
      .i_synth_done    (synth_done),
      .i_sat_count     (sat_count),
      .o_swap_req      (swap_req),
      .o_tap_load      (tap_load),
      .o_obs_drive     (obs_drive),
      .o_chain         (seq_chain),
      .o_state         (seq_state),
      .o_buffers       (buffers),
      .o_event         (seq_event)
  );

  // units of the iteration
  crb_capture #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_capture (
      .i_clk          (i_clk),
      .i_rst_n        (unit_rst_n),
      .i_bus_rst_n    (i_rst_n),
      .i_start        (cap_start),
      .i_chain        (seq_chain),
      .i_cfg          (cap_cfg),
      .i_dpd_out      (i_dpd_out),
      .i_gate_open    (i_gate_open),
      .i_obs_chain_sel(obs_chain_sel),
      .i_obs_tdata    (i_obs_tdata),
      .i_obs_tvalid   (i_obs_tvalid),
      .o_obs_tready   (o_obs_tready),
      .o_busy         (cap_busy),
      .o_done         (cap_done),
      .o_meas         (cap_meas),
      .i_own          (buffers),
      .i_rd           (cap_rd),
      .o_rdata        (cap_rdata),
      .i_cap_req      (i_cap_req),
      .o_cap_rsp      (o_cap_rsp)
  );

  crb_align u_align (
      .i_clk     (i_clk),
      .i_rst_n   (unit_rst_n),
      .i_start   (align_start),
      .i_cfg     (align_cfg),
      .o_rd      (cap_rd),
      .i_rdata   (cap_rdata),
      .o_busy    (align_busy),
      .o_est_done(align_est_done),
      .o_res     (align_res),
      .i_pass_req(pass_req),
      .o_pair    (pair)
  );

  crb_corr_accum u_accum (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n),
      .i_start       (accum_start),
      .i_cfg         (fit_cfg),
      .i_v_peak      (v_peak),
      .o_pass_req    (pass_req),
      .i_pair        (pair),
      .o_busy        (accum_busy),
      .o_done        (accum_done),
      .i_prob_rd_en  (prob_rd_en),
      .i_prob_rd_addr(prob_rd_addr),
      .o_prob_rd_data(prob_rd_data),
      .o_block_exp   (block_exp)
  );

  crb_solver u_solver (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n),
      .i_start       (solver_start),
      .i_used        (used),
      .i_cfg         (solver_cfg),
      .o_prob_rd_en  (prob_rd_en),
      .o_prob_rd_addr(prob_rd_addr),
      .i_prob_rd_data(prob_rd_data),
      .o_busy        (solver_busy),
      .o_done        (solver_done),
      .o_ill         (ill),
      .o_coef        (coef)
  );

  crb_lut_synth #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_synth (
      .i_clk      (i_clk),
      .i_rst_n    (unit_rst_n),
      .i_start    (synth_start),
      .i_abort    (synth_abort),
      .i_chain    (seq_chain),
      .i_basis    (fit_cfg.basis),
      .i_coef     (coef),
      .i_block_exp(block_exp),
      .i_v_peak   (v_peak),
      .o_busy     (synth_busy),
      .o_done     (synth_done),
      .o_sat_count(sat_count),
      .o_lut_wr   (o_lut_wr)
  );

`ifndef SYNTHESIS
  // verilog_format: off
  logic lut_wr_owned;
  logic swap_owned;

  always_comb begin
    lut_wr_owned = 1'b0;
    swap_owned = 1'b1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if ((32'(o_lut_wr.chain) == c) && o_lut_own[c] && !i_swap_pending[c]) lut_wr_owned = 1'b1;
      if (o_swap_req[c] && !o_lut_own[c]) swap_owned = 1'b0;
    end
  end

  a_lut_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lut_wr.valid |-> lut_wr_owned)
  else $error("crb_adapt_engine: LUT write for chain %0d, not owned or swap pending", o_lut_wr.chain);

  a_swap_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_owned)
  else $error("crb_adapt_engine: swap request for a chain not owned");

  a_own_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lut_wr.valid |=> o_lut_own[$past(o_lut_wr.chain)])
  else $error("crb_adapt_engine: ownership fell in the clock after a LUT write");

  a_ready_follows_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_obs_tready == $past(unit_rst_n))
  else $error("crb_adapt_engine: observation ready does not follow the engine reset");

  // adaptation reset alone, with a unit running
  c_reset_in_iteration :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(reset_bit) && (seq_state != SEQ_IDLE));

  c_reset_unit_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(reset_bit) && (cap_busy || align_busy || accum_busy || solver_busy || synth_busy));
  // verilog_format: on
`endif

endmodule
