module crb_oc_gate
  import crb_pkg::*;
  import crb_oc_pkg::*;
  import crb_oc_table_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic                           i_valid,
    input  logic                           i_dl,
    input  logic                           i_trip,
    input  logic      [OC_RAMP_LOG2_W-1:0] i_ramp_log2,
    output crb_gate_t                      o_gain     [LANES],
    output logic                           o_open
);

  localparam int RAMP_INDEX_W = RAMP_ARG_W - RAMP_FRAC_W;
  localparam int STEP_SHIFT_W = $clog2(OC_RAMP_LOG2_MAX + 1);
  localparam int GAIN_STAGES = 3;

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [RAMP_ARG_W-1:0] ramp_arg_t;
  typedef logic signed [LEVEL_W+2:0] reach_t;

  level_t                       level_r;
  level_t                       level       [    LANES+1];
  logic                         open_target;
  ramp_arg_t                    argument_r  [      LANES];
  logic      [RAMP_INDEX_W-1:0] ramp_index  [      LANES];
  logic      [ RAMP_FRAC_W-1:0] fraction_r  [      LANES];
  crb_gate_t                    base_r      [      LANES];
  crb_gate_t                    rise_r      [      LANES];
  crb_gate_t                    gain_r      [      LANES];
  logic                         open_r      [GAIN_STAGES];

  // level after each sample, both samples stepped from the registered level
  always_comb begin
    logic [STEP_SHIFT_W-1:0] shift;
    if (i_ramp_log2 > OC_RAMP_LOG2_W'(OC_RAMP_LOG2_MAX)) begin
      shift = '0;
    end else begin
      shift = STEP_SHIFT_W'(OC_RAMP_LOG2_MAX) - i_ramp_log2;
    end
    open_target = i_valid && i_dl && !i_trip;
    level[0] = level_r;
    for (int l = 0; l < LANES; l++) begin
      reach_t distance;
      reach_t moved;
      distance = reach_t'(l + 1) << shift;
      if (open_target) begin
        moved = reach_t'(level_r) + distance;
        level[l+1] = (moved >= reach_t'(LEVEL_OPEN)) ? level_t'(LEVEL_OPEN) : level_t'(moved);
      end else begin
        moved = reach_t'(level_r) - distance;
        level[l+1] = (moved < 0) ? '0 : level_t'(moved);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      level_r <= '0;
    end else begin
      level_r <= level[LANES];
    end
  end

  // ramp argument is the sum of the levels before and after the sample
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      argument_r[l] <= ramp_arg_t'(level[l]) + ramp_arg_t'(level[l+1]);
    end
  end

  // table points either side
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ramp_index[l] = argument_r[l][RAMP_ARG_W-1:RAMP_FRAC_W];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      fraction_r[l] <= argument_r[l][RAMP_FRAC_W-1:0];
      base_r[l] <= RAMP_TABLE[ramp_index[l]];
      if (ramp_index[l] == RAMP_INDEX_W'(RAMP_POINTS - 1)) begin
        rise_r[l] <= '0;
      end else begin
        rise_r[l] <= RAMP_TABLE[ramp_index[l]+1] - RAMP_TABLE[ramp_index[l]];
      end
    end
  end

  // linear interpolation
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      gain_r[l] <= base_r[l] + GATE_W'((rise_r[l] * fraction_r[l] + GATE_W'(2 ** (RAMP_FRAC_W - 1))) >> RAMP_FRAC_W);
    end
  end

  // fully open flag, cleared with the beats a chain reset removes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int s = 0; s < GAIN_STAGES; s++) begin
        open_r[s] <= 1'b0;
      end
    end else begin
      open_r[0] <= (level[0] == level_t'(LEVEL_OPEN)) && (level[LANES] == level_t'(LEVEL_OPEN));
      for (int s = 1; s < GAIN_STAGES; s++) begin
        open_r[s] <= open_r[s-1];
      end
    end
  end

  assign o_gain = gain_r;
  assign o_open = open_r[GAIN_STAGES-1];

endmodule
