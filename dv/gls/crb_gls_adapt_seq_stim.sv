module crb_gls_adapt_seq_stim
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_seq_pkg::*;
#(
    parameter int CLOCKS       = 1000,
    parameter int NUM_CHAINS   = 4,
    parameter int NUM_BRANCHES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    output crb_seq_cfg_t                   i_cfg,
    output logic                           i_start,
    output logic         [CHAIN_IDX_W-1:0] i_start_chain,
    output logic                           i_release,
    output logic                           i_enable     [  NUM_CHAINS],
    output crb_basis_t   [  BASIS_MAX-1:0] i_basis,
    output crb_dpd_tap_t                   i_tap        [NUM_BRANCHES],

    output logic                   i_held         [NUM_CHAINS],
    output logic                   i_chain_flush  [NUM_CHAINS],
    output logic                   i_dl           [NUM_CHAINS],
    output logic                   i_swap_pending [NUM_CHAINS],
    output logic                   i_swap_done    [NUM_CHAINS],
    output logic [CHAIN_IDX_W-1:0] i_obs_chain_sel,

    input  logic          o_cap_start,
    output logic          i_cap_busy,
    output logic          i_cap_done,
    output crb_cap_meas_t i_cap_meas,

    input  logic           o_align_start,
    output logic           i_align_busy,
    output logic           i_align_est_done,
    output crb_align_res_t i_align_res,

    input  logic o_accum_start,
    output logic i_accum_busy,
    output logic i_accum_done,

    input  logic          o_solver_start,
    output logic          i_solver_busy,
    output logic          i_solver_done,
    output crb_ill_t      i_ill,
    output crb_scomplex_t i_coef        [BASIS_MAX],

    input  logic                       o_synth_start,
    input  logic                       o_synth_abort,
    output logic                       i_synth_busy,
    output logic                       i_synth_done,
    output logic [LUT_SAT_COUNT_W-1:0] i_sat_count,
    input  logic                       o_swap_req   [NUM_CHAINS],

    input logic                             o_obs_drive,
    input logic           [CHAIN_IDX_W-1:0] o_chain,
    input crb_seq_state_t                   o_state
);

  localparam int UNITS = 5;
  localparam int CAPTURE = 0;
  localparam int ALIGN = 1;
  localparam int ACCUM = 2;
  localparam int SOLVER = 3;
  localparam int SYNTH = 4;

  logic [      UNITS-1:0] start;
  logic [      UNITS-1:0] busy_r;
  logic [      UNITS-1:0] done_r;
  logic [            7:0] left_r     [     UNITS];
  logic [            5:0] swap_wait_r[NUM_CHAINS];
  logic [CHAIN_IDX_W-1:0] switch_r;
  logic                   moved_r;

  assign start = {o_synth_start, o_solver_start, o_accum_start, o_align_start, o_cap_start};

  assign i_cap_busy = busy_r[CAPTURE];
  assign i_cap_done = done_r[CAPTURE];
  assign i_align_busy = busy_r[ALIGN];
  assign i_align_est_done = done_r[ALIGN];
  assign i_accum_busy = busy_r[ACCUM];
  assign i_accum_done = done_r[ACCUM];
  assign i_solver_busy = busy_r[SOLVER];
  assign i_solver_done = done_r[SOLVER];
  assign i_synth_busy = busy_r[SYNTH];
  assign i_synth_done = done_r[SYNTH];

  // units: busy from the clock after the start, done in the last busy clock; an abort stops the synthesizer
  always_ff @(posedge i_clk) begin
    for (int unit = 0; unit < UNITS; unit++) begin
      done_r[unit] <= 1'b0;
      if (start[unit]) begin
        busy_r[unit] <= 1'b1;
        left_r[unit] <= 8'($urandom_range(60, 2));
      end else if (busy_r[unit]) begin
        left_r[unit] <= left_r[unit] - 8'd1;
        if (left_r[unit] == 8'd1) begin
          done_r[unit] <= 1'b1;
        end
        if (left_r[unit] == 8'd0) begin
          busy_r[unit] <= 1'b0;
        end
      end
    end
    if (busy_r[ALIGN] && left_r[ALIGN] == 8'd1) begin
      busy_r[ALIGN] <= 1'b0;
    end
    if (o_synth_abort && busy_r[SYNTH]) begin
      busy_r[SYNTH] <= 1'b0;
      done_r[SYNTH] <= 1'b0;
    end
    if (!i_rst_n) begin
      busy_r <= '0;
      done_r <= '0;
    end
  end

  // figures, passing the checks most of the time
  always_ff @(posedge i_clk) begin
    if (done_r[CAPTURE] || !i_rst_n) begin
      i_cap_meas <= $bits(crb_cap_meas_t)'({$urandom, $urandom, $urandom, $urandom});
      i_cap_meas.uplink <= $urandom_range(15) == 0;
      i_cap_meas.gap <= $urandom_range(15) == 0;
      i_cap_meas.switch_moved <= $urandom_range(15) == 0;
      i_cap_meas.gate_closed <= $urandom_range(15) == 0;
      i_cap_meas.clip_count <= CAP_COUNT_W'($urandom_range(20));
    end
    if (done_r[ALIGN] || !i_rst_n) begin
      i_align_res <= $bits(crb_align_res_t)'({$urandom, $urandom, $urandom});
      i_align_res.quality_low <= $urandom_range(7) == 0;
      i_align_res.lag_edge <= $urandom_range(7) == 0;
    end
    if (done_r[SOLVER] || !i_rst_n) begin
      i_ill <= $urandom_range(3) == 0 ? $bits(crb_ill_t)'($urandom) : '0;
      for (int j = 0; j < BASIS_MAX; j++) begin
        i_coef[j] <= $urandom_range(7) == 0 ? '0 :
            $bits(crb_scomplex_t)'({$urandom, $urandom, $urandom});
      end
    end
    if (done_r[SYNTH] || !i_rst_n) begin
      i_sat_count <= $urandom_range(1) == 0 ? '0 : LUT_SAT_COUNT_W'($urandom);
    end
  end

  // chains: swaps at a later marker, software swaps, ownership, downlink and chain resets
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      i_swap_done[c] <= 1'b0;
      if (i_swap_pending[c]) begin
        swap_wait_r[c] <= swap_wait_r[c] - 6'd1;
        if (swap_wait_r[c] == 6'd0) begin
          i_swap_done[c]    <= 1'b1;
          i_swap_pending[c] <= 1'b0;
        end
      end else if (o_swap_req[c] || $urandom_range(999) == 0) begin
        i_swap_pending[c] <= 1'b1;
        swap_wait_r[c]    <= 6'($urandom);
      end
      if ($urandom_range(1999) == 0) begin
        i_held[c] <= !i_held[c];
      end
      if ($urandom_range(299) == 0) begin
        i_dl[c] <= !i_dl[c];
      end
      i_chain_flush[c] <= $urandom_range(2999) == 0;
      if (!i_rst_n) begin
        i_swap_pending[c] <= 1'b0;
        i_held[c]         <= 1'b1;
        i_dl[c]           <= 1'b1;
        i_chain_flush[c]  <= 1'b0;
      end
    end
  end

  // the observation switch follows the engine while it drives, and now and then moves by itself
  always_ff @(posedge i_clk) begin
    if ($urandom_range(999) == 0) begin
      switch_r <= CHAIN_IDX_W'($urandom);
    end
    moved_r <= $urandom_range(1999) == 0;
  end

  assign i_obs_chain_sel = o_obs_drive && !moved_r ? o_chain : switch_r;

  // registers: short waits so that iterations finish, starts and releases only where software may give them
  always_ff @(posedge i_clk) begin
    i_start   <= 1'b0;
    i_release <= 1'b0;
    if (!i_rst_n || $urandom_range(2999) == 0) begin
      i_cfg <= $bits(
          crb_seq_cfg_t
      )'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
      i_cfg.mode <= 2'($urandom_range(2));
      i_cfg.check_off <= $urandom_range(3) == 0;
      i_cfg.obs_override <= $urandom_range(7) == 0;
      i_cfg.holdoff <= CAP_HOLDOFF_W'($urandom_range(40));
      i_cfg.lead_in <= CAP_LEAD_IN_W'($urandom_range(40));
      i_cfg.clip_limit <= CAP_COUNT_W'($urandom_range(24));
      i_cfg.tx_power_min <= POWER_W'($urandom) >> 4;
      i_cfg.obs_power_min <= POWER_W'($urandom) >> 4;
      i_cfg.sat_limit <= LUT_SAT_COUNT_W'($urandom);
      for (int c = 0; c < NUM_CHAINS; c++) i_enable[c] <= 1'($urandom);
      for (int j = 0; j < BASIS_MAX; j++) i_basis[j] <= $bits(crb_basis_t)'($urandom);
      for (int b = 0; b < NUM_BRANCHES; b++) i_tap[b] <= $bits(crb_dpd_tap_t)'($urandom);
    end else if (o_state == SEQ_IDLE && !i_start && i_cfg.mode != MODE_CONTINUOUS && $urandom_range(
            31
        ) == 0) begin
      i_start       <= 1'b1;
      i_start_chain <= CHAIN_IDX_W'($urandom);
    end else if (o_state == SEQ_HOLD && $urandom_range(31) == 0) begin
      i_release <= 1'b1;
    end
  end

endmodule
