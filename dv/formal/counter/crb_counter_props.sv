module crb_counter_props
  import crb_pkg::*;
#(
    parameter int COUNT_W = 32
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_clear,
    input crb_event_t i_inc
);

  logic       [COUNT_W-1:0] count;
  logic       [COUNT_W-1:0] full;
  logic       [  COUNT_W:0] expected_sum;

  // registered history of the previous clock
  logic                     past_valid;
  logic                     past_rst_n;
  logic                     past_clear;
  crb_event_t               past_inc;
  logic       [COUNT_W-1:0] past_count;

  // no history before the first clock, also in the simulation twin
  initial past_valid = 1'b0;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    past_rst_n <= i_rst_n;
    past_clear <= i_clear;
    past_inc   <= i_inc;
    past_count <= count;
  end

  crb_sat_counter #(
      .COUNT_W(COUNT_W)
  ) u_counter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_inc  (i_inc),
      .o_count(count)
  );

  assign full = '1;
  assign expected_sum = {1'b0, past_count} + (COUNT_W + 1)'(past_inc);

  // the units never report more than two events per clock
  always_comb begin
    assume (i_inc <= 2'd2);
  end

  // reset clears the counter
  a_reset :
  assert property (@(posedge i_clk) !past_valid || past_rst_n || (count == '0));

  // without a clear the count never goes down, so it never wraps
  a_never_wraps :
  assert property (@(posedge i_clk)
    !past_valid || !past_rst_n || past_clear || (count >= past_count));

  // a full counter stays full until a clear
  a_holds_full :
  assert property (@(posedge i_clk)
    !past_valid || !past_rst_n || past_clear || (past_count != full) || (count == full));

  // the increment is exact below full and saturates at full
  a_saturating_add :
  assert property (@(posedge i_clk)
    !past_valid || !past_rst_n || past_clear
    || (count == (expected_sum[COUNT_W] ? full : expected_sum[COUNT_W-1:0])));

  // a clear wins over the count and keeps the events of its own clock
  a_clear_wins :
  assert property (@(posedge i_clk)
    !past_valid || !past_rst_n || !past_clear || (count == COUNT_W'(past_inc)));

  // saturation and a clear of a full counter are reachable, so no property holds vacuously
  c_full :
  cover property (@(posedge i_clk) past_valid && past_rst_n && !past_clear && (past_count != full)
                                  && (count == full));

  c_clear_full :
  cover property (@(posedge i_clk)
    past_valid && past_rst_n && past_clear && (past_count == full) && (count == 2));

endmodule
