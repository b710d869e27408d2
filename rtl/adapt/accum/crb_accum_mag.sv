module crb_accum_mag
  import crb_pkg::*;
  import crb_accum_sched_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_first,
    input  crb_iq_t                     i_v,
    input  crb_iq_t                     i_x,
    input  logic     [PEAK_SHIFT_W-1:0] i_peak_shift,
    output logic                        o_valid,
    output logic                        o_first,
    output crb_iq_t                     o_v,
    output crb_iq_t                     o_x,
    output crb_mag_t                    o_mag
);

  localparam int RADICAND_W = 2 * MAG_W;
  localparam int REM_W = MAG_W + 1;
  localparam int ROOT_STAGES = MAG_W;
  localparam int STAGES = ROOT_STAGES + 3;

  logic                      valid_r    [       STAGES];
  logic                      first_r    [       STAGES];
  crb_iq_t                   v_r        [       STAGES];
  crb_iq_t                   x_r        [       STAGES];
  logic     [RADICAND_W-2:0] square_i_r;
  logic     [RADICAND_W-2:0] square_q_r;
  logic     [RADICAND_W-1:0] radicand_r [  ROOT_STAGES];
  logic     [     REM_W-1:0] rem_r      [  ROOT_STAGES];
  crb_mag_t                  root_r     [ROOT_STAGES+1];
  logic     [   2*MAG_W-1:0] shifted;

  // side band through the squares, the sum, the root and the normalization
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_r[s] <= 1'b0;
        first_r[s] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      first_r[0] <= i_first;
      for (int s = 1; s < STAGES; s++) begin
        valid_r[s] <= valid_r[s-1];
        first_r[s] <= first_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    v_r[0] <= i_v;
    x_r[0] <= i_x;
    for (int s = 1; s < STAGES; s++) begin
      v_r[s] <= v_r[s-1];
      x_r[s] <= x_r[s-1];
    end
  end

  // squares and power
  always_ff @(posedge i_clk) begin
    square_i_r <= (RADICAND_W - 1)'(i_v.i * i_v.i);
    square_q_r <= (RADICAND_W - 1)'(i_v.q * i_v.q);
    radicand_r[0] <= RADICAND_W'(square_i_r) + RADICAND_W'(square_q_r);
  end

  // exact square root, one result bit per stage
  assign rem_r[0]  = '0;
  assign root_r[0] = '0;

  for (genvar s = 0; s < ROOT_STAGES; s++) begin : g_root
    logic [REM_W+1:0] remainder;
    logic [REM_W+2:0] difference;
    logic             fits;

    assign remainder = {rem_r[s], radicand_r[s][RADICAND_W-1-:2]};
    assign difference = {1'b0, remainder} - {2'b00, root_r[s], 2'b01};
    assign fits = ~difference[REM_W+2];

    always_ff @(posedge i_clk) begin
      root_r[s+1] <= {root_r[s][MAG_W-2:0], fits};
    end

    if (s < ROOT_STAGES - 1) begin : g_next
      always_ff @(posedge i_clk) begin
        radicand_r[s+1] <= radicand_r[s] << 2;
        rem_r[s+1] <= fits ? difference[REM_W-1:0] : remainder[REM_W-1:0];
      end
    end
  end

  // magnitude normalized by the peak shift, saturated
  assign shifted = (2 * MAG_W)'(root_r[ROOT_STAGES]) << i_peak_shift;

  always_ff @(posedge i_clk) begin
    o_mag <= (shifted[2*MAG_W-1:MAG_W] != '0) ? '1 : shifted[MAG_W-1:0];
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_first = first_r[STAGES-1];
  assign o_v = v_r[STAGES-1];
  assign o_x = x_r[STAGES-1];

endmodule
