module crb_ram_1rw #(
    parameter int WORDS  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef CRB_ASAP7_MACROS
  if (WORDS == 256 && WIDTH == 32) begin : g_macro
    logic              en_held;
    logic              we_held;
    logic [ADDR_W-1:0] addr_held;
    logic [ WIDTH-1:0] wdata_held;

    // Every input pin but the clock gets a hold buffer, because the macro's hold time is longer
    // than the clock-to-output delay of a flip-flop at the fast corner.
    crb_ram_hold_buf #(
        .WIDTH(2 + ADDR_W + WIDTH)
    ) u_hold (
        .i_data({i_en, i_we, i_addr, i_wdata}),
        .o_data({en_held, we_held, addr_held, wdata_held})
    );

    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (en_held),
        .we_in  (we_held),
        .addr_in(addr_held),
        .wd_in  (wdata_held),
        .rd_out (o_rdata)
    );
  end else if (WORDS * WIDTH <= 4096) begin : g_flops
    crb_ram_1rw_array #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_array (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end else begin : g_grid
    crb_ram_1rw_grid #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_grid (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end
`else
  crb_ram_1rw_array #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_array (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );
`endif

`ifndef SYNTHESIS
  // the user's enables take their reset values at the first edge, so checks start after it
  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) checking_r <= 1'b1;

  a_addr_range :
  assert property (@(posedge i_clk) checking_r && i_en |-> (32'(i_addr) < WORDS))
  else $error("crb_ram_1rw: address %0d out of range", i_addr);
`endif

endmodule
