module crb_adapt_own
  import crb_pkg::*;
#(
    parameter int NUM_BRANCHES = 12
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_hold,
    input  logic         i_flush,
    input  logic         i_swap_req,
    input  logic         i_swap_done,
    input  logic         i_tap_load,
    input  crb_dpd_tap_t i_tap      [NUM_BRANCHES],
    output logic         o_own,
    output logic         o_held,
    output logic         o_withdraw,
    output crb_dpd_tap_t o_tap      [NUM_BRANCHES]
);

  localparam int OWN_STATE_W = 3;

  typedef enum logic [OWN_STATE_W-1:0] {
    OWN_NONE    = 3'b001,
    OWN_HELD    = 3'b010,
    OWN_RELEASE = 3'b100
  } crb_own_state_t;

  crb_own_state_t state_r;
  logic           outstanding_r;
  logic           withdraw_r;
  logic           withdraw_nxt;
  logic           letting_go;
  crb_dpd_tap_t   tap_r         [NUM_BRANCHES];

  assign letting_go   = (state_r == OWN_HELD) && !i_hold;

  // a request seen in the same clock is withdrawn too, a swap done in it has already happened
  assign withdraw_nxt = (outstanding_r || i_swap_req) && !i_swap_done && (letting_go || i_flush);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= OWN_NONE;
      outstanding_r <= 1'b0;
      withdraw_r    <= 1'b0;
    end else begin
      case (state_r)
        OWN_NONE: if (i_hold) state_r <= OWN_HELD;
        OWN_HELD: if (!i_hold) state_r <= OWN_RELEASE;
        OWN_RELEASE: state_r <= OWN_NONE;
        default: state_r <= OWN_NONE;
      endcase

      withdraw_r <= withdraw_nxt;
      if (withdraw_nxt || i_swap_done) begin
        outstanding_r <= 1'b0;
      end else if (i_swap_req) begin
        outstanding_r <= 1'b1;
      end
    end
  end

  // branch delays of the engine's table; the load request is a clock old, so a release that
  // began in between must not take it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        tap_r[b] <= '0;
      end
    end else if (i_tap_load && o_held) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        tap_r[b] <= i_tap[b];
      end
    end
  end

  assign o_own      = state_r != OWN_NONE;
  assign o_held     = (state_r == OWN_HELD) && i_hold;
  assign o_withdraw = withdraw_r;
  assign o_tap      = tap_r;

`ifndef SYNTHESIS
  crb_dpd_tap_t tap_past_r  [NUM_BRANCHES];
  logic         held_past_r;
  logic         rst_past_r;
  logic         tap_changed;

  always_ff @(posedge i_clk) begin
    tap_past_r  <= tap_r;
    held_past_r <= o_held;
    rst_past_r  <= i_rst_n;
  end

  always_comb begin
    tap_changed = 1'b0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      tap_changed |= tap_r[b] != tap_past_r[b];
    end
  end

  // verilog_format: off
  a_state_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(state_r))
  else $error("crb_adapt_own: state 0x%0h not one-hot", state_r);

  a_request_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_req |-> o_own)
  else $error("crb_adapt_own: swap request for a bank the engine does not own");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_req |-> $past(o_held))
  else $error("crb_adapt_own: swap request after the release began");

  a_withdraw_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) withdraw_r |-> $past(outstanding_r || i_swap_req))
  else $error("crb_adapt_own: withdrawal without a request");

  a_release_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(o_own) |-> !outstanding_r && !$past(i_swap_req))
  else $error("crb_adapt_own: ownership returned with a request outstanding");

  a_tap_load_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_past_r && tap_changed |-> held_past_r)
  else $error("crb_adapt_own: branch delays loaded for a chain not held");
  // verilog_format: on
`endif

endmodule
