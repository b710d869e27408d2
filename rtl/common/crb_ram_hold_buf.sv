module crb_ram_hold_buf #(
    parameter int WIDTH = 1
) (
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

`ifdef CRB_ASAP7_MACROS
  // HB4xp67 is the slowest hold buffer of the library. A unit input at the 20 ps minimum input
  // delay needs more than 30 ps of it to meet the 50 ps hold time of the macros at BC.
  for (genvar b = 0; b < WIDTH; b++) begin : g_bit
    HB4xp67_ASAP7_75t_R u_cell (
        .A(i_data[b]),
        .Y(o_data[b])
    );
  end
`else
  assign o_data = i_data;
`endif

endmodule
