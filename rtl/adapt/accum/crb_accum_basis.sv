module crb_accum_basis
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_accum_sched_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_load,
    input  crb_fit_cfg_t                         i_cfg,
    input  logic              [     SHIFT_W-1:0] i_basis_shift[BASIS_MAX],
    input  logic              [PEAK_SHIFT_W-1:0] i_x_shift,
    input  logic                                 i_valid,
    input  logic                                 i_first,
    input  crb_accum_sample_t                    i_sample,
    output logic                                 o_valid,
    output logic                                 o_first,
    output crb_cmant_t                           o_operand    [ OPERANDS]
);

  localparam int VALUE_STAGES = 4;
  localparam int X_W = SAMPLE_W + 2 ** PEAK_SHIFT_W;

  typedef logic signed [X_W-1:0] x_wide_t;

  localparam crb_mant_t X_MAX = {1'b0, {(MANT_W - 1) {1'b1}}};
  localparam crb_mant_t X_MIN = {1'b1, {(MANT_W - 1) {1'b0}}};

  crb_accum_sample_t                     delay      [      DELAY_TAPS];
  crb_accum_sample_t                     delay_r    [  1:DELAY_TAPS-1];
  logic                                  tap_valid_r[    1:LOOK_AHEAD];
  logic                                  tap_first_r[    1:LOOK_AHEAD];
  logic                                  valid_r    [    VALUE_STAGES];
  logic                                  first_r    [    VALUE_STAGES];
  logic                                  used_r     [       BASIS_MAX];
  logic              [BASIS_POWER_W-1:0] power_r    [       BASIS_MAX];
  logic              [  DELAY_IDX_W-1:0] data_tap_r [       BASIS_MAX];
  logic              [  DELAY_IDX_W-1:0] power_tap_r[       BASIS_MAX];
  crb_iq_t                               x_r;
  crb_cmant_t                            x_scaled_r [1:VALUE_STAGES-1];

  function automatic crb_mant_t x_scale(crb_real_t value, logic [PEAK_SHIFT_W-1:0] shift);
    x_wide_t shifted;
    shifted = x_wide_t'(value) <<< shift;
    if (shifted[X_W-1:MANT_W-1] == '0 || shifted[X_W-1:MANT_W-1] == '1) begin
      return shifted[MANT_W-1:0];
    end
    return shifted[X_W-1] ? X_MIN : X_MAX;
  endfunction

  // taps of the basis functions, lags clamped to -2 to +2
  for (genvar j = 0; j < BASIS_MAX; j++) begin : g_taps
    crb_basis_t                   entry;
    crb_dpd_tap_t                 tap;
    logic signed  [DPD_LAG_W-1:0] lag;
    logic                         unused_sources;

    assign entry = i_cfg.basis[j];
    assign tap = (int'(entry.branch) < NUM_BRANCHES_MAX) ? i_cfg.tap[entry.branch] : '0;

    // the fit forms every basis function from v and abs(v) until the band basis is built
    assign unused_sources = ^{tap.source, tap.index};

    always_comb begin
      lag = tap.lag;
      if (tap.lag < DPD_LAG_W'(DPD_LAG_MIN)) begin
        lag = DPD_LAG_W'(DPD_LAG_MIN);
      end else if (tap.lag > DPD_LAG_W'(DPD_LAG_MAX)) begin
        lag = DPD_LAG_W'(DPD_LAG_MAX);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_load) begin
        used_r[j] <= entry.used && (int'(entry.branch) < NUM_BRANCHES_MAX);
        power_r[j] <= entry.power;
        data_tap_r[j] <= DELAY_IDX_W'(LOOK_AHEAD) + DELAY_IDX_W'(tap.mem_delay);
        power_tap_r[j] <= DELAY_IDX_W'(LOOK_AHEAD) + DELAY_IDX_W'(tap.mem_delay) + DELAY_IDX_W'(int'(lag));
      end
    end
  end

  // delay line, tap 0 holds the newest sample
  always_ff @(posedge i_clk) begin
    delay_r[1] <= i_sample;
    for (int o = 2; o < DELAY_TAPS; o++) begin
      delay_r[o] <= delay_r[o-1];
    end
  end

  always_comb begin
    delay[0] = i_sample;
    for (int o = 1; o < DELAY_TAPS; o++) begin
      delay[o] = delay_r[o];
    end
  end

  // index n is valid when sample n, at tap LOOK_AHEAD, came from a pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int o = 1; o <= LOOK_AHEAD; o++) begin
        tap_valid_r[o] <= 1'b0;
        tap_first_r[o] <= 1'b0;
      end
      for (int s = 0; s < VALUE_STAGES; s++) begin
        valid_r[s] <= 1'b0;
        first_r[s] <= 1'b0;
      end
    end else begin
      tap_valid_r[1] <= i_valid;
      tap_first_r[1] <= i_first;
      for (int o = 2; o <= LOOK_AHEAD; o++) begin
        tap_valid_r[o] <= tap_valid_r[o-1];
        tap_first_r[o] <= tap_first_r[o-1];
      end
      valid_r[0] <= tap_valid_r[LOOK_AHEAD];
      first_r[0] <= tap_first_r[LOOK_AHEAD];
      for (int s = 1; s < VALUE_STAGES; s++) begin
        valid_r[s] <= valid_r[s-1];
        first_r[s] <= first_r[s-1];
      end
    end
  end

  // basis values
  for (genvar j = 0; j < BASIS_MAX; j++) begin : g_value
    crb_accum_basis_value u_value (
        .i_clk      (i_clk),
        .i_delay    (delay),
        .i_used     (used_r[j]),
        .i_power    (power_r[j]),
        .i_data_tap (data_tap_r[j]),
        .i_power_tap(power_tap_r[j]),
        .i_shift    (i_basis_shift[j]),
        .o_mant     (o_operand[j])
    );
  end

  // x, shifted left by its exponent and saturated
  always_ff @(posedge i_clk) begin
    x_r <= delay[LOOK_AHEAD].x;
    x_scaled_r[1].i <= x_scale(x_r.i, i_x_shift);
    x_scaled_r[1].q <= x_scale(x_r.q, i_x_shift);
    for (int s = 2; s < VALUE_STAGES; s++) begin
      x_scaled_r[s] <= x_scaled_r[s-1];
    end
  end

  assign o_operand[X_OPERAND] = x_scaled_r[VALUE_STAGES-1];
  assign o_valid = valid_r[VALUE_STAGES-1];
  assign o_first = first_r[VALUE_STAGES-1];

endmodule
