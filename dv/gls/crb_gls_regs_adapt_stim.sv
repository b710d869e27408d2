module crb_gls_regs_adapt_stim
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_ctrl_pkg::*;
  import crb_seq_pkg::*;
#(
    parameter int CLOCKS     = 1000,
    parameter int NUM_CHAINS = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    output crb_reg_cmd_t                         i_cmd,
    input  crb_reg_rsp_t                         o_rsp,
    output crb_seq_state_t                       i_state,
    output logic           [    CHAIN_IDX_W-1:0] i_chain,
    output logic                                 i_buffers,
    output logic                                 i_own      [NUM_CHAINS],
    output crb_seq_event_t                       i_event,
    output crb_cap_meas_t                        i_meas,
    output crb_align_res_t                       i_align,
    output crb_ill_t                             i_ill,
    output logic           [LUT_SAT_COUNT_W-1:0] i_sat_count
);

  logic waiting_r;

  // sequencer status, idle half of the time
  always_ff @(posedge i_clk) begin
    if ($urandom_range(7) == 0) begin
      i_state   <= $urandom_range(1) == 0 ? SEQ_IDLE : crb_seq_state_t'($urandom_range(13));
      i_chain   <= CHAIN_IDX_W'($urandom);
      i_buffers <= 1'($urandom);
      for (int c = 0; c < NUM_CHAINS; c++) i_own[c] <= 1'($urandom);
    end
    i_meas           <= $bits(crb_cap_meas_t)'({$urandom, $urandom, $urandom, $urandom, $urandom});
    i_align          <= $bits(crb_align_res_t)'({$urandom, $urandom, $urandom, $urandom, $urandom});
    i_ill            <= $bits(crb_ill_t)'($urandom);
    i_sat_count      <= LUT_SAT_COUNT_W'($urandom);
    i_event          <= $bits(crb_seq_event_t)'({$urandom, $urandom});
    i_event.finish   <= 1'b0;
    i_event.swapped  <= 1'b0;
    i_event.rejected <= 1'b0;
    i_event.captured <= 1'b0;
    if ($urandom_range(9) == 0) begin
      i_event.finish <= 1'b1;
      case ($urandom_range(
          2
      ))
        0: i_event.swapped <= 1'b1;
        1: i_event.rejected <= 1'b1;
        default: i_event.captured <= 1'b1;
      endcase
    end
    i_event.reason <= REASON_W'($urandom_range(NUM_REASONS - 1));
    if (!i_rst_n) begin
      i_state <= SEQ_IDLE;
    end
  end

  // one command at a time over the block
  always_ff @(posedge i_clk) begin
    i_cmd.valid <= 1'b0;
    if (o_rsp.valid) begin
      waiting_r <= 1'b0;
    end
    if (!waiting_r && !i_cmd.valid && $urandom_range(2) == 0) begin
      i_cmd.valid <= 1'b1;
      i_cmd.write <= $urandom_range(1) == 0;
      i_cmd.strb  <= $urandom_range(3) == 0 ? 4'($urandom) : 4'hF;
      i_cmd.wdata <= $urandom_range(1) == 0 ? $urandom : 32'($urandom) >> $urandom_range(31);
      case ($urandom_range(
          7
      ))
        0: i_cmd.offset <= 12'($urandom) & 12'hFFC;
        1: i_cmd.offset <= 12'h080 + 12'(4 * $urandom_range(15));
        2: i_cmd.offset <= 12'h100 + 12'(4 * $urandom_range(63));
        3: i_cmd.offset <= 12'h008;
        default: i_cmd.offset <= 12'(4 * $urandom_range(31));
      endcase
      waiting_r <= 1'b1;
    end
    if (!i_rst_n) begin
      i_cmd     <= '0;
      waiting_r <= 1'b0;
    end
  end

endmodule
