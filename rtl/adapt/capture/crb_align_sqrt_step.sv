module crb_align_sqrt_step #(
    parameter int ROOT_W = 18,
    parameter int ROOTS  = 1,
    parameter int STEP_W = $clog2(ROOT_W)
) (
    input  logic [STEP_W-1:0]               i_step,
    input  logic [ ROOTS-1:0][2*ROOT_W-1:0] i_radicand,
    input  logic [ ROOTS-1:0][  ROOT_W-1:0] i_root,
    input  logic [ ROOTS-1:0][    ROOT_W:0] i_remainder,
    output logic [ ROOTS-1:0][  ROOT_W-1:0] o_root,
    output logic [ ROOTS-1:0][  ROOT_W+2:0] o_remainder
);

  logic                         first;
  logic [ROOTS-1:0][ROOT_W+2:0] remainder;
  logic [ROOTS-1:0][ROOT_W+2:0] trial;
  logic [ROOTS-1:0]             fits;

  assign first = i_step == '0;

  // one root bit per clock from the top radicand pair down, step 0 starts afresh
  for (genvar k = 0; k < ROOTS; k++) begin : g_roots
    assign remainder[k] = {
      (first ? '0 : i_remainder[k]), 2'(i_radicand[k] >> {STEP_W'(ROOT_W - 1) - i_step, 1'b0})
    };
    assign trial[k] = {1'b0, (first ? '0 : i_root[k]), 2'b01};
    assign fits[k] = remainder[k] >= trial[k];

    assign o_remainder[k] = fits[k] ? remainder[k] - trial[k] : remainder[k];
    assign o_root[k] = {(first ? '0 : i_root[k][ROOT_W-2:0]), fits[k]};
  end

endmodule
