module crb_dpd_bank_props
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_dpd_pkg::*;
#(
    parameter int NUM_BRANCHES = 2
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    input crb_split_stream_t i_stream,
    input logic              i_bypass,
    input crb_dpd_tap_t      i_tap          [NUM_BRANCHES],
    input logic              i_swap_req,
    input logic              i_swap_withdraw,
    input crb_mem_req_t      i_mem_req,
    input logic              i_lut_own,
    input crb_lut_wr_t       i_lut_wr
);

  localparam int BANKS = 2;

  crb_stream_t                           stream;
  crb_dpd_tap_t                          tap_active        [NUM_BRANCHES];
  logic                                  swap_pending;
  logic                                  swap_done;
  logic                                  bank;
  crb_mem_rsp_t                          mem_rsp;
  crb_event_t                            sat;

  // registered history
  logic                                  past_valid;
  logic         [             1:0]       age_r;
  logic                                  past_rst_n;
  logic                                  past_rst_n_2;
  logic                                  past_bank;
  logic                                  past_done;
  logic                                  past_decide;
  logic                                  past_decide_2;
  logic                                  past_withdraw;
  logic                                  past_engine;
  logic         [             7:0]       past_engine_entry;
  logic         [NUM_BRANCHES-1:0][31:0] past_engine_data;
  logic         [NUM_BRANCHES-1:0]       past_bus_write;
  logic         [NUM_BRANCHES-1:0]       past_bus_read;
  logic         [             7:0]       past_bus_entry;
  logic         [            31:0]       past_bus_wdata;
  logic                                  past_any_write;
  crb_dpd_tap_t [NUM_BRANCHES-1:0]       past_tap;
  crb_dpd_tap_t [NUM_BRANCHES-1:0]       past_tap_active;

  // reference of the swap rules
  logic         [  DECIDE_STAGE:1]       sym_r;
  logic                                  decide;
  logic                                  accepted;
  logic                                  open_r;
  logic                                  grace_r;
  logic                                  flip;

  // bank ports of every branch
  logic                                  ram_en            [NUM_BRANCHES] [BANKS][LANES];
  logic                                  ram_we            [NUM_BRANCHES] [BANKS][LANES];
  logic         [             7:0]       access_addr       [NUM_BRANCHES];
  logic         [            31:0]       ram_wdata         [NUM_BRANCHES];
  logic                                  branch_bank       [NUM_BRANCHES];
  logic                                  read_bank         [NUM_BRANCHES];
  logic                                  any_write;

  crb_dpd_actuator #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_stream       (i_stream),
      .o_stream       (stream),
      .i_bypass       (i_bypass),
      .i_tap          (i_tap),
      .o_tap_active   (tap_active),
      .i_swap_req     (i_swap_req),
      .i_swap_withdraw(i_swap_withdraw),
      .o_swap_pending (swap_pending),
      .o_swap_done    (swap_done),
      .o_bank         (bank),
      .i_mem_req      (i_mem_req),
      .o_mem_rsp      (mem_rsp),
      .i_lut_own      (i_lut_own),
      .i_lut_wr       (i_lut_wr),
      .o_sat          (sat)
  );

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_probe
    for (genvar k = 0; k < BANKS; k++) begin : g_bank
      for (genvar c = 0; c < LANES; c++) begin : g_copy
        assign ram_en[b][k][c] = u_dut.g_branch[b].u_branch.ram_en[k][c];
        assign ram_we[b][k][c] = u_dut.g_branch[b].u_branch.ram_we[k][c];
      end
    end
    assign ram_wdata[b]   = u_dut.g_branch[b].u_branch.i_access.wdata;
    assign access_addr[b] = u_dut.g_branch[b].u_branch.i_access.addr;
    assign branch_bank[b] = u_dut.g_branch[b].u_branch.bank_r;
    assign read_bank[b]   = u_dut.g_branch[b].u_branch.read_bank_r[1];
  end

  always_comb begin
    any_write = 1'b0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      for (int k = 0; k < BANKS; k++) begin
        for (int c = 0; c < LANES; c++) begin
          if (ram_we[b][k][c]) any_write = 1'b1;
        end
      end
    end
  end

  // sym of every beat in flight, cleared by reset and flush like the beat itself
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sym_r <= '0;
    end else begin
      sym_r <= {sym_r[DECIDE_STAGE-1:1], i_stream.sym};
    end
  end

  assign decide   = swap_pending && sym_r[DECIDE_STAGE] && !i_flush && !i_swap_withdraw;
  assign accepted = i_swap_req && !swap_pending && !i_swap_withdraw;
  assign flip     = bank != past_bank;

  // a request is open from its acceptance to its done pulse or its withdrawal
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= 1'b0;
      grace_r <= 1'b0;
    end else begin
      open_r  <= (open_r && !swap_done && !i_swap_withdraw) || accepted;
      grace_r <= open_r && !swap_done && i_swap_withdraw;
    end
  end

  // no history before the first clock, also in the simulation twin
  initial past_valid = 1'b0;
  initial age_r = '0;

  always_ff @(posedge i_clk) begin
    past_valid <= 1'b1;
    if (age_r != '1) age_r <= age_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    past_rst_n        <= i_rst_n;
    past_rst_n_2      <= past_rst_n;
    past_bank         <= bank;
    past_done         <= swap_done;
    past_decide       <= decide;
    past_decide_2     <= past_decide;
    past_withdraw     <= i_swap_withdraw;
    past_engine       <= i_lut_wr.valid;
    past_engine_entry <= i_lut_wr.entry;
    past_bus_entry    <= i_mem_req.addr[7:0];
    past_bus_wdata    <= i_mem_req.wdata;
    past_any_write    <= any_write;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      past_engine_data[b] <= i_lut_wr.data[b];
      past_bus_write[b] <= i_rst_n && i_mem_req.valid && i_mem_req.write && !swap_pending
                         && !i_lut_own && (i_mem_req.addr[11:8] == 4'(b));
      past_bus_read[b] <= i_rst_n && i_mem_req.valid && !i_mem_req.write && !i_lut_own
                        && (i_mem_req.addr[11:8] == 4'(b));
      past_tap[b] <= i_tap[b];
      past_tap_active[b] <= tap_active[b];
    end
  end

  // the engine keeps its writes to owned, settled banks, and the run starts in reset
  m_engine_write :
  assume property (@(posedge i_clk) !i_lut_wr.valid || (i_lut_own && !swap_pending));

  m_start_in_reset :
  assume property (@(posedge i_clk) past_valid || !i_rst_n);

  // the bank flips exactly two clocks after a sym beat decides a pending swap
  a_flip_at_marker :
  assert property (@(posedge i_clk)
    !past_valid || !past_rst_n || !past_rst_n_2 || (flip == (past_decide_2 && !past_done)));

  // the done pulse and the flip share their clock
  a_done_with_flip :
  assert property (@(posedge i_clk) !past_valid || !past_rst_n || (swap_done == flip));

  // the pending flag follows the accepted requests, withdrawals and done pulses
  a_pending_reference :
  assert property (@(posedge i_clk)
    !past_valid || !past_rst_n || (swap_pending == (open_r && !swap_done)));

  // a done pulse closes exactly one accepted request
  a_done_once :
  assert property (@(posedge i_clk) !past_valid || !past_rst_n || !swap_done || open_r || grace_r);

  // a withdrawal leaves nothing pending unless its swap is already in the select stage
  a_withdraw_clears :
  assert property (@(posedge i_clk)
    !past_valid || !past_rst_n || !past_withdraw || swap_done || !swap_pending);

  // a bank written in one clock is still the shadow bank in the next
  a_no_write_before_flip :
  assert property (@(posedge i_clk) !past_valid || !past_rst_n || !past_any_write || !flip);

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch_check
    // one bank select for every branch and every table read
    a_one_bank :
    assert property (@(posedge i_clk) !past_valid || !past_rst_n || (branch_bank[b] == bank));

    a_one_read_bank :
    assert property (@(posedge i_clk) (age_r != '1) || (read_bank[b] == read_bank[0]));

    // delays change only with the bank, to the shadow delays of the clock before
    a_tap_with_bank :
    assert property (@(posedge i_clk)
      !past_valid || !past_rst_n
      || (tap_active[b] == (flip ? past_tap[b] : past_tap_active[b])));

    // an accepted bus write lands in both copies of the shadow bank
    a_bus_write_lands :
    assert property (@(posedge i_clk)
      !past_valid || !past_rst_n || !past_bus_write[b] || past_engine
      || (ram_we[b][!bank][0] && ram_we[b][!bank][1]
          && (access_addr[b] == past_bus_entry) && (ram_wdata[b] == past_bus_wdata)));

    // an engine write lands in both copies of the shadow bank of every branch
    a_engine_write_lands :
    assert property (@(posedge i_clk)
      !past_valid || !past_rst_n || !past_engine
      || (ram_we[b][!bank][0] && ram_we[b][!bank][1]
          && (access_addr[b] == past_engine_entry)
          && (ram_wdata[b] == past_engine_data[b])));

    for (genvar k = 0; k < BANKS; k++) begin : g_bank_check
      for (genvar c = 0; c < LANES; c++) begin : g_copy_check
        // the active bank is never written
        a_no_active_write :
        assert property (@(posedge i_clk)
          !past_valid || !past_rst_n || !ram_we[b][k][c] || (bank != 1'(k)));

        // a shadow write comes from the engine or from a bus write accepted with the bank
        // neither pending nor owned
        a_write_source :
        assert property (@(posedge i_clk)
          !past_valid || !past_rst_n || !ram_we[b][k][c] || past_engine || past_bus_write[b]);

        // the shadow bank is read only for the bus
        a_shadow_read_source :
        assert property (@(posedge i_clk)
          !past_valid || !past_rst_n || !ram_en[b][k][c] || (bank == 1'(k)) || past_engine
          || past_bus_write[b] || past_bus_read[b]);
      end
    end
  end

  // the swap, the withdrawal exception and both writers are reachable
  c_flip :
  cover property (@(posedge i_clk) past_valid && past_rst_n && flip);

  c_write_after_done :
  cover property (@(posedge i_clk)
    past_valid && past_rst_n && past_done && past_bus_write[NUM_BRANCHES-1] && any_write);

  c_withdraw_late :
  cover property (@(posedge i_clk) past_valid && past_rst_n && past_withdraw && swap_done);

  c_engine_write :
  cover property (@(posedge i_clk) past_valid && past_rst_n && past_engine && swap_pending);

  // verilog_format: off
`ifndef FORMAL
  // concurrent twins of the properties above
  s_flip_at_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide ##1 !swap_done |=> flip);

  s_flip_after_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_rst_n && past_rst_n_2 && flip |-> past_decide_2 && !past_done);

  s_done_with_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_rst_n |-> swap_done == flip);

  s_request_pends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accepted |=> swap_pending);

  s_pending_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    swap_pending && !i_swap_withdraw ##1 !swap_pending |-> swap_done);

  s_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_done |=> !swap_done);

  s_withdraw_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_withdraw |=> swap_done || !swap_pending);

  s_no_write_before_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_write |=> !flip);

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch_twin
    crb_dpd_tap_t active_tap;

    assign active_tap  = tap_active[b];

    s_one_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      past_rst_n |-> (branch_bank[b] == bank) && (read_bank[b] == read_bank[0]));

    s_tap_with_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      past_rst_n && !flip |-> active_tap == past_tap_active[b]);

    s_tap_loaded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      past_rst_n && flip |-> active_tap == past_tap[b]);

    s_bus_write_lands :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_req.valid && i_mem_req.write && !swap_pending && !i_lut_own
        && (i_mem_req.addr[11:8] == 4'(b))
      |=> ram_we[b][!bank][0] && ram_we[b][!bank][1] && (ram_wdata[b] == past_bus_wdata));

    s_engine_write_lands :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lut_wr.valid |=> ram_we[b][!bank][0] && ram_we[b][!bank][1]
        && (ram_wdata[b] == past_engine_data[b]));

    for (genvar k = 0; k < BANKS; k++) begin : g_bank_twin
      for (genvar c = 0; c < LANES; c++) begin : g_copy_twin
        s_no_active_write :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we[b][k][c] |-> bank != 1'(k));

        s_write_source :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          past_rst_n && ram_we[b][k][c] |-> past_engine || past_bus_write[b]);
      end
    end
  end
`endif
  // verilog_format: on

endmodule
