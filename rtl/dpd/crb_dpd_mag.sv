module crb_dpd_mag
  import crb_pkg::*;
  import crb_dpd_pkg::*;
(
    input  logic               i_clk,
    input  crb_iq_t            i_sample,
    input  crb_band_iq_t       i_band_a,
    input  crb_band_iq_t       i_band_b,
    output crb_dpd_index_set_t o_index
);

  localparam int ROOT_SHIFT = 14;
  localparam int DIGITS_PER_STAGE = 2;
  localparam int DIGIT_W = 2;
  localparam int ROOT_STAGES = LUT_ADDR_W / DIGITS_PER_STAGE;
  localparam int HIGH_W = JOINT_POWER_W - ROOT_SHIFT;
  localparam int BANDS = 2;
  localparam crb_band_real_t CLAMP_MAX = BAND_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam crb_band_real_t CLAMP_MIN = -CLAMP_MAX - BAND_W'(1);

  typedef logic [POWER_W-2:0] square_t;
  typedef logic [JOINT_POWER_W-1:0] power_t;

  typedef struct packed {
    square_t q;
    square_t i;
  } band_square_t;

  crb_iq_t                           band_clamp   [        BANDS];
  square_t                           square_i_r;
  square_t                           square_q_r;
  band_square_t                      band_square_r[        BANDS];
  power_t                            power        [INDEX_SOURCES];
  crb_csa_rows_t                     joint_rows;
  logic          [       HIGH_W-1:0] power_high   [INDEX_SOURCES];
  logic          [INDEX_SOURCES-1:0] over_r       [ROOT_STAGES+1];
  logic          [    ROOT_IN_W-1:0] operand_r    [ROOT_STAGES+1] [INDEX_SOURCES];
  crb_root_t                         root_r       [ROOT_STAGES+1] [INDEX_SOURCES];

  // one digit of the exact square root
  function automatic crb_root_t root_step(crb_root_t state, logic [DIGIT_W-1:0] bits);
    logic [ROOT_REM_W+1:0] remainder;
    logic [ROOT_REM_W+1:0] trial;
    logic fits;
    remainder = {state.rem, bits};
    trial = {2'b00, state.root, 2'b01};
    fits = remainder >= trial;
    root_step.root = {state.root[LUT_ADDR_W-2:0], fits};
    if (fits) begin
      root_step.rem = ROOT_REM_W'(remainder - trial);
    end else begin
      root_step.rem = ROOT_REM_W'(remainder);
    end
  endfunction

  function automatic crb_real_t clamp16(crb_band_real_t value);
    if (value > CLAMP_MAX) begin
      return crb_real_t'(CLAMP_MAX);
    end
    if (value < CLAMP_MIN) begin
      return crb_real_t'(CLAMP_MIN);
    end
    return crb_real_t'(value);
  endfunction

  // band parts are clamped to 16 bits to keep the squares 16 x 16, because a part beyond 16 bits
  // squares to at least 32767^2, whose index is already 255 on its own and in the joint index
  always_comb begin
    band_clamp[0].i = clamp16(i_band_a.i);
    band_clamp[0].q = clamp16(i_band_a.q);
    band_clamp[1].i = clamp16(i_band_b.i);
    band_clamp[1].q = clamp16(i_band_b.q);
  end

  // squares
  always_ff @(posedge i_clk) begin
    square_i_r <= (POWER_W - 1)'(i_sample.i * i_sample.i);
    square_q_r <= (POWER_W - 1)'(i_sample.q * i_sample.q);
    for (int k = 0; k < BANDS; k++) begin
      band_square_r[k].i <= (POWER_W - 1)'(band_clamp[k].i * band_clamp[k].i);
      band_square_r[k].q <= (POWER_W - 1)'(band_clamp[k].q * band_clamp[k].q);
    end
  end

  // powers of u, u_A and u_B
  assign power[DPD_INDEX_U] = power_t'(square_i_r) + power_t'(square_q_r);
  assign power[DPD_INDEX_A] = power_t'(band_square_r[0].i) + power_t'(band_square_r[0].q);
  assign power[DPD_INDEX_B] = power_t'(band_square_r[1].i) + power_t'(band_square_r[1].q);

  // joint power, the four band squares compressed to two rows ahead of one carry-propagate add
  always_comb begin
    joint_rows = csa_compress(
      crb_csa_row_t'(band_square_r[0].i),
      crb_csa_row_t'(band_square_r[0].q),
      crb_csa_row_t'(band_square_r[1].i)
    );
    joint_rows = csa_compress(joint_rows.sum, joint_rows.carry, crb_csa_row_t'(band_square_r[1].q));
  end

  assign power[DPD_INDEX_JOINT] = power_t'(joint_rows.sum) + power_t'(joint_rows.carry);

  // clamp and root operands
  for (genvar x = 0; x < INDEX_SOURCES; x++) begin : g_operand
    assign power_high[x] = HIGH_W'(power[x] >> ROOT_SHIFT);

    always_ff @(posedge i_clk) begin
      over_r[0][x] <= |power_high[x][HIGH_W-1:ROOT_IN_W];
      operand_r[0][x] <= power_high[x][ROOT_IN_W-1:0];
    end

    assign root_r[0][x] = '0;
  end

  // two root digits per stage
  for (genvar s = 0; s < ROOT_STAGES; s++) begin : g_root
    crb_root_t first [INDEX_SOURCES];
    crb_root_t second[INDEX_SOURCES];

    for (genvar x = 0; x < INDEX_SOURCES; x++) begin : g_source
      assign first[x]  = root_step(root_r[s][x], operand_r[s][x][ROOT_IN_W-1-:DIGIT_W]);
      assign second[x] = root_step(first[x], operand_r[s][x][ROOT_IN_W-1-DIGIT_W-:DIGIT_W]);
    end

    always_ff @(posedge i_clk) begin
      over_r[s+1] <= over_r[s];
      for (int x = 0; x < INDEX_SOURCES; x++) begin
        operand_r[s+1][x] <= operand_r[s][x] << (DIGITS_PER_STAGE * DIGIT_W);
        root_r[s+1][x] <= second[x];
      end
    end
  end

  for (genvar x = 0; x < INDEX_SOURCES; x++) begin : g_index
    assign o_index[x] = over_r[ROOT_STAGES][x] ? '1 : root_r[ROOT_STAGES][x].root;
  end

endmodule
