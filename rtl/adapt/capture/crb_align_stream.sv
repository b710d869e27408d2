module crb_align_stream
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_oc_table_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  crb_cap_rdata_t                    i_rdata,
    input  logic                              i_shift,
    input  logic                              i_valid,
    input  logic                              i_odd,
    input  logic           [ALIGN_FRAC_W-1:0] i_frac,
    output crb_pair_t                         o_obs,
    output crb_pair_t                         o_tx,
    output logic                              o_valid
);

  localparam int TAPS = FARROW_TAPS;
  localparam int COEF_W = 16;
  localparam int WINDOW_WORDS = 3;
  localparam int FARROW_LATENCY = 4;
  localparam int LATENCY = FARROW_LATENCY + 1;

  typedef logic signed [COEF_W-1:0] coef_t;

  // cubic Lagrange weights shared with the output conditioner
  if (FARROW_STEPS != 2 ** ALIGN_FRAC_W) begin : g_table_steps
    $error("crb_align_stream: Farrow table size does not match ALIGN_FRAC_W");
  end

  crb_pair_t             window_r[  WINDOW_WORDS];
  crb_iq_t               sample  [2*WINDOW_WORDS];
  crb_pair_t             tx_r    [     LATENCY+1];
  logic      [LATENCY:0] valid_r;
  crb_iq_t               tap_r   [         LANES] [TAPS];
  coef_t                 coef_r  [          TAPS];

  // three-word window of the observation, newest word last
  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      for (int w = 0; w < WINDOW_WORDS - 1; w++) begin
        window_r[w] <= window_r[w+1];
      end
      window_r[WINDOW_WORDS-1] <= i_rdata.obs;
    end
    tx_r[0] <= i_rdata.tx;
    for (int d = 1; d <= LATENCY; d++) begin
      tx_r[d] <= tx_r[d-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-1:0], i_valid};
    end
  end

  always_comb begin
    for (int w = 0; w < WINDOW_WORDS; w++) begin
      sample[2*w]   = window_r[w][0];
      sample[2*w+1] = window_r[w][1];
    end
  end

  // taps of both lanes and the weights of this delay
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < TAPS; j++) begin
        tap_r[l][j] <= i_odd ? sample[l+j+1] : sample[l+j];
      end
    end
    for (int j = 0; j < TAPS; j++) begin
      coef_r[j] <= FARROW_COEF[i_frac][j];
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lanes
    crb_align_farrow #(
        .TAPS  (TAPS),
        .COEF_W(COEF_W)
    ) u_farrow (
        .i_clk   (i_clk),
        .i_tap   (tap_r[l]),
        .i_coef  (coef_r),
        .o_sample(o_obs[l])
    );
  end

  assign o_tx    = tx_r[LATENCY];
  assign o_valid = valid_r[LATENCY];

endmodule
