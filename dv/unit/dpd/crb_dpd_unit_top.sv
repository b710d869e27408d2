module crb_dpd_unit_top
  import crb_pkg::*;
  import crb_adapt_pkg::*;
#(
    parameter int NUM_BRANCHES = 12
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_flush,
    input  logic [        $bits(crb_split_stream_t)-1:0] i_stream,
    output logic [              $bits(crb_stream_t)-1:0] o_stream,
    input  logic                                         i_bypass,
    input  logic [NUM_BRANCHES*$bits(crb_dpd_tap_t)-1:0] i_tap,
    output logic [NUM_BRANCHES*$bits(crb_dpd_tap_t)-1:0] o_tap_active,
    input  logic                                         i_swap_req,
    input  logic                                         i_swap_withdraw,
    output logic                                         o_swap_pending,
    output logic                                         o_swap_done,
    output logic                                         o_bank,
    input  logic [             $bits(crb_mem_req_t)-1:0] i_mem_req,
    output logic [             $bits(crb_mem_rsp_t)-1:0] o_mem_rsp,
    input  logic                                         i_lut_own,
    input  logic [              $bits(crb_lut_wr_t)-1:0] i_lut_wr,
    output logic [                                  1:0] o_sat
);

  localparam int TAP_BITS = $bits(crb_dpd_tap_t);

  crb_dpd_tap_t tap        [NUM_BRANCHES];
  crb_dpd_tap_t tap_active [NUM_BRANCHES];
  crb_stream_t  stream_out;
  crb_mem_rsp_t mem_rsp;
  crb_event_t   sat;

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_tap
    assign tap[b] = i_tap[b*TAP_BITS+:TAP_BITS];
    assign o_tap_active[b*TAP_BITS+:TAP_BITS] = tap_active[b];
  end

  crb_dpd_actuator #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_stream       (crb_split_stream_t'(i_stream)),
      .o_stream       (stream_out),
      .i_bypass       (i_bypass),
      .i_tap          (tap),
      .o_tap_active   (tap_active),
      .i_swap_req     (i_swap_req),
      .i_swap_withdraw(i_swap_withdraw),
      .o_swap_pending (o_swap_pending),
      .o_swap_done    (o_swap_done),
      .o_bank         (o_bank),
      .i_mem_req      (crb_mem_req_t'(i_mem_req)),
      .o_mem_rsp      (mem_rsp),
      .i_lut_own      (i_lut_own),
      .i_lut_wr       (crb_lut_wr_t'(i_lut_wr)),
      .o_sat          (sat)
  );

  assign o_stream  = stream_out;
  assign o_mem_rsp = mem_rsp;
  assign o_sat     = sat;

endmodule
