module crb_sat_counter
  import crb_pkg::*;
#(
    parameter int COUNT_W = 32
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  crb_event_t               i_inc,
    output logic       [COUNT_W-1:0] o_count
);

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] base;
  logic [  COUNT_W:0] sum;

  // a clear keeps the events of its own clock
  always_comb begin
    base = i_clear ? '0 : count_r;
    sum = {1'b0, base} + (COUNT_W + 1)'(i_inc);
    count_nxt = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  a_event_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inc <= 2'd2)
  else $error("crb_sat_counter: event count %0d above 2", i_inc);

  a_never_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> count_r >= $past(count_r))
  else $error("crb_sat_counter: counter wrapped");

  a_holds_at_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '1) && !i_clear |=> count_r == '1)
  else $error("crb_sat_counter: left saturation without a clear");
`endif

endmodule
