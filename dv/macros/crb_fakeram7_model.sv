module crb_fakeram7_model #(
    parameter int WORDS  = 256,
    parameter int BITS   = 32,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  localparam int CHUNKS = (BITS + 31) / 32;

  logic [BITS-1:0] mem[WORDS];

`ifdef CRB_MACRO_X
  // four-state runs from X: the words start at X, every undefined read gives X, and an
  // access whose enable or address is unknown spoils every word it could have written
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (!$isunknown(addr_in)) begin
        mem[addr_in] <= ce_in === 1'b1 && we_in === 1'b1 ? wd_in : 'x;
      end else begin
        for (int w = 0; w < WORDS; w++) mem[w] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in === 1'b1) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end
`else
  // two-state simulation has no X, so an undefined read returns fresh random bits
  function automatic logic [BITS-1:0] undefined_word();
    logic [CHUNKS*32-1:0] bits;
    for (int c = 0; c < CHUNKS; c++) begin
      bits[c*32+:32] = $urandom;
    end
    return bits[BITS-1:0];
  endfunction

  // The Liberty views (fakeram7_256x32.lib and its siblings) time rd_out from the rising clock
  // with memory_read on addr_in. They say nothing of rd_out after a write or after a clock with
  // ce_in low, so both return random bits. The write takes the whole word because memory_write
  // on wd_in has no mask pin. The platform's behavioural Verilog ORs wd_in into the old word,
  // which no view supports, so it is not followed.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= undefined_word();
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= undefined_word();
    end
  end
`endif

endmodule
