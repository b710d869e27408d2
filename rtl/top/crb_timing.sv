module crb_timing
  import crb_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_symbol_strobe,
    input  logic i_tdd_dl_en,
    output logic o_slot_start,
    output logic o_slot_sym,
    output logic o_slot_dl,
    output logic o_started,
    output logic o_strobe_err
);

  localparam int POS_W = $clog2(SLOT_CLOCKS);
  localparam logic [POS_W-1:0] POS_LAST = POS_W'(SLOT_CLOCKS - 1);
  localparam logic [POS_W-1:0] POS_ONE = POS_W'(1);

  logic             strobe_r;
  logic             dl_in_r;
  logic             started_r;
  logic [POS_W-1:0] pos_r;
  logic [POS_W-1:0] pos_nxt;
  logic             pending_r;
  logic             slot_next;
  logic             slot_start_r;
  logic             slot_sym_r;
  logic             slot_dl_r;
  logic             strobe_err_r;

  // input registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strobe_r <= 1'b0;
      dl_in_r  <= 1'b0;
    end else begin
      strobe_r <= i_symbol_strobe;
      dl_in_r  <= i_tdd_dl_en;
    end
  end

  // slot position of the next clock
  always_comb begin
    pos_nxt = '0;
    if (started_r && (pos_r != POS_LAST)) begin
      pos_nxt = pos_r + POS_ONE;
    end
    slot_next = started_r ? (pos_nxt == '0) : strobe_r;
  end

  // schedule and strobe alignment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r    <= 1'b0;
      pos_r        <= '0;
      pending_r    <= 1'b0;
      slot_start_r <= 1'b0;
      slot_sym_r   <= 1'b0;
      slot_dl_r    <= 1'b0;
      strobe_err_r <= 1'b0;
    end else begin
      started_r    <= started_r || strobe_r;
      pos_r        <= pos_nxt;
      pending_r    <= started_r && !slot_next && (strobe_r || pending_r);
      slot_start_r <= slot_next;
      slot_sym_r   <= slot_next && (strobe_r || pending_r);
      strobe_err_r <= started_r && strobe_r && !slot_next;
      if (slot_next) begin
        slot_dl_r <= dl_in_r;
      end
    end
  end

  assign o_slot_start = slot_start_r;
  assign o_slot_sym   = slot_sym_r;
  assign o_slot_dl    = slot_dl_r;
  assign o_started    = started_r;
  assign o_strobe_err = strobe_err_r;

`ifndef SYNTHESIS
  a_slot_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_start |=> !o_slot_start ##1 !o_slot_start ##1 o_slot_start)
  else $error("crb_timing: slot period is not %0d clocks", SLOT_CLOCKS);

  a_sym_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_sym |-> o_slot_start)
  else $error("crb_timing: sym outside a slot clock");

  a_started_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_started |=> o_started)
  else $error("crb_timing: started fell without reset");

  a_slot_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_start |-> o_started)
  else $error("crb_timing: slot before start");

  a_dl_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_slot_start && $past(
      i_rst_n
  ) |-> $stable(
      o_slot_dl
  ))
  else $error("crb_timing: dl changed outside a slot clock");

  a_pending_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> ##[0:2] o_slot_sym)
  else $error("crb_timing: pending strobe not served");
`endif

endmodule
