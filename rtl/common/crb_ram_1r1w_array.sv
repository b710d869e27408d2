module crb_ram_1r1w_array #(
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

  logic [WIDTH-1:0] mem[WORDS];
  logic [WIDTH-1:0] rdata_r;

  // bit-masked write port
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= (mem[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
    end
  end

  // read port
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= mem[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

endmodule
