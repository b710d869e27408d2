module crb_regs_adapt
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_ctrl_pkg::*;
  import crb_seq_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // register access
    input  crb_reg_cmd_t i_cmd,
    output crb_reg_rsp_t o_rsp,
    output logic         o_irq,

    // control
    output crb_seq_cfg_t                   o_cfg,
    output logic                           o_enable     [NUM_CHAINS],
    output logic                           o_reset,
    output logic                           o_start,
    output logic         [CHAIN_IDX_W-1:0] o_start_chain,
    output logic                           o_release,

    // status
    input crb_seq_state_t                   i_state,
    input logic           [CHAIN_IDX_W-1:0] i_chain,
    input logic                             i_buffers,
    input logic                             i_own    [NUM_CHAINS],

    // figures
    input crb_seq_event_t                       i_event,
    input crb_cap_meas_t                        i_meas,
    input crb_align_res_t                       i_align,
    input crb_ill_t                             i_ill,
    input logic           [LUT_SAT_COUNT_W-1:0] i_sat_count
);

  localparam int COUNT_W = 32;
  localparam int NUM_COUNTERS = NUM_REASONS + 1;
  localparam int IRQ_W = 4;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_REJECT = 1;
  localparam int IRQ_ILL = 2;
  localparam int IRQ_CAPTURED = 3;
  localparam int NUM_SOLVER = 5;
  localparam int NUM_LAST = 12;

  // register reset values
  localparam logic [CAP_HOLDOFF_W-1:0] HOLDOFF_RESET = 16'h0200;
  localparam logic [CAP_LEAD_IN_W-1:0] LEAD_IN_RESET = 16'h0100;
  localparam logic [LEAD_IN_TIMEOUT_W-1:0] LEAD_IN_TIMEOUT_RESET = 24'h40_0000;
  localparam logic [SAMPLE_W-2:0] CLIP_LEVEL_RESET = 15'h7fff;
  localparam logic [POWER_W-1:0] POWER_MIN_RESET = 32'h0000_0001;
  localparam logic [SAMPLE_W-1:0] PEAK_MIN_RESET = 16'h4000;
  localparam logic [RHO_W-1:0] RHO_RESET = 16'he666;
  localparam logic [NUM_SOLVER-1:0][APB_DATA_W-1:0] SOLVER_RESET = {
    32'h3580_0000, 32'h3780_0000, 32'h3780_0000, 32'h3380_0000, 32'h3900_0000
  };

  localparam int AREG_W = 5;

  typedef enum logic [AREG_W-1:0] {
    AREG_NONE,
    AREG_CTRL,
    AREG_ENABLE,
    AREG_START,
    AREG_STATUS,
    AREG_IRQ_STATUS,
    AREG_IRQ_ENABLE,
    AREG_HOLDOFF,
    AREG_LEAD_IN,
    AREG_OBS_DELAY,
    AREG_CLIP,
    AREG_TX_POWER_MIN,
    AREG_OBS_POWER_MIN,
    AREG_PEAK_MIN,
    AREG_RHO,
    AREG_SAT_LIMIT,
    AREG_LEAD_IN_TIMEOUT,
    AREG_SOLVER,
    AREG_LAST,
    AREG_COUNTER
  } crb_adapt_reg_t;

  // settings
  logic [MODE_W-1:0] mode_r;
  logic check_off_r;
  logic obs_override_r;
  logic reset_r;
  crb_seq_event_t seen_event;
  logic enable_r[NUM_CHAINS];
  logic [CAP_HOLDOFF_W-1:0] holdoff_r;
  logic [CAP_LEAD_IN_W-1:0] lead_in_r;
  logic [CAP_OBS_DELAY_W-1:0] obs_delay_r;
  logic [SAMPLE_W-2:0] clip_level_r;
  logic [CAP_COUNT_W-1:0] clip_limit_r;
  logic [POWER_W-1:0] tx_power_min_r;
  logic [POWER_W-1:0] obs_power_min_r;
  logic [SAMPLE_W-1:0] peak_min_r;
  logic [RHO_W-1:0] rho_r;
  logic [LUT_SAT_COUNT_W-1:0] sat_limit_r;
  logic [LEAD_IN_TIMEOUT_W-1:0] lead_in_timeout_r;
  logic [NUM_SOLVER-1:0][APB_DATA_W-1:0] solver_r;

  // actions and interrupts
  logic start_r;
  logic [CHAIN_IDX_W-1:0] start_chain_r;
  logic release_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_set;
  crb_reg_rsp_t rsp_r;

  // figures
  logic [NUM_LAST-1:0][APB_DATA_W-1:0] last_r;
  logic [COUNT_W-1:0] count[NUM_CHAINS][NUM_COUNTERS];

  // access decode
  crb_adapt_reg_t kind;
  logic [REG_INDEX_W-1:0] index;
  logic [CHAIN_IDX_W-1:0] chain_index;
  logic [APB_DATA_W-1:0] current;
  logic [APB_DATA_W-1:0] merged;
  logic [APB_DATA_W-1:0] status_value;
  logic [IRQ_W-1:0] w1c_mask;
  logic start_action;
  logic release_action;
  logic refused;
  logic access_err;
  logic write_en;

  // address decode
  always_comb begin
    kind = AREG_NONE;
    index = '0;
    chain_index = '0;
    if (i_cmd.offset[11:7] == 5'h00) begin
      case (i_cmd.offset[6:2])
        5'h00:   kind = AREG_CTRL;
        5'h01:   kind = AREG_ENABLE;
        5'h02:   kind = AREG_START;
        5'h03:   kind = AREG_STATUS;
        5'h04:   kind = AREG_IRQ_STATUS;
        5'h05:   kind = AREG_IRQ_ENABLE;
        5'h08:   kind = AREG_HOLDOFF;
        5'h09:   kind = AREG_LEAD_IN;
        5'h0a:   kind = AREG_OBS_DELAY;
        5'h0b:   kind = AREG_CLIP;
        5'h0c:   kind = AREG_TX_POWER_MIN;
        5'h0d:   kind = AREG_OBS_POWER_MIN;
        5'h0e:   kind = AREG_PEAK_MIN;
        5'h0f:   kind = AREG_RHO;
        5'h10:   kind = AREG_SAT_LIMIT;
        5'h11:   kind = AREG_LEAD_IN_TIMEOUT;
        5'h14, 5'h15, 5'h16, 5'h17, 5'h18: begin
          kind  = AREG_SOLVER;
          index = REG_INDEX_W'(i_cmd.offset[6:2] - 5'h14);
        end
        default: kind = AREG_NONE;
      endcase
    end else if (i_cmd.offset[11:6] == 6'h02) begin
      if (i_cmd.offset[5:2] < 4'(NUM_LAST)) begin
        kind  = AREG_LAST;
        index = i_cmd.offset[5:2];
      end
    end else if (i_cmd.offset[11:8] == 4'h1) begin
      chain_index = i_cmd.offset[7:6];
      index = i_cmd.offset[5:2];
      if ((32'(chain_index) < NUM_CHAINS) && (32'(index) < NUM_COUNTERS)) kind = AREG_COUNTER;
    end
  end

  // read image
  always_comb begin
    status_value = '0;
    status_value[SEQ_STATE_W-1:0] = i_state;
    status_value[5:4] = i_chain;
    status_value[8] = reset_r;
    status_value[9] = i_buffers;
    for (int c = 0; c < NUM_CHAINS; c++) status_value[16+c] = !i_own[c];

    current = '0;
    case (kind)
      AREG_CTRL: current = {23'd0, reset_r, 2'd0, obs_override_r, check_off_r, 2'd0, mode_r};
      AREG_ENABLE: begin
        for (int c = 0; c < NUM_CHAINS; c++) current[c] = enable_r[c];
      end
      AREG_STATUS: current = status_value;
      AREG_IRQ_STATUS: current[IRQ_W-1:0] = irq_status_r;
      AREG_IRQ_ENABLE: current[IRQ_W-1:0] = irq_enable_r;
      AREG_HOLDOFF: current[CAP_HOLDOFF_W-1:0] = holdoff_r;
      AREG_LEAD_IN: current[CAP_LEAD_IN_W-1:0] = lead_in_r;
      AREG_OBS_DELAY: current[CAP_OBS_DELAY_W-1:0] = obs_delay_r;
      AREG_CLIP: current = {1'b0, clip_limit_r, 1'b0, clip_level_r};
      AREG_TX_POWER_MIN: current = tx_power_min_r;
      AREG_OBS_POWER_MIN: current = obs_power_min_r;
      AREG_PEAK_MIN: current[SAMPLE_W-1:0] = peak_min_r;
      AREG_RHO: current[RHO_W-1:0] = rho_r;
      AREG_SAT_LIMIT: current[LUT_SAT_COUNT_W-1:0] = sat_limit_r;
      AREG_LEAD_IN_TIMEOUT: current[LEAD_IN_TIMEOUT_W-1:0] = lead_in_timeout_r;
      AREG_SOLVER: begin
        for (int n = 0; n < NUM_SOLVER; n++) begin
          if (32'(index) == n) current = solver_r[n];
        end
      end
      AREG_LAST: begin
        for (int n = 0; n < NUM_LAST; n++) begin
          if (32'(index) == n) current = last_r[n];
        end
      end
      AREG_COUNTER: begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          for (int n = 0; n < NUM_COUNTERS; n++) begin
            if ((32'(chain_index) == c) && (32'(index) == n)) current = count[c][n];
          end
        end
      end
      default: current = '0;
    endcase
  end

  // write merge and refusals
  always_comb begin
    merged = apply_write(current, i_cmd.wdata, i_cmd.strb);
    w1c_mask = IRQ_W'(strb_mask(i_cmd.strb));
    start_action = i_cmd.strb[0] && i_cmd.wdata[0];
    release_action = i_cmd.strb[1] && i_cmd.wdata[8];

    case (kind)
      AREG_CTRL: refused = merged[1:0] == 2'd3;
      AREG_LEAD_IN_TIMEOUT: refused = merged[LEAD_IN_TIMEOUT_W-1:0] == '0;
      AREG_START: begin
        refused = (start_action && ((mode_r == MODE_CONTINUOUS) || (i_state != SEQ_IDLE) || reset_r
                  || (32'(i_cmd.wdata[5:4]) >= NUM_CHAINS)))
                || (release_action && (i_state != SEQ_HOLD));
      end
      default: refused = 1'b0;
    endcase

    access_err = (kind == AREG_NONE) || (i_cmd.write && refused);
    write_en   = i_cmd.valid && i_cmd.write && !access_err;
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

  // settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r         <= MODE_CONTINUOUS;
      check_off_r    <= 1'b0;
      obs_override_r <= 1'b0;
      reset_r        <= 1'b0;
      for (int c = 0; c < NUM_CHAINS; c++) enable_r[c] <= 1'b0;
      holdoff_r         <= HOLDOFF_RESET;
      lead_in_r         <= LEAD_IN_RESET;
      obs_delay_r       <= '0;
      clip_level_r      <= CLIP_LEVEL_RESET;
      clip_limit_r      <= '0;
      tx_power_min_r    <= POWER_MIN_RESET;
      obs_power_min_r   <= POWER_MIN_RESET;
      peak_min_r        <= PEAK_MIN_RESET;
      rho_r             <= RHO_RESET;
      sat_limit_r       <= '0;
      lead_in_timeout_r <= LEAD_IN_TIMEOUT_RESET;
      solver_r          <= SOLVER_RESET;
    end else if (write_en) begin
      case (kind)
        AREG_CTRL: begin
          mode_r         <= merged[1:0];
          check_off_r    <= merged[4];
          obs_override_r <= merged[5];
          reset_r        <= merged[8];
        end
        AREG_ENABLE: begin
          for (int c = 0; c < NUM_CHAINS; c++) enable_r[c] <= merged[c];
        end
        AREG_HOLDOFF: holdoff_r <= merged[CAP_HOLDOFF_W-1:0];
        AREG_LEAD_IN: lead_in_r <= merged[CAP_LEAD_IN_W-1:0];
        AREG_OBS_DELAY: obs_delay_r <= merged[CAP_OBS_DELAY_W-1:0];
        AREG_CLIP: begin
          clip_level_r <= merged[SAMPLE_W-2:0];
          clip_limit_r <= merged[16+:CAP_COUNT_W];
        end
        AREG_TX_POWER_MIN: tx_power_min_r <= merged;
        AREG_OBS_POWER_MIN: obs_power_min_r <= merged;
        AREG_PEAK_MIN: peak_min_r <= merged[SAMPLE_W-1:0];
        AREG_RHO: rho_r <= merged[RHO_W-1:0];
        AREG_SAT_LIMIT: sat_limit_r <= merged[LUT_SAT_COUNT_W-1:0];
        AREG_LEAD_IN_TIMEOUT: lead_in_timeout_r <= merged[LEAD_IN_TIMEOUT_W-1:0];
        AREG_SOLVER: begin
          for (int n = 0; n < NUM_SOLVER; n++) begin
            if (32'(index) == n) solver_r[n] <= sfloat_to_bits(sfloat_from_bits(merged));
          end
        end
        default: ;
      endcase
    end
  end

  // start and release pulses, the clock after the apply clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r       <= 1'b0;
      start_chain_r <= '0;
      release_r     <= 1'b0;
    end else begin
      start_r   <= write_en && (kind == AREG_START) && start_action;
      release_r <= write_en && (kind == AREG_START) && release_action;
      if (write_en && (kind == AREG_START) && start_action) start_chain_r <= i_cmd.wdata[5:4];
    end
  end

  // events of the sequencer, none while the engine is in reset
  assign seen_event = reset_r ? '0 : i_event;

  // interrupts
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DONE] = seen_event.finish && seen_event.swapped;
    irq_set[IRQ_REJECT] = seen_event.finish && seen_event.rejected;
    irq_set[IRQ_ILL] = seen_event.finish && seen_event.rejected && (seen_event.reason == REASON_ILL);
    irq_set[IRQ_CAPTURED] = seen_event.finish && seen_event.captured;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      if (write_en && (kind == AREG_IRQ_STATUS)) begin
        irq_status_r <= (irq_status_r & ~(i_cmd.wdata[IRQ_W-1:0] & w1c_mask)) | irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end
      if (write_en && (kind == AREG_IRQ_ENABLE)) irq_enable_r <= merged[IRQ_W-1:0];
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // last figures
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else begin
      if (seen_event.finish) begin
        last_r[0] <= {
          20'd0,
          seen_event.reason,
          2'd0,
          seen_event.rejected,
          seen_event.swapped,
          2'd0,
          seen_event.chain
        };
        if (seen_event.swapped) last_r[11] <= seen_event.clocks;
      end
      if (seen_event.capture_figures) begin
        last_r[1] <= {
          12'd0,
          i_meas.gate_closed,
          i_meas.gap,
          i_meas.switch_moved,
          i_meas.uplink,
          1'b0,
          i_meas.clip_count
        };
        last_r[2] <= i_meas.tx_power;
        last_r[3] <= i_meas.obs_power;
        last_r[4] <= i_meas.obs_peak;
      end
      if (seen_event.align_figures) begin
        last_r[5] <= {
          13'd0,
          i_align.lag_edge,
          i_align.quality_low,
          i_align.gain_sat,
          2'd0,
          i_align.frac,
          i_align.lag
        };
        last_r[6] <= APB_DATA_W'(i_align.gain_inv.i);
        last_r[7] <= APB_DATA_W'(i_align.gain_inv.q);
        last_r[8] <= APB_DATA_W'(i_align.v_peak);
      end
      if (seen_event.solve_figures) begin
        last_r[9] <= {28'd0, seen_event.zero_set, i_ill.no_signal, i_ill.no_cross, i_ill.pivot};
      end
      if (seen_event.synth_figures) last_r[10] <= APB_DATA_W'(i_sat_count);
    end
  end

  // counters, index 0 counts swaps and 1 + r counts reason r
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_counter
      logic increment;

      if (n == 0) begin : g_done
        assign increment = seen_event.finish && seen_event.swapped && (32'(seen_event.chain) == c);
      end else begin : g_reject
        assign increment = seen_event.finish && seen_event.rejected && (32'(seen_event.chain) == c)
                         && (32'(seen_event.reason) == n - 1);
      end

      crb_sat_counter #(
          .COUNT_W(COUNT_W)
      ) u_counter (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(write_en && (kind == AREG_COUNTER) && (32'(chain_index) == c) && (32'(index) == n)),
          .i_inc(crb_event_t'(increment)),
          .o_count(count[c][n])
      );
    end
  end

  // settings to the sequencer
  always_comb begin
    o_cfg.mode               = mode_r;
    o_cfg.check_off          = check_off_r;
    o_cfg.obs_override       = obs_override_r;
    o_cfg.holdoff            = holdoff_r;
    o_cfg.lead_in            = lead_in_r;
    o_cfg.lead_in_timeout    = lead_in_timeout_r;
    o_cfg.obs_delay          = obs_delay_r;
    o_cfg.clip_level         = clip_level_r;
    o_cfg.clip_limit         = clip_limit_r;
    o_cfg.tx_power_min       = tx_power_min_r;
    o_cfg.obs_power_min      = obs_power_min_r;
    o_cfg.peak_min           = peak_min_r;
    o_cfg.rho                = rho_r;
    o_cfg.sat_limit          = sat_limit_r;
    o_cfg.solver.lambda      = sfloat_from_bits(solver_r[0]);
    o_cfg.solver.damp_floor  = sfloat_from_bits(solver_r[1]);
    o_cfg.solver.diag_floor  = sfloat_from_bits(solver_r[2]);
    o_cfg.solver.cross_floor = sfloat_from_bits(solver_r[3]);
    o_cfg.solver.epsilon     = sfloat_from_bits(solver_r[4]);
  end

  assign o_enable      = enable_r;
  assign o_reset       = reset_r;
  assign o_start       = start_r;
  assign o_start_chain = start_chain_r;
  assign o_release     = release_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_mode_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r != 2'd3)
  else $error("crb_regs_adapt: reserved mode");

  a_lead_in_timeout_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lead_in_timeout_r != '0)
  else $error("crb_regs_adapt: zero lead-in time-out");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r |-> $past(i_state == SEQ_IDLE) && $past(!reset_r))
  else $error("crb_regs_adapt: start accepted while the sequencer was busy");

  a_event_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_event.finish |-> $onehot({i_event.swapped, i_event.rejected, i_event.captured}))
  else $error("crb_regs_adapt: iteration end without exactly one outcome");
  // verilog_format: on
`endif

endmodule
