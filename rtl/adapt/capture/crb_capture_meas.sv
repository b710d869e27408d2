module crb_capture_meas
  import crb_pkg::*;
  import crb_adapt_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic      [   SAMPLE_W-2:0] i_clip_level,
    input  crb_pair_t                   i_tx,
    input  logic                        i_tx_valid,
    input  crb_pair_t                   i_obs,
    input  logic                        i_obs_valid,
    output logic      [CAP_COUNT_W-1:0] o_clip_count,
    output logic      [    POWER_W-1:0] o_tx_power,
    output logic      [    POWER_W-1:0] o_obs_power,
    output logic      [    POWER_W-1:0] o_obs_peak
);

  localparam int SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int SUM_W = SQUARE_W + 2;
  localparam int ACC_SUM_W = SUM_W + CAP_SAMPLE_ADDR_W - 1;
  localparam int POWER_SHIFT = CAP_SAMPLE_ADDR_W;
  localparam int LEVEL_W = SAMPLE_W + 1;
  localparam int PARTS = 2;
  localparam int CLIP_PAIR_W = 2;
  localparam int STAGES = 3;

  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [SQUARE_W:0] power_t;

  square_t                       tx_square_r   [LANES] [PARTS];
  square_t                       obs_square_r  [LANES] [PARTS];
  logic        [      LANES-1:0] clip_r;
  power_t                        tx_power_r    [LANES];
  power_t                        obs_power_r   [LANES];
  logic        [CLIP_PAIR_W-1:0] clip_pair_r;
  logic        [      SUM_W-1:0] tx_pair_r;
  logic        [      SUM_W-1:0] obs_pair_r;
  power_t                        obs_max_r;
  logic        [CLIP_PAIR_W-1:0] clip_pair_d_r;
  logic        [       STAGES:1] valid_tx_r;
  logic        [       STAGES:1] valid_obs_r;

  logic        [  ACC_SUM_W-1:0] tx_acc_r;
  logic        [  ACC_SUM_W-1:0] obs_acc_r;
  power_t                        peak_r;
  logic        [CAP_COUNT_W-1:0] clip_count_r;
  logic signed [    LEVEL_W-1:0] level_pos;
  logic signed [    LEVEL_W-1:0] level_neg;

  assign level_pos = LEVEL_W'(signed'({1'b0, i_clip_level}));
  assign level_neg = -level_pos;

  // squares and clip tests
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      tx_square_r[l][0] <= SQUARE_W'(i_tx[l].i * i_tx[l].i);
      tx_square_r[l][1] <= SQUARE_W'(i_tx[l].q * i_tx[l].q);
      obs_square_r[l][0] <= SQUARE_W'(i_obs[l].i * i_obs[l].i);
      obs_square_r[l][1] <= SQUARE_W'(i_obs[l].q * i_obs[l].q);
      clip_r[l] <= (LEVEL_W'(i_obs[l].i) >= level_pos) || (LEVEL_W'(i_obs[l].i) <= level_neg) ||
          (LEVEL_W'(i_obs[l].q) >= level_pos) || (LEVEL_W'(i_obs[l].q) <= level_neg);
    end
  end

  // sample powers
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      tx_power_r[l]  <= power_t'(tx_square_r[l][0]) + power_t'(tx_square_r[l][1]);
      obs_power_r[l] <= power_t'(obs_square_r[l][0]) + power_t'(obs_square_r[l][1]);
    end
    clip_pair_r <= CLIP_PAIR_W'(clip_r[0]) + CLIP_PAIR_W'(clip_r[1]);
  end

  // pair sums and pair peak
  always_ff @(posedge i_clk) begin
    tx_pair_r     <= SUM_W'(tx_power_r[0]) + SUM_W'(tx_power_r[1]);
    obs_pair_r    <= SUM_W'(obs_power_r[0]) + SUM_W'(obs_power_r[1]);
    obs_max_r     <= (obs_power_r[0] >= obs_power_r[1]) ? obs_power_r[0] : obs_power_r[1];
    clip_pair_d_r <= clip_pair_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_tx_r  <= '0;
      valid_obs_r <= '0;
    end else begin
      valid_tx_r  <= {valid_tx_r[STAGES-1:1], i_tx_valid};
      valid_obs_r <= {valid_obs_r[STAGES-1:1], i_obs_valid};
    end
  end

  // capture totals
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tx_acc_r     <= '0;
      obs_acc_r    <= '0;
      peak_r       <= '0;
      clip_count_r <= '0;
    end else begin
      if (valid_tx_r[STAGES]) begin
        tx_acc_r <= tx_acc_r + ACC_SUM_W'(tx_pair_r);
      end
      if (valid_obs_r[STAGES]) begin
        obs_acc_r    <= obs_acc_r + ACC_SUM_W'(obs_pair_r);
        clip_count_r <= clip_count_r + CAP_COUNT_W'(clip_pair_d_r);
        if (obs_max_r > peak_r) begin
          peak_r <= obs_max_r;
        end
      end
    end
  end

  assign o_tx_power   = tx_acc_r[POWER_SHIFT+:POWER_W];
  assign o_obs_power  = obs_acc_r[POWER_SHIFT+:POWER_W];
  assign o_obs_peak   = POWER_W'(peak_r);
  assign o_clip_count = clip_count_r;

endmodule
