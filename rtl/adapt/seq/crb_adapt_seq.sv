module crb_adapt_seq
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_seq_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int NUM_BRANCHES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // registers
    input crb_seq_cfg_t                   i_cfg,
    input logic                           i_start,
    input logic         [CHAIN_IDX_W-1:0] i_start_chain,
    input logic                           i_release,
    input logic                           i_enable     [  NUM_CHAINS],
    input crb_basis_t   [  BASIS_MAX-1:0] i_basis,
    input crb_dpd_tap_t                   i_tap        [NUM_BRANCHES],

    // chains
    input logic                   i_held         [NUM_CHAINS],
    input logic                   i_chain_flush  [NUM_CHAINS],
    input logic                   i_dl           [NUM_CHAINS],
    input logic                   i_swap_pending [NUM_CHAINS],
    input logic                   i_swap_done    [NUM_CHAINS],
    input logic [CHAIN_IDX_W-1:0] i_obs_chain_sel,

    // capture
    output logic          o_cap_start,
    output crb_cap_cfg_t  o_cap_cfg,
    input  logic          i_cap_busy,
    input  logic          i_cap_done,
    input  crb_cap_meas_t i_cap_meas,

    // alignment
    output logic           o_align_start,
    output crb_align_cfg_t o_align_cfg,
    input  logic           i_align_busy,
    input  logic           i_align_est_done,
    input  crb_align_res_t i_align_res,

    // accumulation
    output logic                        o_accum_start,
    output crb_fit_cfg_t                o_fit_cfg,
    output logic         [SAMPLE_W-1:0] o_v_peak,
    input  logic                        i_accum_busy,
    input  logic                        i_accum_done,

    // solution
    output logic                            o_solver_start,
    output logic            [BASIS_MAX-1:0] o_used,
    output crb_solver_cfg_t                 o_solver_cfg,
    input  logic                            i_solver_busy,
    input  logic                            i_solver_done,
    input  crb_ill_t                        i_ill,
    input  crb_scomplex_t                   i_coef        [BASIS_MAX],

    // synthesis and swap
    output logic                       o_synth_start,
    output logic                       o_synth_abort,
    input  logic                       i_synth_busy,
    input  logic                       i_synth_done,
    input  logic [LUT_SAT_COUNT_W-1:0] i_sat_count,
    output logic                       o_swap_req   [NUM_CHAINS],
    output logic                       o_tap_load   [NUM_CHAINS],

    // status
    output logic                             o_obs_drive,
    output logic           [CHAIN_IDX_W-1:0] o_chain,
    output crb_seq_state_t                   o_state,
    output logic                             o_buffers,
    output crb_seq_event_t                   o_event
);

  localparam logic [CHAIN_IDX_W-1:0] CHAIN_LAST = CHAIN_IDX_W'(NUM_CHAINS - 1);

  crb_seq_state_t                          state_r;
  crb_seq_state_t                          state_nxt;
  crb_seq_step_t                           step_r;
  crb_seq_step_t                           step_nxt;
  logic            [      CHAIN_IDX_W-1:0] chain_r;
  logic            [      CHAIN_IDX_W-1:0] chain_nxt;
  logic            [      CHAIN_IDX_W-1:0] last_r;
  logic                                    capture_only_r;
  logic                                    capture_only_nxt;
  logic                                    cap_done_seen_r;
  logic            [LEAD_IN_TIMEOUT_W-1:0] count_r;
  logic            [LEAD_IN_TIMEOUT_W-1:0] count_nxt;
  logic            [    CAP_LEAD_IN_W-1:0] run_r;
  logic            [    CAP_LEAD_IN_W-1:0] run_nxt;
  logic            [    CAP_HOLDOFF_W-1:0] holdoff_r;
  logic            [    CAP_LEAD_IN_W-1:0] lead_in_r;
  logic            [LEAD_IN_TIMEOUT_W-1:0] timeout_r;
  logic            [         REASON_W-1:0] reason_r;
  logic            [         REASON_W-1:0] reason_nxt;
  logic                                    swapped_r;
  logic                                    swapped_nxt;
  logic                                    rejected_r;
  logic                                    rejected_nxt;
  logic            [    ITER_CLOCKS_W-1:0] clocks_r;
  logic            [    ITER_CLOCKS_W-1:0] result_clocks_r;
  logic                                    drive;

  // unit starts
  logic                                    cap_start_nxt;
  logic                                    align_start_nxt;
  logic                                    accum_start_nxt;
  logic                                    solver_start_nxt;
  logic                                    synth_start_nxt;
  logic                                    swap_nxt;
  logic                                    cap_start_r;
  logic                                    align_start_r;
  logic                                    accum_start_r;
  logic                                    solver_start_r;
  logic                                    synth_start_r;
  logic                                    swap_req_r       [NUM_CHAINS];
  logic                                    tap_load_r       [NUM_CHAINS];

  // iteration copies
  crb_fit_cfg_t                            fit_cfg_r;
  crb_cap_cfg_t                            cap_cfg_r;
  crb_align_cfg_t                          align_cfg_r;
  crb_solver_cfg_t                         solver_cfg_r;
  logic            [         SAMPLE_W-1:0] v_peak_r;

  // selection and checks
  logic                                    eligible         [NUM_CHAINS];
  logic                                    candidate_found;
  logic            [      CHAIN_IDX_W-1:0] candidate;
  logic                                    running;
  logic                                    abort;
  logic                                    switch_moved;
  logic                                    dl;
  logic                                    swap_pending;
  logic                                    swap_done;
  logic                                    zero_set;
  logic                                    units_busy;
  logic                                    capture_reject;
  logic            [         REASON_W-1:0] capture_reason;
  logic                                    align_reject;
  logic            [         REASON_W-1:0] align_reason;

  // round robin from the chain after the last one
  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) eligible[c] = i_held[c] && !i_chain_flush[c];
    candidate_found = 1'b0;
    candidate = '0;
    for (int offset = NUM_CHAINS; offset >= 1; offset--) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (32'(last_r) == (c - offset + 2 * NUM_CHAINS) % NUM_CHAINS) begin
          if (eligible[c]) begin
            candidate_found = 1'b1;
            candidate = CHAIN_IDX_W'(c);
          end
        end
      end
    end
  end

  // chain signals of the selected chain
  always_comb begin
    dl = 1'b0;
    swap_pending = 1'b0;
    swap_done = 1'b0;
    abort = 1'b0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (32'(chain_r) == c) begin
        dl = i_dl[c];
        swap_pending = i_swap_pending[c];
        swap_done = i_swap_done[c];
        abort = i_chain_flush[c] || (!capture_only_r && !i_held[c]);
      end
    end
    running = state_r inside {SEQ_SETTLE, SEQ_LEAD_IN, SEQ_CAPTURE, SEQ_ALIGN, SEQ_ACCUM, SEQ_SOLVE,
                              SEQ_SYNTH_WAIT, SEQ_SYNTH, SEQ_SWAP, SEQ_CHECK};
    abort = abort && running;
    switch_moved = (i_obs_chain_sel != chain_r) && !i_cfg.check_off && !capture_only_r;
    drive = state_r != SEQ_IDLE;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (i_enable[c]) drive = 1'b1;
    end
    if (i_cfg.obs_override) drive = 1'b0;
    units_busy = i_cap_busy || i_align_busy || i_accum_busy || i_solver_busy || i_synth_busy;
  end

  // acceptance checks, first reason in table order
  always_comb begin
    zero_set = 1'b1;
    for (int j = 0; j < BASIS_MAX; j++) begin
      if ((i_coef[j].re.exp != '0) || (i_coef[j].im.exp != '0)) zero_set = 1'b0;
    end

    capture_reject = 1'b1;
    if (i_cap_meas.uplink) capture_reason = REASON_UPLINK;
    else if (i_cap_meas.switch_moved) capture_reason = REASON_SWITCH;
    else if (i_cap_meas.gap) capture_reason = REASON_GAP;
    else if (i_cap_meas.clip_count > i_cfg.clip_limit) capture_reason = REASON_CLIP;
    else if ((i_cap_meas.tx_power < i_cfg.tx_power_min) || (i_cap_meas.obs_power < i_cfg.obs_power_min))
      capture_reason = REASON_LOW_POWER;
    else if (i_cap_meas.gate_closed) capture_reason = REASON_GATE;
    else begin
      capture_reject = 1'b0;
      capture_reason = REASON_UPLINK;
    end

    align_reject = 1'b1;
    if (i_align_res.v_peak < i_cfg.peak_min) align_reason = REASON_LOW_PEAK;
    else if (i_align_res.quality_low || i_align_res.lag_edge) align_reason = REASON_ALIGN;
    else begin
      align_reject = 1'b0;
      align_reason = REASON_UPLINK;
    end
  end

  // iteration steps
  always_comb begin
    state_nxt = state_r;
    step_nxt = step_r;
    chain_nxt = chain_r;
    capture_only_nxt = capture_only_r;
    count_nxt = count_r;
    run_nxt = run_r;
    reason_nxt = reason_r;
    swapped_nxt = swapped_r;
    rejected_nxt = rejected_r;
    cap_start_nxt = 1'b0;
    align_start_nxt = 1'b0;
    accum_start_nxt = 1'b0;
    solver_start_nxt = 1'b0;
    synth_start_nxt = 1'b0;
    swap_nxt = 1'b0;

    case (state_r)
      SEQ_IDLE: begin
        swapped_nxt = 1'b0;
        rejected_nxt = 1'b0;
        reason_nxt = '0;
        count_nxt = '0;
        if ((i_cfg.mode == MODE_CONTINUOUS) && candidate_found) begin
          state_nxt = SEQ_SETTLE;
          chain_nxt = candidate;
          capture_only_nxt = 1'b0;
        end else if (i_start && (i_cfg.mode == MODE_SINGLE)) begin
          for (int c = 0; c < NUM_CHAINS; c++) begin
            if ((32'(i_start_chain) == c) && eligible[c]) state_nxt = SEQ_SETTLE;
          end
          chain_nxt = i_start_chain;
          capture_only_nxt = 1'b0;
        end else if (i_start && (i_cfg.mode == MODE_CAPTURE)) begin
          for (int c = 0; c < NUM_CHAINS; c++) begin
            if ((32'(i_start_chain) == c) && !i_chain_flush[c]) state_nxt = SEQ_SETTLE;
          end
          chain_nxt = i_start_chain;
          capture_only_nxt = 1'b1;
        end
        if (state_nxt == SEQ_IDLE) begin
          chain_nxt = chain_r;
          capture_only_nxt = capture_only_r;
        end
      end

      SEQ_SETTLE: begin
        if (switch_moved) begin
          state_nxt = SEQ_END;
          rejected_nxt = 1'b1;
          reason_nxt = REASON_SWITCH;
        end else if (count_r == LEAD_IN_TIMEOUT_W'(holdoff_r)) begin
          // count the lead-in clocks from one, so the time-out compares against the field itself
          state_nxt = SEQ_LEAD_IN;
          count_nxt = LEAD_IN_TIMEOUT_W'(1);
          run_nxt   = '0;
        end else begin
          count_nxt = count_r + 1'b1;
        end
      end

      SEQ_LEAD_IN: begin
        if (switch_moved) begin
          state_nxt = SEQ_END;
          rejected_nxt = 1'b1;
          reason_nxt = REASON_SWITCH;
        end else if (i_cfg.check_off || (dl && (run_r >= lead_in_r))) begin
          state_nxt = SEQ_CAPTURE;
          cap_start_nxt = 1'b1;
        end else if (count_r == timeout_r) begin
          state_nxt = SEQ_END;
          rejected_nxt = 1'b1;
          reason_nxt = REASON_UPLINK;
        end else begin
          count_nxt = count_r + 1'b1;
          if (!dl) run_nxt = '0;
          else if (run_r != '1) run_nxt = run_r + 1'b1;
        end
      end

      // the figures settle after the done pulse, and the buffers may be owned once the unit is idle
      SEQ_CAPTURE: begin
        if (cap_done_seen_r && !i_cap_busy) begin
          state_nxt = SEQ_CHECK;
          step_nxt  = STEP_CAPTURE;
        end
      end

      SEQ_ALIGN: begin
        if (i_align_est_done) begin
          state_nxt = SEQ_CHECK;
          step_nxt  = STEP_ALIGN;
        end
      end

      SEQ_ACCUM: begin
        if (i_accum_done) begin
          state_nxt = SEQ_CHECK;
          step_nxt  = STEP_ACCUM;
        end
      end

      SEQ_SOLVE: begin
        if (i_solver_done) begin
          state_nxt = SEQ_CHECK;
          step_nxt  = STEP_SOLVE;
        end
      end

      SEQ_SYNTH_WAIT: begin
        if (!swap_pending) begin
          state_nxt = SEQ_SYNTH;
          synth_start_nxt = 1'b1;
        end
      end

      SEQ_SYNTH: begin
        if (i_synth_done) begin
          state_nxt = SEQ_CHECK;
          step_nxt  = STEP_SYNTH;
        end
      end

      SEQ_SWAP: begin
        if (swap_done) begin
          state_nxt   = SEQ_END;
          swapped_nxt = 1'b1;
        end
      end

      SEQ_CHECK: begin
        case (step_r)
          STEP_CAPTURE: begin
            if (capture_only_r) begin
              state_nxt = SEQ_END;
            end else if (capture_reject && !i_cfg.check_off) begin
              state_nxt = SEQ_END;
              rejected_nxt = 1'b1;
              reason_nxt = capture_reason;
            end else begin
              state_nxt = SEQ_ALIGN;
              align_start_nxt = 1'b1;
            end
          end
          STEP_ALIGN: begin
            if (align_reject && !i_cfg.check_off) begin
              state_nxt = SEQ_END;
              rejected_nxt = 1'b1;
              reason_nxt = align_reason;
            end else begin
              state_nxt = SEQ_ACCUM;
              accum_start_nxt = 1'b1;
            end
          end
          STEP_ACCUM: begin
            state_nxt = SEQ_SOLVE;
            solver_start_nxt = 1'b1;
          end
          STEP_SOLVE: begin
            if ((i_ill != '0) || zero_set) begin
              state_nxt = SEQ_END;
              rejected_nxt = 1'b1;
              reason_nxt = REASON_ILL;
            end else begin
              state_nxt = SEQ_SYNTH_WAIT;
            end
          end
          default: begin
            if (i_sat_count > i_cfg.sat_limit) begin
              state_nxt = SEQ_END;
              rejected_nxt = 1'b1;
              reason_nxt = REASON_OVERFLOW;
            end else begin
              state_nxt = SEQ_SWAP;
              swap_nxt  = 1'b1;
            end
          end
        endcase
      end

      SEQ_END: begin
        state_nxt = (capture_only_r && !rejected_r) ? SEQ_HOLD : SEQ_IDLE;
      end

      SEQ_HOLD: begin
        if (i_release) state_nxt = SEQ_IDLE;
      end

      SEQ_DRAIN: begin
        if (!units_busy) state_nxt = SEQ_IDLE;
      end

      default: state_nxt = SEQ_IDLE;
    endcase

    // an abort wins over every step except a swap that has just happened
    if (abort && !((state_r == SEQ_SWAP) && swap_done)) begin
      state_nxt = SEQ_DRAIN;
      rejected_nxt = 1'b0;
      swapped_nxt = 1'b0;
      cap_start_nxt = 1'b0;
      align_start_nxt = 1'b0;
      accum_start_nxt = 1'b0;
      solver_start_nxt = 1'b0;
      synth_start_nxt = 1'b0;
      swap_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= SEQ_IDLE;
      step_r         <= STEP_CAPTURE;
      chain_r        <= '0;
      last_r         <= CHAIN_LAST;
      capture_only_r <= 1'b0;
      count_r        <= '0;
      run_r          <= '0;
      reason_r       <= '0;
      swapped_r      <= 1'b0;
      rejected_r     <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      step_r         <= step_nxt;
      chain_r        <= chain_nxt;
      capture_only_r <= capture_only_nxt;
      count_r        <= count_nxt;
      run_r          <= run_nxt;
      reason_r       <= reason_nxt;
      swapped_r      <= swapped_nxt;
      rejected_r     <= rejected_nxt;
      if ((state_r == SEQ_IDLE) && (state_nxt == SEQ_SETTLE)) last_r <= chain_nxt;
    end
  end

  // unit start pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_start_r    <= 1'b0;
      align_start_r  <= 1'b0;
      accum_start_r  <= 1'b0;
      solver_start_r <= 1'b0;
      synth_start_r  <= 1'b0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        swap_req_r[c] <= 1'b0;
        tap_load_r[c] <= 1'b0;
      end
    end else begin
      cap_start_r    <= cap_start_nxt;
      align_start_r  <= align_start_nxt;
      accum_start_r  <= accum_start_nxt;
      solver_start_r <= solver_start_nxt;
      synth_start_r  <= synth_start_nxt;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        swap_req_r[c] <= swap_nxt && (32'(chain_r) == c);
        tap_load_r[c] <= synth_start_nxt && (32'(chain_r) == c);
      end
    end
  end

  // settings taken when a step starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holdoff_r    <= '0;
      lead_in_r    <= '0;
      timeout_r    <= '0;
      fit_cfg_r    <= '0;
      cap_cfg_r    <= '0;
      align_cfg_r  <= '0;
      v_peak_r     <= '0;
      solver_cfg_r <= '0;
    end else begin
      if ((state_r == SEQ_IDLE) && (state_nxt == SEQ_SETTLE)) begin
        holdoff_r <= i_cfg.holdoff;
        lead_in_r <= i_cfg.lead_in;
        timeout_r <= i_cfg.lead_in_timeout;
      end
      if (cap_start_nxt) begin
        fit_cfg_r.basis <= i_basis;
        fit_cfg_r.tap   <= '0;
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          fit_cfg_r.tap[b] <= i_tap[b];
        end
        cap_cfg_r.obs_delay <= i_cfg.obs_delay;
        cap_cfg_r.holdoff <= '0;
        cap_cfg_r.lead_in <= '0;
        cap_cfg_r.clip_level <= i_cfg.clip_level;
      end
      if (align_start_nxt) align_cfg_r.rho <= i_cfg.rho;
      if (accum_start_nxt) v_peak_r <= i_align_res.v_peak;
      if (solver_start_nxt) solver_cfg_r <= i_cfg.solver;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_done_seen_r <= 1'b0;
    end else if (cap_start_nxt) begin
      cap_done_seen_r <= 1'b0;
    end else if (i_cap_done) begin
      cap_done_seen_r <= 1'b1;
    end
  end

  // clocks from capture start to swap done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clocks_r        <= '0;
      result_clocks_r <= '0;
    end else begin
      if (cap_start_nxt) clocks_r <= '0;
      else if (clocks_r != '1) clocks_r <= clocks_r + 1'b1;
      if ((state_r == SEQ_SWAP) && swap_done) result_clocks_r <= clocks_r;
    end
  end

  // outputs
  always_comb begin
    o_cap_start    = cap_start_r;
    o_cap_cfg      = cap_cfg_r;
    o_align_start  = align_start_r;
    o_align_cfg    = align_cfg_r;
    o_accum_start  = accum_start_r;
    o_fit_cfg      = fit_cfg_r;
    o_v_peak       = v_peak_r;
    o_solver_start = solver_start_r;
    o_solver_cfg   = solver_cfg_r;
    o_synth_start  = synth_start_r;
    o_synth_abort  = abort;
    for (int j = 0; j < BASIS_MAX; j++) begin
      o_used[j] = fit_cfg_r.basis[j].used;
    end
    o_swap_req = swap_req_r;
    o_tap_load = tap_load_r;
    o_obs_drive = drive;
    o_chain = chain_r;
    o_state = state_r;
    o_buffers   = (state_r inside {SEQ_ALIGN, SEQ_ACCUM})
        || ((state_r == SEQ_DRAIN) && !i_cap_busy && !capture_only_r)
        || ((state_r == SEQ_CHECK) && (step_r inside {STEP_ALIGN, STEP_ACCUM}))
        || ((state_r == SEQ_CHECK) && (step_r == STEP_CAPTURE) && !capture_only_r);

    o_event.finish = state_r == SEQ_END;
    o_event.swapped = swapped_r;
    o_event.rejected = rejected_r;
    o_event.captured = capture_only_r && !rejected_r && !swapped_r;
    o_event.reason = reason_r;
    o_event.chain = chain_r;
    o_event.clocks = result_clocks_r;
    o_event.capture_figures = (state_r == SEQ_CHECK) && (step_r == STEP_CAPTURE);
    o_event.align_figures = (state_r == SEQ_CHECK) && (step_r == STEP_ALIGN);
    o_event.solve_figures = (state_r == SEQ_CHECK) && (step_r == STEP_SOLVE);
    o_event.synth_figures = (state_r == SEQ_CHECK) && (step_r == STEP_SYNTH);
    o_event.zero_set = zero_set;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  a_one_unit_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({i_cap_busy, i_accum_busy, i_solver_busy, i_synth_busy}))
  else $error("crb_adapt_seq: several units busy at once");

  a_capture_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_busy |-> !i_align_busy)
  else $error("crb_adapt_seq: alignment busy during a capture");

  a_start_one_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({cap_start_r, align_start_r, accum_start_r, solver_start_r, synth_start_r}))
  else $error("crb_adapt_seq: several units started in one clock");

  a_no_zero_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_nxt |-> !zero_set && (i_ill == '0))
  else $error("crb_adapt_seq: swap requested for an all-zero or ill-conditioned set");

  a_swap_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_nxt |-> i_held[chain_r])
  else $error("crb_adapt_seq: swap requested for a chain not held");

  a_synth_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) synth_start_nxt |-> i_held[chain_r] && !capture_only_r)
  else $error("crb_adapt_seq: synthesis started for a chain not held");

  a_start_idle_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SEQ_IDLE)
  else $error("crb_adapt_seq: start pulse outside IDLE");

  a_lead_in_within_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_LEAD_IN) && (timeout_r != '0) |-> (count_r != '0) && (count_r <= timeout_r))
  else $error("crb_adapt_seq: lead-in wait past its time-out");

  a_lead_in_timeout_rejects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_LEAD_IN) && !abort && !switch_moved && !i_cfg.check_off
    && !(dl && (run_r >= lead_in_r)) && (count_r == timeout_r)
    |=> (state_r == SEQ_END) && rejected_r && (reason_r == REASON_UPLINK))
  else $error("crb_adapt_seq: lead-in time-out without an uplink rejection");

  // rejections
  c_reject_uplink :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_END) && rejected_r && (reason_r == REASON_UPLINK));

  c_reject_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_END) && rejected_r && (reason_r == REASON_SWITCH));

  c_reject_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_END) && rejected_r && (reason_r == REASON_GAP));

  c_reject_clip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_END) && rejected_r && (reason_r == REASON_CLIP));

  c_reject_low_power :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_END) && rejected_r && (reason_r == REASON_LOW_POWER));

  c_reject_low_peak :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_END) && rejected_r && (reason_r == REASON_LOW_PEAK));

  c_reject_gate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_END) && rejected_r && (reason_r == REASON_GATE));

  c_reject_align :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_END) && rejected_r && (reason_r == REASON_ALIGN));

  c_reject_ill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_END) && rejected_r && (reason_r == REASON_ILL));

  c_reject_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_END) && rejected_r && (reason_r == REASON_OVERFLOW));

  // the two waits before a capture
  c_switch_in_holdoff :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {SEQ_SETTLE, SEQ_LEAD_IN}) && switch_moved);

  c_lead_in_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_LEAD_IN) && !i_cfg.check_off && !(dl && (run_r >= lead_in_r)) && (count_r == timeout_r));

  // unchecked captures and aborts
  c_zero_set_solved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_CHECK) && (step_r == STEP_SOLVE) && zero_set);

  c_synth_waits_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == SEQ_SYNTH_WAIT) && swap_pending);

  c_abort_in_synth :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && (state_r == SEQ_SYNTH));

  c_abort_swap_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && (state_r == SEQ_SWAP) && !swap_done);

  c_chain_reset_in_iteration :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && i_chain_flush[chain_r]);
  // verilog_format: on
`endif

endmodule
