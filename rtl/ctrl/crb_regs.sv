module crb_regs
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_ctrl_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int NUM_CARRIERS = 4,
    parameter int NUM_STAGES = 3,
    parameter int NUM_GENERATORS = 8,
    parameter int NUM_BRANCHES = 12,
    parameter logic [EXT_BLOCKS-1:0] EXT_PRESENT = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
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
    output logic                  o_irq,

    // block status
    input  logic                   i_started,
    input  logic                   i_strobe_err,
    output logic [CHAIN_IDX_W-1:0] o_obs_chain_sel,
    output logic                   o_chain_flush  [NUM_CHAINS],

    // external register blocks
    output crb_reg_cmd_t o_ext_cmd[EXT_BLOCKS],
    input  crb_reg_rsp_t i_ext_rsp[EXT_BLOCKS],
    input  logic         i_ext_irq[EXT_BLOCKS],

    // carrier plan
    output crb_carrier_cfg_t                    o_car_cfg      [NUM_CHAINS][NUM_CARRIERS],
    output logic             [CFR_THRESH_W-1:0] o_cfr_thresh   [NUM_CHAINS][  NUM_STAGES],
    output crb_cfr_cfg_t                        o_cfr_cfg      [NUM_CHAINS][  NUM_STAGES],
    output logic                                o_plan_armed   [NUM_CHAINS],
    output logic                                o_plan_inflight[NUM_CHAINS],
    output logic                                o_plan_lock    [NUM_CHAINS],
    input  logic                                i_plan_taken   [NUM_CHAINS],
    input  logic                                i_plan_done    [NUM_CHAINS],

    // predistortion
    output logic         o_dpd_bypass    [NUM_CHAINS],
    output crb_dpd_tap_t o_dpd_tap       [NUM_CHAINS][NUM_BRANCHES],
    input  crb_dpd_tap_t i_dpd_tap_active[NUM_CHAINS][NUM_BRANCHES],
    output logic         o_swap_req      [NUM_CHAINS],
    input  logic         i_swap_pending  [NUM_CHAINS],
    input  logic         i_swap_done     [NUM_CHAINS],
    input  logic         i_lut_bank      [NUM_CHAINS],
    input  logic         i_lut_own       [NUM_CHAINS],

    // output conditioner
    output crb_oc_cfg_t o_oc_cfg[NUM_CHAINS],

    // chain status
    input logic i_running       [NUM_CHAINS],
    input logic i_pulse_bank    [NUM_CHAINS],
    input logic i_pulse_draining[NUM_CHAINS],

    // events
    input logic          i_underflow [NUM_CHAINS][NUM_CARRIERS],
    input crb_event_t    i_comb_sat  [NUM_CHAINS],
    input crb_event_t    i_cfr_sat   [NUM_CHAINS][  NUM_STAGES],
    input crb_event_t    i_cfr_clip  [NUM_CHAINS][  NUM_STAGES],
    input crb_event_t    i_peak_det  [NUM_CHAINS][  NUM_STAGES],
    input crb_event_t    i_peak_drop [NUM_CHAINS][  NUM_STAGES],
    input logic          i_drop_valid[NUM_CHAINS][  NUM_STAGES],
    input crb_drop_rec_t i_drop_rec  [NUM_CHAINS][  NUM_STAGES],
    input crb_event_t    i_dpd_sat   [NUM_CHAINS],
    input crb_event_t    i_out_sat   [NUM_CHAINS],
    input crb_event_t    i_dac_drop  [NUM_CHAINS]
);

  localparam logic [REG_OFFSET_W-1:0] OFS_ID = 12'h000;
  localparam logic [REG_OFFSET_W-1:0] OFS_VERSION = 12'h004;
  localparam logic [REG_OFFSET_W-1:0] OFS_CONFIG = 12'h008;
  localparam logic [REG_OFFSET_W-1:0] OFS_CTRL = 12'h010;
  localparam logic [REG_OFFSET_W-1:0] OFS_OBS_CTRL = 12'h014;
  localparam logic [REG_OFFSET_W-1:0] OFS_STATUS = 12'h018;
  localparam logic [REG_OFFSET_W-1:0] OFS_IRQ_STATUS = 12'h020;
  localparam logic [REG_OFFSET_W-1:0] OFS_IRQ_ENABLE = 12'h024;

  localparam logic [APB_DATA_W-1:0] CONFIG_VALUE = {
    8'd0, 8'(NUM_BRANCHES), 4'(NUM_GENERATORS), 4'(NUM_STAGES), 4'(NUM_CARRIERS), 4'(NUM_CHAINS)
  };

  // transfer tracking
  logic                           start;
  logic                           busy_r;
  logic         [REG_BLOCK_W-1:0] block;
  logic                           aligned;
  crb_reg_cmd_t                   global_cmd_r;
  crb_reg_cmd_t                   chain_cmd_r         [NUM_CHAINS];
  crb_reg_cmd_t                   ext_cmd_r           [EXT_BLOCKS];
  logic                           ext_wait_r          [EXT_BLOCKS];
  crb_reg_rsp_t                   ext_rsp             [EXT_BLOCKS];
  logic                           mapped_block;
  logic                           miss_r;
  logic                           miss_rsp_r;
  crb_reg_rsp_t                   global_rsp_r;
  crb_reg_rsp_t                   chain_rsp           [NUM_CHAINS];
  logic                           rsp_valid;
  logic                           rsp_err;
  logic         [ APB_DATA_W-1:0] rsp_rdata;
  logic                           pready_r;
  logic                           pslverr_r;
  logic         [ APB_DATA_W-1:0] prdata_r;

  // global registers
  logic         [ NUM_CHAINS-1:0] chain_reset_r;
  logic                           chain_flush_r       [NUM_CHAINS];
  logic         [CHAIN_IDX_W-1:0] obs_chain_sel_r;
  logic                           strobe_err_in_r;
  logic                           strobe_err_r;
  logic         [ NUM_CHAINS-1:0] irq_enable_chain_r;
  logic                           irq_enable_strobe_r;
  logic         [ EXT_BLOCKS-1:0] irq_enable_ext_r;
  logic         [ EXT_BLOCKS-1:0] ext_irq;
  logic         [ NUM_CHAINS-1:0] chain_pending;
  logic                           irq_r;

  // global access
  logic         [ APB_DATA_W-1:0] current;
  logic         [ APB_DATA_W-1:0] w1c_mask;
  logic         [ APB_DATA_W-1:0] merged;
  logic                           mapped;
  logic                           range_bad;
  logic                           access_err;
  logic                           write_en;

  // protection attributes do not restrict any register
  logic                           unused_pprot;

  assign unused_pprot = ^i_pprot;

  // apb front end
  assign start = i_psel && i_penable && !busy_r;
  assign block = i_paddr[APB_ADDR_W-1:REG_OFFSET_W];
  assign aligned = i_paddr[1:0] == 2'b00;

  always_comb begin
    mapped_block = 32'(block) <= NUM_CHAINS;
    for (int k = 0; k < EXT_BLOCKS; k++) begin
      if (EXT_PRESENT[k] && (32'(block) == EXT_BLOCK_BASE + k)) mapped_block = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      miss_r <= 1'b0;
      global_cmd_r <= '0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        chain_cmd_r[c] <= '0;
      end
      for (int k = 0; k < EXT_BLOCKS; k++) begin
        ext_cmd_r[k] <= '0;
      end
    end else begin
      if (start) begin
        busy_r <= 1'b1;
      end else if (pready_r) begin
        busy_r <= 1'b0;
      end

      miss_r <= start && !(aligned && mapped_block);
      global_cmd_r.valid <= start && aligned && (block == '0);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        chain_cmd_r[c].valid <= start && aligned && (32'(block) == c + 1);
      end
      for (int k = 0; k < EXT_BLOCKS; k++) begin
        ext_cmd_r[k].valid <= start && aligned && EXT_PRESENT[k]
                           && (32'(block) == EXT_BLOCK_BASE + k);
      end

      if (start) begin
        global_cmd_r.write  <= i_pwrite;
        global_cmd_r.offset <= i_paddr[REG_OFFSET_W-1:0];
        global_cmd_r.wdata  <= i_pwdata;
        global_cmd_r.strb   <= i_pstrb;
        for (int c = 0; c < NUM_CHAINS; c++) begin
          chain_cmd_r[c].write  <= i_pwrite;
          chain_cmd_r[c].offset <= i_paddr[REG_OFFSET_W-1:0];
          chain_cmd_r[c].wdata  <= i_pwdata;
          chain_cmd_r[c].strb   <= i_pstrb;
        end
        for (int k = 0; k < EXT_BLOCKS; k++) begin
          ext_cmd_r[k].write  <= i_pwrite;
          ext_cmd_r[k].offset <= i_paddr[REG_OFFSET_W-1:0];
          ext_cmd_r[k].wdata  <= i_pwdata;
          ext_cmd_r[k].strb   <= i_pstrb;
        end
      end
    end
  end

  // global register image
  always_comb begin
    current = '0;
    mapped  = 1'b1;
    case (global_cmd_r.offset)
      OFS_ID: current = CRB_ID;
      OFS_VERSION: current = CRB_VERSION;
      OFS_CONFIG: current = CONFIG_VALUE;
      OFS_CTRL: current[NUM_CHAINS-1:0] = chain_reset_r;
      OFS_OBS_CTRL: current[1:0] = obs_chain_sel_r;
      OFS_STATUS: current[0] = i_started;
      OFS_IRQ_STATUS: begin
        current[NUM_CHAINS-1:0] = chain_pending;
        current[IRQ_STROBE_ERR] = strobe_err_r;
        current[IRQ_EXT_LSB+:EXT_BLOCKS] = ext_irq;
      end
      OFS_IRQ_ENABLE: begin
        current[NUM_CHAINS-1:0] = irq_enable_chain_r;
        current[IRQ_STROBE_ERR] = irq_enable_strobe_r;
        current[IRQ_EXT_LSB+:EXT_BLOCKS] = irq_enable_ext_r;
      end
      default: mapped = 1'b0;
    endcase

    merged = apply_write(current, global_cmd_r.wdata, global_cmd_r.strb);
    w1c_mask = strb_mask(global_cmd_r.strb);
    range_bad = (global_cmd_r.offset == OFS_OBS_CTRL) && (32'(merged[1:0]) >= NUM_CHAINS);
    access_err = !mapped || (global_cmd_r.write && range_bad);
    write_en = global_cmd_r.valid && global_cmd_r.write && !access_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      global_rsp_r <= '0;
      miss_rsp_r   <= 1'b0;
    end else begin
      global_rsp_r.valid <= global_cmd_r.valid;
      global_rsp_r.err <= global_cmd_r.valid && access_err;
      global_rsp_r.rdata <= (global_cmd_r.valid && !global_cmd_r.write && !access_err) ? current : '0;
      miss_rsp_r <= miss_r;
    end
  end

  // global registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_reset_r <= '0;
      obs_chain_sel_r <= '0;
      strobe_err_in_r <= 1'b0;
      strobe_err_r <= 1'b0;
      irq_enable_chain_r <= '0;
      irq_enable_strobe_r <= 1'b0;
      irq_enable_ext_r <= '0;
    end else begin
      if (write_en && (global_cmd_r.offset == OFS_CTRL)) begin
        chain_reset_r <= merged[NUM_CHAINS-1:0];
      end
      if (write_en && (global_cmd_r.offset == OFS_OBS_CTRL)) begin
        obs_chain_sel_r <= merged[1:0];
      end
      if (write_en && (global_cmd_r.offset == OFS_IRQ_ENABLE)) begin
        irq_enable_chain_r  <= merged[NUM_CHAINS-1:0];
        irq_enable_strobe_r <= merged[IRQ_STROBE_ERR];
        irq_enable_ext_r    <= merged[IRQ_EXT_LSB+:EXT_BLOCKS] & EXT_PRESENT;
      end

      // a set in the clearing clock survives the clear
      strobe_err_in_r <= i_strobe_err;
      if (strobe_err_in_r) begin
        strobe_err_r <= 1'b1;
      end else if (write_en && (global_cmd_r.offset == OFS_IRQ_STATUS)
                   && global_cmd_r.wdata[IRQ_STROBE_ERR] && w1c_mask[IRQ_STROBE_ERR]) begin
        strobe_err_r <= 1'b0;
      end
    end
  end

  // chain resets
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (!i_rst_n) begin
        chain_flush_r[c] <= 1'b0;
      end else begin
        chain_flush_r[c] <= chain_reset_r[c];
      end
    end
  end

  assign o_chain_flush   = chain_flush_r;
  assign o_obs_chain_sel = obs_chain_sel_r;

  // external blocks, a response is taken only in the clock after its command
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < EXT_BLOCKS; k++) begin
      if (!i_rst_n) begin
        ext_wait_r[k] <= 1'b0;
      end else begin
        ext_wait_r[k] <= ext_cmd_r[k].valid;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < EXT_BLOCKS; k++) begin
      o_ext_cmd[k] = ext_cmd_r[k];
      ext_rsp[k]   = ext_wait_r[k] ? i_ext_rsp[k] : '0;
      ext_irq[k]   = EXT_PRESENT[k] && i_ext_irq[k];
    end
  end

  // chain register blocks
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    crb_regs_chain #(
        .NUM_CARRIERS(NUM_CARRIERS),
        .NUM_STAGES  (NUM_STAGES),
        .NUM_BRANCHES(NUM_BRANCHES)
    ) u_chain (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_flush         (chain_flush_r[c]),
        .i_cmd           (chain_cmd_r[c]),
        .o_rsp           (chain_rsp[c]),
        .o_irq_pending   (chain_pending[c]),
        .o_car_cfg       (o_car_cfg[c]),
        .o_cfr_thresh    (o_cfr_thresh[c]),
        .o_cfr_cfg       (o_cfr_cfg[c]),
        .o_plan_armed    (o_plan_armed[c]),
        .o_plan_inflight (o_plan_inflight[c]),
        .o_plan_lock     (o_plan_lock[c]),
        .i_plan_taken    (i_plan_taken[c]),
        .i_plan_done     (i_plan_done[c]),
        .o_dpd_bypass    (o_dpd_bypass[c]),
        .o_dpd_tap       (o_dpd_tap[c]),
        .i_dpd_tap_active(i_dpd_tap_active[c]),
        .o_swap_req      (o_swap_req[c]),
        .i_swap_pending  (i_swap_pending[c]),
        .i_swap_done     (i_swap_done[c]),
        .i_lut_bank      (i_lut_bank[c]),
        .i_lut_own       (i_lut_own[c]),
        .o_oc_cfg        (o_oc_cfg[c]),
        .i_running       (i_running[c]),
        .i_pulse_bank    (i_pulse_bank[c]),
        .i_pulse_draining(i_pulse_draining[c]),
        .i_underflow     (i_underflow[c]),
        .i_comb_sat      (i_comb_sat[c]),
        .i_cfr_sat       (i_cfr_sat[c]),
        .i_cfr_clip      (i_cfr_clip[c]),
        .i_peak_det      (i_peak_det[c]),
        .i_peak_drop     (i_peak_drop[c]),
        .i_drop_valid    (i_drop_valid[c]),
        .i_drop_rec      (i_drop_rec[c]),
        .i_dpd_sat       (i_dpd_sat[c]),
        .i_out_sat       (i_out_sat[c]),
        .i_dac_drop      (i_dac_drop[c])
    );
  end

  // response merge, only the addressed block answers
  always_comb begin
    rsp_valid = global_rsp_r.valid || miss_rsp_r;
    rsp_err   = global_rsp_r.err || miss_rsp_r;
    rsp_rdata = global_rsp_r.rdata;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      rsp_valid = rsp_valid || chain_rsp[c].valid;
      rsp_err   = rsp_err || chain_rsp[c].err;
      rsp_rdata = rsp_rdata | chain_rsp[c].rdata;
    end
    for (int k = 0; k < EXT_BLOCKS; k++) begin
      rsp_valid = rsp_valid || ext_rsp[k].valid;
      rsp_err   = rsp_err || ext_rsp[k].err;
      rsp_rdata = rsp_rdata | ext_rsp[k].rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
    end else begin
      pready_r  <= rsp_valid;
      pslverr_r <= rsp_valid && rsp_err;
      prdata_r  <= rsp_rdata;
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;

  // interrupt
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(chain_pending & irq_enable_chain_r) || (strobe_err_r && irq_enable_strobe_r)
            || |(ext_irq & irq_enable_ext_r);
    end
  end

  assign o_irq = irq_r;

`ifndef SYNTHESIS
  logic [NUM_CHAINS+EXT_BLOCKS+1:0] responders;

  always_comb begin
    responders[0] = global_rsp_r.valid;
    responders[1] = miss_rsp_r;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      responders[c+2] = chain_rsp[c].valid;
    end
    for (int k = 0; k < EXT_BLOCKS; k++) begin
      responders[NUM_CHAINS+2+k] = ext_rsp[k].valid;
    end
  end

  a_apb_enable_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel)
  else $error("crb_regs: penable without psel");

  a_apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable)
  else $error("crb_regs: setup phase not followed by an access phase");

  a_apb_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_penable) |-> $past(i_psel))
  else $error("crb_regs: access phase without a setup phase");

  a_apb_setup_after_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !i_penable)
  else $error("crb_regs: access phase straight after a completed transfer");

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ))
  else $error("crb_regs: APB request changed before pready");

  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pready |-> i_psel && i_penable && busy_r)
  else $error("crb_regs: pready outside an access phase");

  a_pready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready)
  else $error("crb_regs: pready held for two clocks");

  a_one_responder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(responders))
  else $error("crb_regs: several register blocks answered");

  for (genvar k = 0; k < EXT_BLOCKS; k++) begin : g_ext_check
    if (EXT_PRESENT[k]) begin : g_present
      a_ext_rsp_timing :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ext_rsp[k].valid == ext_wait_r[k])
      else $error("crb_regs: external block %0d answered off its clock", k);

      a_ext_rsp_clean :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ext_wait_r[k] && (i_ext_rsp[k].err || ext_cmd_r[k].write) |-> i_ext_rsp[k].rdata == '0)
      else $error("crb_regs: external block %0d gave read data with an error or a write", k);
    end
  end

  a_error_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pslverr |-> o_pready && (o_prdata == '0))
  else $error("crb_regs: pslverr with read data");
`endif

endmodule
