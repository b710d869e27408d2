module crb_regs_chain
  import crb_pkg::*;
  import crb_ctrl_pkg::*;
#(
    parameter int NUM_CARRIERS = 4,
    parameter int NUM_STAGES   = 3,
    parameter int NUM_BRANCHES = 12
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // register access
    input  crb_reg_cmd_t i_cmd,
    output crb_reg_rsp_t o_rsp,
    output logic         o_irq_pending,

    // carrier plan
    output crb_carrier_cfg_t                    o_car_cfg      [NUM_CARRIERS],
    output logic             [CFR_THRESH_W-1:0] o_cfr_thresh   [  NUM_STAGES],
    output crb_cfr_cfg_t                        o_cfr_cfg      [  NUM_STAGES],
    output logic                                o_plan_armed,
    output logic                                o_plan_inflight,
    output logic                                o_plan_lock,
    input  logic                                i_plan_taken,
    input  logic                                i_plan_done,

    // predistortion
    output logic         o_dpd_bypass,
    output crb_dpd_tap_t o_dpd_tap       [NUM_BRANCHES],
    input  crb_dpd_tap_t i_dpd_tap_active[NUM_BRANCHES],
    output logic         o_swap_req,
    input  logic         i_swap_pending,
    input  logic         i_swap_done,
    input  logic         i_lut_bank,
    input  logic         i_lut_own,

    // output conditioner
    output crb_oc_cfg_t o_oc_cfg,

    // status
    input logic i_running,
    input logic i_pulse_bank,
    input logic i_pulse_draining,

    // events
    input logic          i_underflow [NUM_CARRIERS],
    input crb_event_t    i_comb_sat,
    input crb_event_t    i_cfr_sat   [  NUM_STAGES],
    input crb_event_t    i_cfr_clip  [  NUM_STAGES],
    input crb_event_t    i_peak_det  [  NUM_STAGES],
    input crb_event_t    i_peak_drop [  NUM_STAGES],
    input logic          i_drop_valid[  NUM_STAGES],
    input crb_drop_rec_t i_drop_rec  [  NUM_STAGES],
    input crb_event_t    i_dpd_sat,
    input crb_event_t    i_out_sat,
    input crb_event_t    i_dac_drop
);

  localparam int COUNT_W = 32;
  localparam int LOG_ENTRY_W = $clog2(DROP_LOG_DEPTH);
  localparam int LOG_COUNT_W = $clog2(DROP_LOG_DEPTH + 1);

  localparam logic [CFR_WINDOW_W-1:0] WINDOW_RESET = CFR_WINDOW_W'(CFR_WINDOW_MAX);
  localparam logic [CFR_THRESH_W-1:0] THRESH_RESET = '1;
  localparam logic [CAR_GAIN_W-1:0] CAR_GAIN_UNITY = 16'h4000;
  localparam logic signed [OC_COEF_W-1:0] OC_COEF_UNITY = 16'h4000;

  // underflow bits of carriers that exist
  localparam logic [CHAIN_IRQ_W-1:0] IRQ_IMPLEMENTED = {
    {(CHAIN_IRQ_W - IRQ_DAC_DROP) {1'b1}}, IRQ_DAC_DROP'((1 << NUM_CARRIERS) - 1)
  };

  // configuration
  logic                                 dpd_bypass_r;
  logic                                 car_enable_r   [      NUM_CARRIERS];
  logic            [    CAR_GAIN_W-1:0] car_gain_r     [      NUM_CARRIERS];
  logic            [         NCO_W-1:0] car_freq_r     [      NUM_CARRIERS];
  logic            [         NCO_W-1:0] car_phase_r    [      NUM_CARRIERS];
  logic            [  CFR_THRESH_W-1:0] cfr_thresh_r   [        NUM_STAGES];
  logic            [  CFR_WINDOW_W-1:0] cfr_window_r   [        NUM_STAGES];
  logic                                 cfr_bypass_r   [        NUM_STAGES];
  crb_dpd_tap_t                         dpd_tap_r      [      NUM_BRANCHES];
  crb_oc_cfg_t                          oc_cfg_r;

  // control state
  crb_plan_state_t                      plan_state_r;
  crb_plan_state_t                      plan_state_nxt;
  logic                                 plan_release;
  logic                                 swap_req_r;
  logic                                 swap_busy;
  logic            [   CHAIN_IRQ_W-1:0] irq_status_r;
  logic            [   CHAIN_IRQ_W-1:0] irq_status_nxt;
  logic            [   CHAIN_IRQ_W-1:0] irq_enable_r;
  logic            [   CHAIN_IRQ_W-1:0] irq_set;
  crb_reg_rsp_t                         rsp_r;

  // registered events
  logic                                 underflow_r    [      NUM_CARRIERS];
  crb_event_t                           chain_event_r  [NUM_CHAIN_COUNTERS];
  crb_event_t                           stage_event_r  [        NUM_STAGES] [NUM_STAGE_COUNTERS];
  logic                                 swap_done_r;

  // counters and drop log
  logic            [       COUNT_W-1:0] cnt_underflow  [      NUM_CARRIERS];
  logic            [       COUNT_W-1:0] cnt_chain      [NUM_CHAIN_COUNTERS];
  logic            [       COUNT_W-1:0] cnt_stage      [        NUM_STAGES] [NUM_STAGE_COUNTERS];
  logic            [   LOG_COUNT_W-1:0] log_count;
  logic                                 log_overflow;
  crb_drop_rec_t                        log_rec;

  // access decode
  crb_reg_kind_t                        kind;
  logic            [   REG_INDEX_W-1:0] index;
  logic            [               1:0] sub;
  logic            [    APB_DATA_W-1:0] current;
  logic            [   CHAIN_IRQ_W-1:0] w1c_mask;
  logic            [  CFR_WINDOW_W-1:0] window_new;
  logic            [     DPD_LAG_W-1:0] lag_new;
  logic            [  DPD_SOURCE_W-1:0] source_new;
  logic            [OC_RAMP_LOG2_W-1:0] ramp_new;
  logic                                 action;
  logic            [   CHAIN_IRQ_W-1:0] irq_enable_new;
  logic            [    APB_DATA_W-1:0] car_ctrl_new   [      NUM_CARRIERS];
  logic            [    APB_DATA_W-1:0] car_freq_new   [      NUM_CARRIERS];
  logic            [    APB_DATA_W-1:0] car_phase_new  [      NUM_CARRIERS];
  logic            [    APB_DATA_W-1:0] cfr_thresh_new [        NUM_STAGES];
  logic            [    APB_DATA_W-1:0] cfr_ctrl_new   [        NUM_STAGES];
  logic            [    APB_DATA_W-1:0] dpd_tap_new    [      NUM_BRANCHES];
  logic            [     OC_COEF_W-1:0] oc_gain_new;
  logic            [    APB_DATA_W-1:0] oc_iq_i_new;
  logic            [    APB_DATA_W-1:0] oc_iq_q_new;
  logic            [    APB_DATA_W-1:0] oc_dc_new;
  logic                                 plan_reg;
  logic                                 swap_reg;
  logic                                 range_bad;
  logic                                 refused;
  logic                                 access_err;
  logic                                 write_en;

  // address decode
  always_comb begin
    kind  = REG_NONE;
    index = '0;
    sub   = '0;

    if (i_cmd.offset[11:6] == 6'h00) begin
      case (i_cmd.offset[5:2])
        4'h0: kind = REG_CTRL;
        4'h1: kind = REG_STATUS;
        4'h2: kind = REG_IRQ_STATUS;
        4'h3: kind = REG_IRQ_ENABLE;
        4'h4: kind = REG_PLAN_ARM;
        4'h5: kind = REG_SWAP;
        default: kind = REG_NONE;
      endcase
    end else if (i_cmd.offset[11:6] == 6'h01) begin
      index = REG_INDEX_W'(i_cmd.offset[5:4]);
      if (32'(index) < NUM_CARRIERS) begin
        case (i_cmd.offset[3:2])
          2'd0: kind = REG_CAR_CTRL;
          2'd1: kind = REG_CAR_FREQ;
          2'd2: kind = REG_CAR_PHASE;
          default: kind = REG_NONE;
        endcase
      end
    end else if (i_cmd.offset[11:6] == 6'h02) begin
      index = REG_INDEX_W'(i_cmd.offset[5:4]);
      if (32'(index) < NUM_STAGES) begin
        case (i_cmd.offset[3:2])
          2'd0: kind = REG_CFR_THRESH;
          2'd1: kind = REG_CFR_CTRL;
          default: kind = REG_NONE;
        endcase
      end
    end else if (i_cmd.offset[11:6] == 6'h03) begin
      index = i_cmd.offset[5:2];
      if (32'(index) < NUM_BRANCHES) kind = REG_DPD_TAP;
    end else if (i_cmd.offset[11:6] == 6'h04) begin
      index = i_cmd.offset[5:2];
      if (32'(index) < NUM_BRANCHES) kind = REG_DPD_TAP_ACTIVE;
    end else if (i_cmd.offset[11:6] == 6'h05) begin
      case (i_cmd.offset[5:2])
        4'h0: kind = REG_OC_DELAY;
        4'h1: kind = REG_OC_GAIN;
        4'h2: kind = REG_OC_IQ_I;
        4'h3: kind = REG_OC_IQ_Q;
        4'h4: kind = REG_OC_DC;
        4'h5: kind = REG_OC_RAMP;
        default: kind = REG_NONE;
      endcase
    end else if (i_cmd.offset[11:5] == 7'h0c) begin
      index = REG_INDEX_W'(i_cmd.offset[4:2]);
      if (!i_cmd.offset[4]) begin
        if (32'(index) < NUM_CARRIERS) kind = REG_CNT_UNDERFLOW;
      end else begin
        index = REG_INDEX_W'(i_cmd.offset[3:2]);
        kind  = REG_CNT_CHAIN;
      end
    end else if ((i_cmd.offset[11:4] >= 8'h1a) && (i_cmd.offset[11:4] <= 8'h1c)) begin
      index = REG_INDEX_W'(i_cmd.offset[11:4] - 8'h1a);
      sub   = i_cmd.offset[3:2];
      if ((32'(index) < NUM_STAGES) && (32'(sub) < NUM_STAGE_COUNTERS)) kind = REG_CNT_STAGE;
    end else if (i_cmd.offset == 12'h200) begin
      kind = REG_DROPLOG_STATUS;
    end else if ((i_cmd.offset[11:8] == 4'h2) && (i_cmd.offset[7] ^ i_cmd.offset[6])) begin
      index = {i_cmd.offset[7], i_cmd.offset[5:3]};
      kind  = i_cmd.offset[2] ? REG_DROPLOG_INFO : REG_DROPLOG_INDEX;
    end
  end

  // read image of the addressed register
  always_comb begin
    current = '0;
    case (kind)
      REG_CTRL: current[0] = dpd_bypass_r;
      REG_STATUS: begin
        current[0] = plan_state_r == PLAN_ARMED;
        current[1] = o_plan_lock;
        current[2] = i_swap_pending;
        current[3] = i_lut_bank;
        current[4] = i_pulse_bank;
        current[5] = i_pulse_draining;
        current[6] = i_flush;
        current[7] = i_running;
        current[8] = !i_lut_own;
      end
      REG_IRQ_STATUS: current[CHAIN_IRQ_W-1:0] = irq_status_r;
      REG_IRQ_ENABLE: current[CHAIN_IRQ_W-1:0] = irq_enable_r;
      REG_CAR_CTRL, REG_CAR_FREQ, REG_CAR_PHASE: begin
        for (int k = 0; k < NUM_CARRIERS; k++) begin
          if (32'(index) == k) begin
            if (kind == REG_CAR_CTRL) current = {car_gain_r[k], 15'd0, car_enable_r[k]};
            else if (kind == REG_CAR_FREQ) current = car_freq_r[k];
            else current = car_phase_r[k];
          end
        end
      end
      REG_CFR_THRESH, REG_CFR_CTRL: begin
        for (int s = 0; s < NUM_STAGES; s++) begin
          if (32'(index) == s) begin
            if (kind == REG_CFR_THRESH) current[CFR_THRESH_W-1:0] = cfr_thresh_r[s];
            else current = {23'd0, cfr_bypass_r[s], 3'd0, cfr_window_r[s]};
          end
        end
      end
      REG_DPD_TAP, REG_DPD_TAP_ACTIVE: begin
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          if (32'(index) == b) begin
            if (kind == REG_DPD_TAP) current = tap_image(dpd_tap_r[b]);
            else current = tap_image(i_dpd_tap_active[b]);
          end
        end
      end
      REG_OC_DELAY: current = {18'd0, oc_cfg_r.frac_delay, 3'd0, oc_cfg_r.int_delay};
      REG_OC_GAIN: current = {16'd0, oc_cfg_r.gain};
      REG_OC_IQ_I: current = {oc_cfg_r.iq_iq, oc_cfg_r.iq_ii};
      REG_OC_IQ_Q: current = {oc_cfg_r.iq_qq, oc_cfg_r.iq_qi};
      REG_OC_DC: current = {oc_cfg_r.dc_q, oc_cfg_r.dc_i};
      REG_OC_RAMP: current = {28'd0, oc_cfg_r.ramp_log2};
      REG_CNT_UNDERFLOW: begin
        for (int k = 0; k < NUM_CARRIERS; k++) begin
          if (32'(index) == k) current = cnt_underflow[k];
        end
      end
      REG_CNT_CHAIN: begin
        for (int n = 0; n < NUM_CHAIN_COUNTERS; n++) begin
          if (32'(index) == n) current = cnt_chain[n];
        end
      end
      REG_CNT_STAGE: begin
        for (int s = 0; s < NUM_STAGES; s++) begin
          for (int n = 0; n < NUM_STAGE_COUNTERS; n++) begin
            if ((32'(index) == s) && (32'(sub) == n)) current = cnt_stage[s][n];
          end
        end
      end
      REG_DROPLOG_STATUS: current = {23'd0, log_overflow, 3'd0, log_count};
      REG_DROPLOG_INDEX: current = log_rec.index;
      REG_DROPLOG_INFO: current = {14'd0, log_rec.stage, log_rec.magnitude};
      default: current = '0;
    endcase
  end

  // write merge and refusals
  always_comb begin
    w1c_mask = CHAIN_IRQ_W'(strb_mask(i_cmd.strb));
    action = i_cmd.strb[0] && i_cmd.wdata[0];

    // range checks on the merged field, the branch source in byte lane 1 and the others in lane 0
    window_new = cfr_window_r[0];
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (32'(index) == s) window_new = cfr_window_r[s];
    end
    lag_new = dpd_tap_r[0].lag;
    source_new = dpd_tap_r[0].source;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (32'(index) == b) begin
        lag_new = dpd_tap_r[b].lag;
        source_new = dpd_tap_r[b].source;
      end
    end
    ramp_new = oc_cfg_r.ramp_log2;
    if (i_cmd.strb[0]) begin
      window_new = i_cmd.wdata[CFR_WINDOW_W-1:0];
      lag_new = i_cmd.wdata[TAP_LAG_LSB+:DPD_LAG_W];
      ramp_new = i_cmd.wdata[OC_RAMP_LOG2_W-1:0];
    end
    if (i_cmd.strb[1]) source_new = i_cmd.wdata[TAP_SOURCE_LSB+:DPD_SOURCE_W];

    plan_reg = (kind == REG_PLAN_ARM) || (kind == REG_CAR_CTRL) || (kind == REG_CAR_FREQ)
             || (kind == REG_CAR_PHASE) || (kind == REG_CFR_THRESH);
    swap_reg = (kind == REG_SWAP) || (kind == REG_DPD_TAP);

    case (kind)
      REG_CFR_CTRL:
      range_bad = (window_new < CFR_WINDOW_W'(CFR_WINDOW_MIN))
                || (window_new > CFR_WINDOW_W'(CFR_WINDOW_MAX));
      REG_DPD_TAP: range_bad = !dpd_lag_in_range(lag_new) || !dpd_source_valid(source_new);
      REG_OC_RAMP: range_bad = ramp_new > OC_RAMP_LOG2_W'(OC_RAMP_LOG2_MAX);
      default: range_bad = 1'b0;
    endcase

    refused = (plan_reg && o_plan_lock) || (swap_reg && (swap_busy || i_lut_own)) || range_bad;
    access_err = (kind == REG_NONE) || (i_cmd.write && refused);
    write_en = i_cmd.valid && i_cmd.write && !access_err;
  end

  // register access response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.valid <= i_cmd.valid;
      rsp_r.err   <= i_cmd.valid && access_err;
      rsp_r.rdata <= (i_cmd.valid && !i_cmd.write && !access_err) ? current : '0;
    end
  end

  assign o_rsp = rsp_r;

  // register images after the write, each merged with its own value
  always_comb begin
    irq_enable_new = CHAIN_IRQ_W'(apply_write({20'd0, irq_enable_r}, i_cmd.wdata, i_cmd.strb));
    for (int k = 0; k < NUM_CARRIERS; k++) begin
      car_ctrl_new[k] =
          apply_write({car_gain_r[k], 15'd0, car_enable_r[k]}, i_cmd.wdata, i_cmd.strb);
      car_freq_new[k] = apply_write(car_freq_r[k], i_cmd.wdata, i_cmd.strb);
      car_phase_new[k] = apply_write(car_phase_r[k], i_cmd.wdata, i_cmd.strb);
    end
    for (int s = 0; s < NUM_STAGES; s++) begin
      cfr_thresh_new[s] = apply_write({16'd0, cfr_thresh_r[s]}, i_cmd.wdata, i_cmd.strb);
      cfr_ctrl_new[s] =
          apply_write({23'd0, cfr_bypass_r[s], 3'd0, cfr_window_r[s]}, i_cmd.wdata, i_cmd.strb);
    end
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      dpd_tap_new[b] = apply_write(tap_image(dpd_tap_r[b]), i_cmd.wdata, i_cmd.strb);
    end
    oc_gain_new = OC_COEF_W'(apply_write({16'd0, oc_cfg_r.gain}, i_cmd.wdata, i_cmd.strb));
    oc_iq_i_new = apply_write({oc_cfg_r.iq_iq, oc_cfg_r.iq_ii}, i_cmd.wdata, i_cmd.strb);
    oc_iq_q_new = apply_write({oc_cfg_r.iq_qq, oc_cfg_r.iq_qi}, i_cmd.wdata, i_cmd.strb);
    oc_dc_new   = apply_write({oc_cfg_r.dc_q, oc_cfg_r.dc_i}, i_cmd.wdata, i_cmd.strb);
  end

  // configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dpd_bypass_r <= 1'b1;
      for (int k = 0; k < NUM_CARRIERS; k++) begin
        car_enable_r[k] <= 1'b0;
        car_gain_r[k]   <= CAR_GAIN_UNITY;
        car_freq_r[k]   <= '0;
        car_phase_r[k]  <= '0;
      end
      for (int s = 0; s < NUM_STAGES; s++) begin
        cfr_thresh_r[s] <= THRESH_RESET;
        cfr_window_r[s] <= WINDOW_RESET;
        cfr_bypass_r[s] <= 1'b1;
      end
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        dpd_tap_r[b] <= '0;
      end
      oc_cfg_r <= '0;
      oc_cfg_r.gain <= OC_COEF_UNITY;
      oc_cfg_r.iq_ii <= OC_COEF_UNITY;
      oc_cfg_r.iq_qq <= OC_COEF_UNITY;
    end else if (write_en) begin
      case (kind)
        REG_CTRL: if (i_cmd.strb[0]) dpd_bypass_r <= i_cmd.wdata[0];
        REG_CAR_CTRL, REG_CAR_FREQ, REG_CAR_PHASE: begin
          for (int k = 0; k < NUM_CARRIERS; k++) begin
            if (32'(index) == k) begin
              if (kind == REG_CAR_CTRL) begin
                car_enable_r[k] <= car_ctrl_new[k][0];
                car_gain_r[k]   <= car_ctrl_new[k][31:16];
              end else if (kind == REG_CAR_FREQ) begin
                car_freq_r[k] <= car_freq_new[k];
              end else begin
                car_phase_r[k] <= car_phase_new[k];
              end
            end
          end
        end
        REG_CFR_THRESH, REG_CFR_CTRL: begin
          for (int s = 0; s < NUM_STAGES; s++) begin
            if (32'(index) == s) begin
              if (kind == REG_CFR_THRESH) begin
                cfr_thresh_r[s] <= cfr_thresh_new[s][CFR_THRESH_W-1:0];
              end else begin
                cfr_window_r[s] <= cfr_ctrl_new[s][CFR_WINDOW_W-1:0];
                cfr_bypass_r[s] <= cfr_ctrl_new[s][8];
              end
            end
          end
        end
        REG_DPD_TAP: begin
          for (int b = 0; b < NUM_BRANCHES; b++) begin
            if (32'(index) == b) begin
              dpd_tap_r[b] <= tap_from_image(dpd_tap_new[b]);
            end
          end
        end
        REG_OC_DELAY: begin
          if (i_cmd.strb[0]) oc_cfg_r.int_delay <= i_cmd.wdata[OC_INT_DELAY_W-1:0];
          if (i_cmd.strb[1]) oc_cfg_r.frac_delay <= i_cmd.wdata[8+:OC_FRAC_DELAY_W];
        end
        REG_OC_GAIN: oc_cfg_r.gain <= oc_gain_new;
        REG_OC_IQ_I: begin
          oc_cfg_r.iq_ii <= oc_iq_i_new[15:0];
          oc_cfg_r.iq_iq <= oc_iq_i_new[31:16];
        end
        REG_OC_IQ_Q: begin
          oc_cfg_r.iq_qi <= oc_iq_q_new[15:0];
          oc_cfg_r.iq_qq <= oc_iq_q_new[31:16];
        end
        REG_OC_DC: begin
          oc_cfg_r.dc_i <= oc_dc_new[15:0];
          oc_cfg_r.dc_q <= oc_dc_new[31:16];
        end
        REG_OC_RAMP: oc_cfg_r.ramp_log2 <= ramp_new;
        default: ;
      endcase
    end
  end

  // carrier plan
  always_comb begin
    plan_state_nxt = plan_state_r;
    plan_release   = 1'b0;
    case (plan_state_r)
      PLAN_IDLE: begin
        if (write_en && (kind == REG_PLAN_ARM) && action) plan_state_nxt = PLAN_ARMED;
      end
      PLAN_ARMED: begin
        if (i_plan_taken) plan_state_nxt = PLAN_INFLIGHT;
      end
      PLAN_INFLIGHT: begin
        if (i_plan_done || i_flush) begin
          plan_state_nxt = PLAN_IDLE;
          plan_release   = 1'b1;
        end
      end
      default: plan_state_nxt = PLAN_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_state_r <= PLAN_IDLE;
    end else begin
      plan_state_r <= plan_state_nxt;
    end
  end

  assign o_plan_armed = plan_state_r == PLAN_ARMED;
  assign o_plan_inflight = plan_state_r == PLAN_INFLIGHT;
  assign o_plan_lock = plan_state_r != PLAN_IDLE;

  // lut swap request
  assign swap_busy = i_swap_pending || swap_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_req_r <= 1'b0;
    end else begin
      swap_req_r <= write_en && (kind == REG_SWAP) && action;
    end
  end

  assign o_swap_req = swap_req_r;

  // event inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_CARRIERS; k++) underflow_r[k] <= 1'b0;
      for (int n = 0; n < NUM_CHAIN_COUNTERS; n++) chain_event_r[n] <= '0;
      for (int s = 0; s < NUM_STAGES; s++) begin
        for (int n = 0; n < NUM_STAGE_COUNTERS; n++) stage_event_r[s][n] <= '0;
      end
      swap_done_r <= 1'b0;
    end else begin
      for (int k = 0; k < NUM_CARRIERS; k++) underflow_r[k] <= i_underflow[k];
      chain_event_r[CNT_COMB_SAT] <= i_comb_sat;
      chain_event_r[CNT_DPD_SAT]  <= i_dpd_sat;
      chain_event_r[CNT_OUT_SAT]  <= i_out_sat;
      chain_event_r[CNT_DAC_DROP] <= i_dac_drop;
      for (int s = 0; s < NUM_STAGES; s++) begin
        stage_event_r[s][CNT_CFR_SAT]   <= i_cfr_sat[s];
        stage_event_r[s][CNT_PEAK_DET]  <= i_peak_det[s];
        stage_event_r[s][CNT_PEAK_DROP] <= i_peak_drop[s];
        stage_event_r[s][CNT_CFR_CLIP]  <= i_cfr_clip[s];
      end
      swap_done_r <= i_swap_done;
    end
  end

  // interrupt status
  always_comb begin
    irq_set = '0;
    for (int k = 0; k < NUM_CARRIERS; k++) irq_set[k] = underflow_r[k];
    irq_set[IRQ_DAC_DROP] = chain_event_r[CNT_DAC_DROP] != '0;
    irq_set[IRQ_COMB_SAT] = chain_event_r[CNT_COMB_SAT] != '0;
    irq_set[IRQ_DPD_SAT]  = chain_event_r[CNT_DPD_SAT] != '0;
    irq_set[IRQ_OUT_SAT]  = chain_event_r[CNT_OUT_SAT] != '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (stage_event_r[s][CNT_CFR_SAT] != '0) irq_set[IRQ_CFR_SAT] = 1'b1;
      if (stage_event_r[s][CNT_PEAK_DROP] != '0) irq_set[IRQ_PEAK_DROP] = 1'b1;
    end
    irq_set[IRQ_PLAN_DONE] = plan_release;
    irq_set[IRQ_SWAP_DONE] = swap_done_r;

    // a set in the clearing clock survives the clear
    irq_status_nxt = irq_status_r;
    if (write_en && (kind == REG_IRQ_STATUS)) begin
      irq_status_nxt = irq_status_r & ~(i_cmd.wdata[CHAIN_IRQ_W-1:0] & w1c_mask);
    end
    irq_status_nxt = (irq_status_nxt | irq_set) & IRQ_IMPLEMENTED;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      if (write_en && (kind == REG_IRQ_ENABLE)) begin
        irq_enable_r <= irq_enable_new[CHAIN_IRQ_W-1:0] & IRQ_IMPLEMENTED;
      end
    end
  end

  assign o_irq_pending = |(irq_status_r & irq_enable_r);

  // counters
  for (genvar k = 0; k < NUM_CARRIERS; k++) begin : g_cnt_underflow
    crb_sat_counter #(
        .COUNT_W(COUNT_W)
    ) u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(write_en && (kind == REG_CNT_UNDERFLOW) && (32'(index) == k)),
        .i_inc  ({1'b0, underflow_r[k]}),
        .o_count(cnt_underflow[k])
    );
  end

  for (genvar n = 0; n < NUM_CHAIN_COUNTERS; n++) begin : g_cnt_chain
    crb_sat_counter #(
        .COUNT_W(COUNT_W)
    ) u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(write_en && (kind == REG_CNT_CHAIN) && (32'(index) == n)),
        .i_inc  (chain_event_r[n]),
        .o_count(cnt_chain[n])
    );
  end

  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_cnt_stage
    for (genvar n = 0; n < NUM_STAGE_COUNTERS; n++) begin : g_cnt
      crb_sat_counter #(
          .COUNT_W(COUNT_W)
      ) u_counter (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(write_en && (kind == REG_CNT_STAGE) && (32'(index) == s) && (32'(sub) == n)),
          .i_inc  (stage_event_r[s][n]),
          .o_count(cnt_stage[s][n])
      );
    end
  end

  // drop log
  crb_regs_droplog #(
      .NUM_STAGES(NUM_STAGES)
  ) u_droplog (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (write_en && (kind == REG_DROPLOG_STATUS)),
      .i_valid   (i_drop_valid),
      .i_rec     (i_drop_rec),
      .i_entry   (index[LOG_ENTRY_W-1:0]),
      .o_count   (log_count),
      .o_overflow(log_overflow),
      .o_rec     (log_rec)
  );

  // configuration outputs
  always_comb begin
    for (int k = 0; k < NUM_CARRIERS; k++) begin
      o_car_cfg[k].enable = car_enable_r[k];
      o_car_cfg[k].gain   = car_gain_r[k];
      o_car_cfg[k].freq   = car_freq_r[k];
      o_car_cfg[k].phase  = car_phase_r[k];
    end
    for (int s = 0; s < NUM_STAGES; s++) begin
      o_cfr_thresh[s] = cfr_thresh_r[s];
      o_cfr_cfg[s].bypass = cfr_bypass_r[s];
      o_cfr_cfg[s].window = cfr_window_r[s];
    end
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      o_dpd_tap[b] = dpd_tap_r[b];
    end
  end

  assign o_dpd_bypass = dpd_bypass_r;
  assign o_oc_cfg = oc_cfg_r;

`ifndef SYNTHESIS
  a_plan_state_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(plan_state_r))
  else $error("crb_regs_chain: plan state 0x%0h not one-hot", plan_state_r);

  a_taken_only_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_plan_taken |-> o_plan_armed)
  else $error("crb_regs_chain: plan taken while not armed");

  a_done_only_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_plan_done |-> o_plan_inflight)
  else $error("crb_regs_chain: plan done while not in flight");

  a_plan_shadow_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_en && plan_reg |-> !o_plan_lock)
  else $error("crb_regs_chain: plan shadow written while locked");

  a_swap_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_req_r |=> !swap_req_r)
  else $error("crb_regs_chain: swap request longer than one clock");

  a_swap_req_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_req_r |-> !$past(i_swap_pending))
  else $error("crb_regs_chain: swap requested while pending");

  a_swap_regs_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_en && swap_reg |-> !i_lut_own)
  else $error("crb_regs_chain: swap register written while the engine owns the bank");

  a_taps_locked_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_en && (kind == REG_DPD_TAP) |-> !i_swap_pending && !swap_req_r)
  else $error("crb_regs_chain: branch delays written while a swap was pending");

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_tap_check
    a_tap_source_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dpd_source_valid(dpd_tap_r[b].source))
    else $error("crb_regs_chain: branch %0d holds signal source 3", b);
  end

  // verilog_format: off
  // plan lock and chain reset
  c_plan_write_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.valid && i_cmd.write && plan_reg && o_plan_lock);

  c_chain_reset_plan_armed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && o_plan_armed);

  c_chain_reset_plan_inflight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && o_plan_inflight);

  c_swap_write_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.valid && i_cmd.write && swap_reg && swap_busy);
  // verilog_format: on
`endif

endmodule
