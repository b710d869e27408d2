module crb_gls_timing_stim
  import crb_pkg::*;
#(
    parameter int CLOCKS = 1000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic i_symbol_strobe,
    output logic i_tdd_dl_en
);

  int unsigned phase_r;
  int unsigned gap_r;

  // strobes on the slot grid, with a rare one off the grid
  always_ff @(posedge i_clk) begin
    i_symbol_strobe <= 1'b0;
    phase_r <= (phase_r + 1) % SLOT_CLOCKS;
    if (gap_r != 0) begin
      gap_r <= gap_r - 1;
    end else if (phase_r == 0 || $urandom_range(99) == 0) begin
      i_symbol_strobe <= 1'b1;
      gap_r <= $urandom_range(3) * SLOT_CLOCKS + $urandom_range(SLOT_CLOCKS - 1);
    end
    if ($urandom_range(15) == 0) begin
      i_tdd_dl_en <= $urandom_range(1) == 1;
    end
    if (!i_rst_n) begin
      phase_r <= $urandom_range(SLOT_CLOCKS - 1);
      gap_r   <= 0;
    end
  end

endmodule
