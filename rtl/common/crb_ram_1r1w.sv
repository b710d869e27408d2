module crb_ram_1r1w #(
    parameter int WORDS  = 128,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask
);

`ifdef CRB_ASAP7_MACROS
  if (WORDS == 128 && WIDTH == 64) begin : g_macro
    logic              re_held;
    logic [ADDR_W-1:0] raddr_held;
    logic              we_held;
    logic [ADDR_W-1:0] waddr_held;
    logic [ WIDTH-1:0] wdata_held;
    logic [ WIDTH-1:0] wmask_held;

    // Every input pin but the clocks gets a hold buffer, because the macro's hold time is longer
    // than the clock-to-output delay of a flip-flop at the fast corner.
    crb_ram_hold_buf #(
        .WIDTH(2 + 2 * ADDR_W + 2 * WIDTH)
    ) u_hold (
        .i_data({i_re, i_raddr, i_we, i_waddr, i_wdata, i_wmask}),
        .o_data({re_held, raddr_held, we_held, waddr_held, wdata_held, wmask_held})
    );

    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .ren_in   (re_held),
        .raddr_in (raddr_held),
        .rdata_out(o_rdata),
        .wclk     (i_clk),
        .wen_in   (we_held),
        .waddr_in (waddr_held),
        .wdata_in (wdata_held),
        .wmask_in (wmask_held)
    );
  end else if (WORDS * WIDTH <= 4096) begin : g_flops
    crb_ram_1r1w_array #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_array (
        .i_clk  (i_clk),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_wmask(i_wmask)
    );
  end else begin : g_grid
    crb_ram_1r1w_grid #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_grid (
        .i_clk  (i_clk),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_wmask(i_wmask)
    );
  end
`else
  crb_ram_1r1w_array #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_array (
      .i_clk  (i_clk),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(o_rdata),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata),
      .i_wmask(i_wmask)
  );
`endif

`ifndef SYNTHESIS
  // the user's enables take their reset values at the first edge, so checks start after it
  logic checking_r = 1'b0;

  always_ff @(posedge i_clk) checking_r <= 1'b1;

  // the macro leaves a read of the word being written undefined
  a_no_read_write_collision :
  assert property (@(posedge i_clk) !(checking_r && i_re && i_we && (i_raddr == i_waddr)))
  else $error("crb_ram_1r1w: read and write of address %0d in one clock", i_raddr);

  a_read_range :
  assert property (@(posedge i_clk) checking_r && i_re |-> (32'(i_raddr) < WORDS))
  else $error("crb_ram_1r1w: read address %0d out of range", i_raddr);

  a_write_range :
  assert property (@(posedge i_clk) checking_r && i_we |-> (32'(i_waddr) < WORDS))
  else $error("crb_ram_1r1w: write address %0d out of range", i_waddr);
`endif

endmodule
