module crb_duc_sincos
  import crb_pkg::*;
  import crb_duc_pkg::*;
  import crb_duc_coef_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    // the phase bits below the table fraction are truncated by design
    /* verilator lint_off UNUSEDSIGNAL */
    input  crb_duc_phase_t i_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output crb_duc_osc_t   o_osc
);

  localparam int QUADRANT_W = 2;
  localparam int INDEX_LSB = NCO_W - QUADRANT_W - NCO_INDEX_W;
  localparam int FRAC_LSB = INDEX_LSB - NCO_FRAC_W;
  localparam int OFFSET_W = NCO_FRAC_W + 1;
  localparam int SLOPE_W = SAMPLE_W;
  localparam int TABLE_W = 16;
  localparam int QUADRANT_DEPTH = 3;
  localparam int TABLE_DEPTH = 2;
  localparam int CORR_W = SLOPE_W + TABLE_W + 1;
  localparam int TABLE_SHIFT = NCO_SLOPE_SHIFT - 1;
  localparam int FIRST_W = TABLE_W + NCO_SLOPE_SHIFT + 1;
  localparam logic signed [SLOPE_W-1:0] SLOPE = SLOPE_W'(NCO_SLOPE);
  localparam logic signed [FIRST_W-1:0] ROUND_HALF = FIRST_W'(2 ** (NCO_SLOPE_SHIFT - 1));

  logic         [ QUADRANT_W-1:0] quadrant;
  logic         [NCO_INDEX_W-1:0] index;
  logic         [ NCO_FRAC_W-1:0] frac;
  logic signed  [   OFFSET_W-1:0] offset;

  logic         [ QUADRANT_W-1:0] quadrant_r  [QUADRANT_DEPTH];
  logic         [    TABLE_W-1:0] sin_table_r [   TABLE_DEPTH];
  logic         [    TABLE_W-1:0] cos_table_r [   TABLE_DEPTH];
  logic signed  [    SLOPE_W-1:0] slope_r;
  logic signed  [     CORR_W-1:0] sin_corr_r;
  logic signed  [     CORR_W-1:0] cos_corr_r;
  logic signed  [    FIRST_W-1:0] sin_sum;
  logic signed  [    FIRST_W-1:0] cos_sum;
  crb_real_t                      sin_first_r;
  crb_real_t                      cos_first_r;
  crb_duc_osc_t                   osc_r;

  // phase fields; the offset from the interval centre is 2r + 1 - 128
  always_comb begin
    quadrant = i_phase[NCO_W-1-:QUADRANT_W];
    index    = i_phase[INDEX_LSB+:NCO_INDEX_W];
    frac     = i_phase[FRAC_LSB+:NCO_FRAC_W];
    offset   = $signed({~frac[NCO_FRAC_W-1], frac[NCO_FRAC_W-2:0], 1'b1});
  end

  // table read and slope
  always_ff @(posedge i_clk) begin
    quadrant_r[0]  <= quadrant;
    sin_table_r[0] <= NCO_TABLE[index];
    cos_table_r[0] <= NCO_TABLE[~index];
    slope_r        <= SLOPE_W'(offset) * SLOPE;
  end

  // first-order correction products
  always_ff @(posedge i_clk) begin
    quadrant_r[1]  <= quadrant_r[0];
    sin_table_r[1] <= sin_table_r[0];
    cos_table_r[1] <= cos_table_r[0];
    sin_corr_r     <= $signed({slope_r[SLOPE_W-1], slope_r}) * $signed({1'b0, cos_table_r[0]});
    cos_corr_r     <= $signed({slope_r[SLOPE_W-1], slope_r}) * $signed({1'b0, sin_table_r[0]});
  end

  // first quadrant, always within 1 to 32767
  always_comb begin
    sin_sum = (FIRST_W'($signed({1'b0, sin_table_r[1]})) <<< TABLE_SHIFT) + FIRST_W'(sin_corr_r) +
        ROUND_HALF;
    cos_sum = (FIRST_W'($signed({1'b0, cos_table_r[1]})) <<< TABLE_SHIFT) - FIRST_W'(cos_corr_r) +
        ROUND_HALF;
  end

  always_ff @(posedge i_clk) begin
    quadrant_r[2] <= quadrant_r[1];
    sin_first_r   <= crb_real_t'(sin_sum >>> NCO_SLOPE_SHIFT);
    cos_first_r   <= crb_real_t'(cos_sum >>> NCO_SLOPE_SHIFT);
  end

  // quadrant
  always_ff @(posedge i_clk) begin
    case (quadrant_r[QUADRANT_DEPTH-1])
      2'd0: begin
        osc_r.cos <= cos_first_r;
        osc_r.sin <= sin_first_r;
      end
      2'd1: begin
        osc_r.cos <= -sin_first_r;
        osc_r.sin <= cos_first_r;
      end
      2'd2: begin
        osc_r.cos <= -cos_first_r;
        osc_r.sin <= -sin_first_r;
      end
      default: begin
        osc_r.cos <= sin_first_r;
        osc_r.sin <= -cos_first_r;
      end
    endcase
  end

  assign o_osc = osc_r;

`ifndef SYNTHESIS
  // every register behind the table holds a computed value three clocks after reset
  localparam logic [31:0] RADIUS_MIN = 32'd1073600000;
  localparam logic [31:0] RADIUS_MAX = 32'd1073760000;

  localparam int PRIMED_CLOCKS = 3;
  localparam int PRIMED_W = $clog2(PRIMED_CLOCKS + 1);

  logic [PRIMED_W-1:0] primed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= '0;
    end else if (primed_r != PRIMED_W'(PRIMED_CLOCKS)) begin
      primed_r <= primed_r + PRIMED_W'(1);
    end
  end

  a_first_quadrant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || (primed_r != PRIMED_W'(PRIMED_CLOCKS)))
    (sin_first_r > crb_real_t'(0)) && (cos_first_r > crb_real_t'(0)))
  else $error("crb_duc_sincos: first-quadrant value out of range");

  a_unit_circle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || (primed_r != PRIMED_W'(PRIMED_CLOCKS)))
    (32'(sin_first_r) * 32'(sin_first_r) + 32'(cos_first_r) * 32'(cos_first_r))
      inside {[RADIUS_MIN : RADIUS_MAX]})
  else $error("crb_duc_sincos: sine and cosine off the unit circle");
`endif

endmodule
