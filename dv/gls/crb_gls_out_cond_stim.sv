module crb_gls_out_cond_stim
  import crb_pkg::*;
#(
    parameter int CLOCKS = 1000
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        i_flush,
    output crb_stream_t i_stream,
    output crb_oc_cfg_t i_cfg,
    output logic        i_trip
);

  logic dl_r;
  logic loud_r;

  // downlink bursts, full scale or quiet samples
  always_ff @(posedge i_clk) begin
    if ($urandom_range(199) == 0) begin
      dl_r <= !dl_r;
    end
    if ($urandom_range(99) == 0) begin
      loud_r <= !loud_r;
    end
    i_stream <= $bits(crb_stream_t)'({$urandom, $urandom, $urandom});
    if (!loud_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        i_stream.sample[lane].i <= crb_real_t'($signed(12'($urandom)));
        i_stream.sample[lane].q <= crb_real_t'($signed(12'($urandom)));
      end
    end
    i_stream.valid <= $urandom_range(15) != 0;
    i_stream.dl    <= dl_r;
    i_stream.sym   <= $urandom_range(63) == 0;
    i_stream.flip  <= $urandom_range(255) == 0;
    i_flush        <= $urandom_range(1499) == 0;
    i_trip         <= $urandom_range(299) == 0 ? !i_trip : i_trip;
    if (!i_rst_n) begin
      dl_r   <= 1'b0;
      loud_r <= 1'b0;
      i_trip <= 1'b0;
    end
  end

  // configuration changes at any clock, short ramps mostly
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || $urandom_range(499) == 0) begin
      i_cfg <= $bits(crb_oc_cfg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom});
      if ($urandom_range(3) != 0) begin
        i_cfg.ramp_log2 <= OC_RAMP_LOG2_W'($urandom_range(5));
      end
    end
  end

endmodule
