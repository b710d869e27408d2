module crb_gls_protect_stim
  import crb_pkg::*;
  import crb_ctrl_pkg::*;
#(
    parameter int CLOCKS     = 1000,
    parameter int NUM_CHAINS = 4
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    output logic         i_chain_flush[NUM_CHAINS],
    output crb_stream_t  i_dpd_in     [NUM_CHAINS],
    output crb_stream_t  i_dpd_out    [NUM_CHAINS],
    output crb_reg_cmd_t i_reg_cmd,
    input  crb_reg_rsp_t o_reg_rsp
);

  logic       waiting_r;
  logic [3:0] level_r   [NUM_CHAINS];

  function automatic crb_real_t scaled(input logic [3:0] level);
    return crb_real_t'($signed(16'($urandom)) >>> level);
  endfunction

  // streams at a level that moves now and then
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if ($urandom_range(299) == 0) begin
        level_r[c] <= 4'($urandom_range(6));
      end
      i_chain_flush[c] <= $urandom_range(2999) == 0;
      i_dpd_in[c] <= $bits(crb_stream_t)'({$urandom, $urandom, $urandom});
      i_dpd_out[c] <= $bits(crb_stream_t)'({$urandom, $urandom, $urandom});
      for (int lane = 0; lane < LANES; lane++) begin
        i_dpd_in[c].sample[lane].i  <= scaled(level_r[c] + 4'd1);
        i_dpd_in[c].sample[lane].q  <= scaled(level_r[c] + 4'd1);
        i_dpd_out[c].sample[lane].i <= scaled(level_r[c]);
        i_dpd_out[c].sample[lane].q <= scaled(level_r[c]);
      end
      if (!i_rst_n) begin
        level_r[c] <= '0;
      end
    end
  end

  // one command at a time, settings in ranges where both checks trip now and then
  always_ff @(posedge i_clk) begin
    logic [2:0] field;
    i_reg_cmd.valid <= 1'b0;
    if (o_reg_rsp.valid) begin
      waiting_r <= 1'b0;
    end
    if (!waiting_r && !i_reg_cmd.valid && $urandom_range(3) == 0) begin
      field = 3'($urandom_range(1, 7));
      i_reg_cmd.valid <= 1'b1;
      i_reg_cmd.write <= $urandom_range(2) != 0;
      i_reg_cmd.strb  <= $urandom_range(7) == 0 ? 4'($urandom) : 4'hF;
      i_reg_cmd.wdata <= $urandom;
      case ($urandom_range(
          15
      ))
        0, 1: i_reg_cmd.offset <= 12'h000;
        2: i_reg_cmd.offset <= 12'h004;
        3: i_reg_cmd.offset <= 12'($urandom) & 12'hFFC;
        4: begin
          i_reg_cmd.offset <= 12'h040 + 12'(32 * $urandom_range(4));
          i_reg_cmd.wdata <= 32'(($urandom_range(
              7
          ) == 0 ? $urandom_range(
              15
          ) : $urandom_range(
              6, 8
          )) << 8) | 32'($urandom_range(
              3
          ));
        end
        default: begin
          i_reg_cmd.offset <= 12'h040 + 12'(32 * $urandom_range(4)) + 12'(4 * field);
          case (field)
            1: i_reg_cmd.wdata <= 32'($urandom_range(32'h0010_0000, 32'h1000_0000));
            2: i_reg_cmd.wdata <= 32'($urandom_range(32'h1000, 32'h8000));
            3: i_reg_cmd.wdata <= 32'($urandom) >> $urandom_range(8, 31);
            default: ;
          endcase
        end
      endcase
      waiting_r <= 1'b1;
    end
    if (!i_rst_n) begin
      i_reg_cmd <= '0;
      waiting_r <= 1'b0;
    end
  end

endmodule
