module crb_ram_1rw_array #(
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

  logic [WIDTH-1:0] mem[WORDS];
  logic [WIDTH-1:0] rdata_r;

  // like the macro, every enabled clock returns the word before the write
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      rdata_r <= mem[i_addr];
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
