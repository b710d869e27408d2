module crb_accum_power
  import crb_pkg::*;
  import crb_accum_sched_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic                           i_first,
    input  crb_iq_t                        i_v,
    input  crb_iq_t                        i_x,
    input  crb_mag_t                       i_mag,
    input  logic              [POWERS-1:2] i_norm_shift,
    output logic                           o_valid,
    output logic                           o_first,
    output crb_accum_sample_t              o_sample
);

  localparam int STAGES = POWERS - 1;

  logic        valid_r[  STAGES-1];
  logic        first_r[  STAGES-1];
  crb_iq_t     v_r    [  STAGES-1];
  crb_iq_t     x_r    [  STAGES-1];
  crb_mag_t    mag_r  [  STAGES-1];
  crb_powers_t power_r[  STAGES-1];
  crb_mag_t    power  [1:POWERS-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES - 1; s++) begin
        valid_r[s] <= 1'b0;
        first_r[s] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      first_r[0] <= i_first;
      for (int s = 1; s < STAGES - 1; s++) begin
        valid_r[s] <= valid_r[s-1];
        first_r[s] <= first_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    v_r[0]   <= i_v;
    x_r[0]   <= i_x;
    mag_r[0] <= i_mag;
    for (int s = 1; s < STAGES - 1; s++) begin
      v_r[s]   <= v_r[s-1];
      x_r[s]   <= x_r[s-1];
      mag_r[s] <= mag_r[s-1];
    end
  end

  // chain of products, truncated and saturated to 16 bits after each
  assign power[1] = i_mag;

  for (genvar k = 2; k < POWERS; k++) begin : g_chain
    logic     [PRODUCT_W-1:0] product;
    crb_mag_t                 limited_r;

    if (k == 2) begin : g_square
      assign product = power[k-1] * i_mag;
    end else begin : g_next
      assign product = power[k-1] * mag_r[k-3];
    end

    always_ff @(posedge i_clk) begin
      if (!i_norm_shift[k]) begin
        limited_r <= product[PRODUCT_W-1-:MAG_W];
      end else if (product[PRODUCT_W-1]) begin
        limited_r <= '1;
      end else begin
        limited_r <= product[PRODUCT_W-2-:MAG_W];
      end
    end

    assign power[k] = limited_r;
  end

  // powers line up in the stage registers
  for (genvar s = 0; s < STAGES - 1; s++) begin : g_stage
    if (s == 0) begin : g_first
      always_ff @(posedge i_clk) begin
        power_r[s] <= '0;
        power_r[s][1] <= power[1];
      end
    end else begin : g_next
      always_ff @(posedge i_clk) begin
        power_r[s] <= power_r[s-1];
        power_r[s][s+1] <= power[s+1];
      end
    end
  end

  // invalid samples leave as zero, so the delay line needs no clearing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
    end else begin
      o_valid <= valid_r[STAGES-2];
      o_first <= valid_r[STAGES-2] && first_r[STAGES-2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES-2]) begin
      o_sample.v <= v_r[STAGES-2];
      o_sample.x <= x_r[STAGES-2];
      o_sample.power <= power_r[STAGES-2];
      o_sample.power[POWERS-1] <= power[POWERS-1];
    end else begin
      o_sample <= '0;
    end
  end

endmodule
