module crb_accum_scale
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_accum_sched_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_load,
    input  logic           [    SAMPLE_W-1:0] i_v_peak,
    input  crb_basis_t     [   BASIS_MAX-1:0] i_basis,
    output logic           [PEAK_SHIFT_W-1:0] o_peak_shift,
    output logic           [      POWERS-1:2] o_norm_shift,
    output logic           [     SHIFT_W-1:0] o_basis_shift[  BASIS_MAX],
    output logic           [PEAK_SHIFT_W-1:0] o_x_shift,
    output crb_block_exp_t                    o_block_exp  [BASIS_MAX+1]
);

  localparam int BOUND_W = PRODUCT_W + 1;
  localparam int LENGTH_W = $clog2(BOUND_W + 1);
  localparam int EXP_BIAS = 16;
  localparam int X_HEADROOM = 2;

  typedef logic signed [BLOCK_EXP_W-1:0] exp_t;

  crb_mag_t                    peak_r;
  logic     [PEAK_SHIFT_W-1:0] zeros_r;
  crb_mag_t                    norm_peak_r;
  crb_mag_t                    power        [1:POWERS-1];
  logic     [      POWERS-1:2] step;
  logic     [     BOUND_W-1:0] bound_r      [    POWERS];
  logic     [     BOUND_W-1:0] bound_less_r [    POWERS];
  logic     [     SHIFT_W-1:0] shift_r      [    POWERS];
  exp_t                        steps_r      [    POWERS];
  exp_t                        zeros_times_r[    POWERS];
  exp_t                        offset_r     [    POWERS];
  exp_t                        exp_r        [    POWERS];
  exp_t                        basis_exp_r  [ BASIS_MAX];
  logic     [     SHIFT_W-1:0] basis_shift_r[ BASIS_MAX];
  exp_t                        x_exp_r;

  function automatic logic [PEAK_SHIFT_W-1:0] leading_zeros(crb_mag_t value);
    leading_zeros = '0;
    for (int b = 0; b < MAG_W; b++) begin
      if (value[b]) begin
        leading_zeros = PEAK_SHIFT_W'(MAG_W - 1 - b);
      end
    end
  endfunction

  function automatic logic [LENGTH_W-1:0] bit_length(logic [BOUND_W-1:0] value);
    bit_length = '0;
    for (int b = 0; b < BOUND_W; b++) begin
      if (value[b]) begin
        bit_length = LENGTH_W'(b + 1);
      end
    end
  endfunction

  // the inputs are static during an iteration, so every stage settles within
  // SETUP_CLOCKS - 2 clocks of the start, when the results are loaded

  // nonzero peak and its normalization
  always_ff @(posedge i_clk) begin
    peak_r <= (i_v_peak == '0) ? MAG_W'(1) : i_v_peak;
    zeros_r <= leading_zeros(peak_r);
    norm_peak_r <= peak_r << leading_zeros(peak_r);
  end

  // powers of the peak, doubling a product below 2^31
  assign power[1] = norm_peak_r;

  for (genvar k = 2; k < POWERS; k++) begin : g_peak_power
    logic [PRODUCT_W-1:0] product_r;

    always_ff @(posedge i_clk) begin
      product_r <= power[k-1] * norm_peak_r;
    end

    assign step[k]  = ~product_r[PRODUCT_W-1];
    assign power[k] = step[k] ? product_r[PRODUCT_W-2-:MAG_W] : product_r[PRODUCT_W-1-:MAG_W];
  end

  // bound, shift and exponent of each power
  for (genvar k = 0; k < POWERS; k++) begin : g_power_exp
    if (k == 0) begin : g_unit
      always_ff @(posedge i_clk) begin
        bound_r[k] <= BOUND_W'(peak_r) << MAG_W;
      end
    end else begin : g_bound
      always_ff @(posedge i_clk) begin
        bound_r[k] <= BOUND_W'(PRODUCT_W'(peak_r) * PRODUCT_W'(power[k]));
      end
    end

    always_ff @(posedge i_clk) begin
      bound_less_r[k] <= bound_r[k] - BOUND_W'(1);
      if (bit_length(bound_less_r[k]) > LENGTH_W'(MANT_W - 1)) begin
        shift_r[k] <= SHIFT_W'(bit_length(bound_less_r[k]) - LENGTH_W'(MANT_W - 1));
      end else begin
        shift_r[k] <= '0;
      end
      zeros_times_r[k] <= exp_t'(k) * exp_t'(zeros_r);
      offset_r[k] <= zeros_times_r[k] + steps_r[k] + exp_t'(EXP_BIAS - k);
      exp_r[k] <= offset_r[k] - exp_t'(shift_r[k]);
    end

    if (k < 2) begin : g_no_steps
      assign steps_r[k] = '0;
    end else begin : g_steps
      always_ff @(posedge i_clk) begin
        steps_r[k] <= steps_r[k-1] + exp_t'(step[k]);
      end
    end
  end

  // per basis function, unused entries get exponent zero
  for (genvar j = 0; j < BASIS_MAX; j++) begin : g_basis
    crb_basis_t entry;

    assign entry = i_basis[j];

    always_ff @(posedge i_clk) begin
      basis_shift_r[j] <= shift_r[entry.power];
      if (entry.used && (int'(entry.branch) < NUM_BRANCHES_MAX)) begin
        basis_exp_r[j] <= exp_r[entry.power];
      end else begin
        basis_exp_r[j] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (exp_r[0] > exp_t'(X_HEADROOM)) begin
      x_exp_r <= exp_r[0] - exp_t'(X_HEADROOM);
    end else begin
      x_exp_r <= '0;
    end
  end

  // held results
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      o_peak_shift <= zeros_r;
      o_norm_shift <= step;
      o_basis_shift <= basis_shift_r;
      o_x_shift <= PEAK_SHIFT_W'(x_exp_r);
      for (int j = 0; j < BASIS_MAX; j++) begin
        o_block_exp[j] <= basis_exp_r[j];
      end
      o_block_exp[BASIS_MAX] <= x_exp_r;
    end
  end

endmodule
