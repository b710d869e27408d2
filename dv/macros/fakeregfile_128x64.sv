module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int WORDS = 128;
  localparam int BITS = 64;

  logic [BITS-1:0] mem       [WORDS];
  logic            write_hit;

`ifdef CRB_MACRO_X
  // four-state runs from X: the words start at X, every undefined read gives X, and a write
  // whose enable or address is unknown spoils the masked bits of every word it could reach
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | ({BITS{1'bx}} & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int w = 0; w < WORDS; w++) mem[w] <= (mem[w] & ~wmask_in) | ({BITS{1'bx}} & wmask_in);
    end
  end

  assign write_hit = wen_in && (waddr_in == raddr_in);

  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && write_hit === 1'b0) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end
`else
  function automatic logic [BITS-1:0] undefined_word();
    return {$urandom, $urandom};
  endfunction

  // bit-masked write port
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // fakeregfile_128x64.lib and .lef give separate rclk and wclk with no order between a read
  // and a write of one word, and nothing on rdata_out after a clock with ren_in low, so both
  // reads return random bits. They give wmask_in no polarity. A set bit writes, as the wrapper's
  // i_wmask does. The platform's behavioural Verilog of this macro has the pins of a one-port
  // RAM and is not used.
  assign write_hit = wen_in && (waddr_in == raddr_in);

  always_ff @(posedge rclk) begin
    if (ren_in && !write_hit) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= undefined_word();
    end
  end
`endif

endmodule
