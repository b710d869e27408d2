module crb_gls_dac_port_stim
  import crb_pkg::*;
#(
    parameter int CLOCKS = 1000
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output crb_stream_t i_stream,
    output logic        i_tready
);

  logic stall_r;

  // stalls come in bursts
  always_ff @(posedge i_clk) begin
    i_stream <= $bits(crb_stream_t)'({$urandom, $urandom, $urandom});
    i_stream.valid <= $urandom_range(7) != 0;
    if ($urandom_range(31) == 0) begin
      stall_r <= !stall_r;
    end
    if (!i_rst_n) begin
      stall_r <= 1'b0;
    end
    i_tready <= !stall_r || $urandom_range(3) == 0;
  end

endmodule
