module crb_dpd_mag
  import crb_pkg::*;
  import crb_dpd_pkg::*;
(
    input  logic           i_clk,
    input  crb_iq_t        i_sample,
    output crb_lut_index_t o_index
);

  localparam int ROOT_SHIFT = 14;
  localparam int DIGITS_PER_STAGE = 2;
  localparam int DIGIT_W = 2;
  localparam int ROOT_STAGES = LUT_ADDR_W / DIGITS_PER_STAGE;

  logic      [           POWER_W-2:0] square_i_r;
  logic      [           POWER_W-2:0] square_q_r;
  logic      [POWER_W-ROOT_SHIFT-1:0] power_high;
  logic                               over_r     [ROOT_STAGES+1];
  logic      [         ROOT_IN_W-1:0] operand_r  [ROOT_STAGES+1];
  crb_root_t                          root_r     [ROOT_STAGES+1];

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

  // squares
  always_ff @(posedge i_clk) begin
    square_i_r <= (POWER_W - 1)'(i_sample.i * i_sample.i);
    square_q_r <= (POWER_W - 1)'(i_sample.q * i_sample.q);
  end

  // power, clamp and root operand
  assign power_high = (POWER_W - ROOT_SHIFT)'((POWER_W'(square_i_r) + POWER_W'(square_q_r)) >> ROOT_SHIFT);

  always_ff @(posedge i_clk) begin
    over_r[0] <= |power_high[POWER_W-ROOT_SHIFT-1:ROOT_IN_W];
    operand_r[0] <= power_high[ROOT_IN_W-1:0];
  end

  assign root_r[0] = '0;

  // two root digits per stage
  for (genvar s = 0; s < ROOT_STAGES; s++) begin : g_root
    crb_root_t first;
    crb_root_t second;

    assign first  = root_step(root_r[s], operand_r[s][ROOT_IN_W-1-:DIGIT_W]);
    assign second = root_step(first, operand_r[s][ROOT_IN_W-1-DIGIT_W-:DIGIT_W]);

    always_ff @(posedge i_clk) begin
      over_r[s+1] <= over_r[s];
      operand_r[s+1] <= operand_r[s] << (DIGITS_PER_STAGE * DIGIT_W);
      root_r[s+1] <= second;
    end
  end

  assign o_index = over_r[ROOT_STAGES] ? '1 : root_r[ROOT_STAGES].root;

endmodule
