module crb_dpd_actuator
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_dpd_pkg::*;
#(
    parameter int NUM_BRANCHES = 12
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input  crb_split_stream_t i_stream,
    output crb_stream_t       o_stream,
    input  logic              i_bypass,

    // branch delays and sources
    input  crb_dpd_tap_t i_tap       [NUM_BRANCHES],
    output crb_dpd_tap_t o_tap_active[NUM_BRANCHES],

    // bank swap
    input  logic i_swap_req,
    input  logic i_swap_withdraw,
    output logic o_swap_pending,
    output logic o_swap_done,
    output logic o_bank,

    // shadow bank access
    input  crb_mem_req_t i_mem_req,
    output crb_mem_rsp_t o_mem_rsp,
    input  logic         i_lut_own,
    input  crb_lut_wr_t  i_lut_wr,

    output crb_event_t o_sat
);

  localparam int LATENCY = DPD_LATENCY;

  localparam int SELECT_STAGE = DECIDE_STAGE + 1;
  localparam int OUTPUT_STAGE = LATENCY;
  localparam int BYPASS_DELAY = OUTPUT_STAGE - 1 - SELECT_STAGE;
  localparam int REQUEST_STAGES = MEM_RSP_LATENCY - 1;

  typedef struct packed {
    crb_dpd_signal_pair_t signal;
    crb_dpd_index_set_t [LANES-1:0] index;
  } crb_dpd_history_t;

  typedef struct packed {
    logic                write;
    logic                err;
    logic [BRANCH_W-1:0] branch;
  } crb_dpd_request_t;

  // beat pipeline
  crb_dpd_mark_t                         mark_r         [1:OUTPUT_STAGE-1];
  crb_dpd_signal_pair_t                  signal_r       [  1:DECIDE_STAGE];
  crb_dpd_index_set_t                    index          [           LANES];
  crb_dpd_history_t                      history_r      [   HISTORY_BEATS];
  crb_dpd_signal_t                       window_signal  [  WINDOW_SAMPLES];
  crb_dpd_index_set_t                    window_index   [  WINDOW_SAMPLES];
  crb_pair_t                             bypass_r       [    BYPASS_DELAY];
  crb_stream_t                           stream_r;
  crb_event_t                            sat_r;

  // swap control
  logic                                  pending_r;
  logic                                  swap_decide;
  logic                                  swap_r;
  logic                                  done_r;
  logic                                  bank_r;
  logic                                  branch_bank    [    NUM_BRANCHES];

  // memory access
  logic                                  request_valid_r[  REQUEST_STAGES];
  crb_dpd_request_t                      request_r      [  REQUEST_STAGES];
  crb_mem_rsp_t                          response_r;
  crb_lut_access_t                       access         [    NUM_BRANCHES];
  logic                 [MEM_DATA_W-1:0] access_rdata   [    NUM_BRANCHES];
  logic                 [LUT_ADDR_W-1:0] entry_r;
  logic                 [MEM_DATA_W-1:0] wdata_r;
  crb_dpd_request_t                      last_request;
  logic                 [MEM_DATA_W-1:0] read_word;

  // engine writes
  logic                                  engine_valid_r;
  logic                 [LUT_ADDR_W-1:0] engine_entry_r;
  logic                 [MEM_DATA_W-1:0] engine_data_r  [    NUM_BRANCHES];
  logic                                  unused_lut_wr;

  // sums
  crb_dpd_term_t                         branch_term    [    NUM_BRANCHES] [       LANES];
  crb_dpd_term_t                         lane_term      [           LANES] [NUM_BRANCHES];
  crb_iq_t                               sum_sample     [           LANES];
  logic                                  sum_sat        [           LANES];

  // markers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int p = 1; p < OUTPUT_STAGE; p++) begin
        mark_r[p] <= '0;
      end
    end else begin
      mark_r[1] <= '{
          valid: i_stream.valid,
          sym: i_stream.sym,
          flip: i_stream.flip,
          dl: i_stream.dl,
          bypass: i_bypass
      };
      for (int p = 2; p < OUTPUT_STAGE; p++) begin
        mark_r[p] <= mark_r[p-1];
      end
    end
  end

  // u, u_A and u_B to the window
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      signal_r[1][l] <= '{u: i_stream.sample[l], a: i_stream.band_a[l], b: i_stream.band_b[l]};
    end
    for (int p = 2; p <= DECIDE_STAGE; p++) begin
      signal_r[p] <= signal_r[p-1];
    end
  end

  // four magnitude indices per sample
  for (genvar l = 0; l < LANES; l++) begin : g_mag
    crb_dpd_mag u_mag (
        .i_clk   (i_clk),
        .i_sample(signal_r[1][l].u),
        .i_band_a(signal_r[1][l].a),
        .i_band_b(signal_r[1][l].b),
        .o_index (index[l])
    );
  end

  // history of five beats, invalid and flushed samples are zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int h = 0; h < HISTORY_BEATS; h++) begin
        history_r[h] <= '0;
      end
    end else begin
      if (mark_r[DECIDE_STAGE].valid) begin
        history_r[0].signal <= signal_r[DECIDE_STAGE];
        for (int l = 0; l < LANES; l++) begin
          history_r[0].index[l] <= index[l];
        end
      end else begin
        history_r[0] <= '0;
      end
      for (int h = 1; h < HISTORY_BEATS; h++) begin
        history_r[h] <= history_r[h-1];
      end
    end
  end

  // window position 0 is the newest sample
  for (genvar h = 0; h < HISTORY_BEATS; h++) begin : g_window
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign window_signal[LANES*h+LANES-1-l] = history_r[h].signal[l];
      assign window_index[LANES*h+LANES-1-l]  = history_r[h].index[l];
    end
  end

  // swap decision on the beat that enters the select stage next
  assign swap_decide = pending_r && !swap_r && mark_r[DECIDE_STAGE].sym && !i_flush
                     && !i_swap_withdraw;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      swap_r <= 1'b0;
      done_r <= 1'b0;
      bank_r <= 1'b0;
    end else begin
      swap_r <= swap_decide;
      done_r <= swap_r;
      if (swap_r) begin
        pending_r <= 1'b0;
        bank_r <= !bank_r;
      end else if (i_swap_withdraw) begin
        pending_r <= 1'b0;
      end else if (i_swap_req) begin
        pending_r <= 1'b1;
      end
    end
  end

  assign o_swap_pending = pending_r;
  assign o_swap_done = done_r;
  assign o_bank = bank_r;

  // memory requests, checked in the clock they arrive
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < REQUEST_STAGES; s++) begin
        request_valid_r[s] <= 1'b0;
      end
    end else begin
      request_valid_r[0] <= i_mem_req.valid;
      for (int s = 1; s < REQUEST_STAGES; s++) begin
        request_valid_r[s] <= request_valid_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    request_r[0].write <= i_mem_req.write;
    request_r[0].err <= (32'(i_mem_req.addr[LUT_ADDR_W+:BRANCH_W]) >= NUM_BRANCHES)
                     || (i_mem_req.write && pending_r) || i_lut_own;
    request_r[0].branch <= i_mem_req.addr[LUT_ADDR_W+:BRANCH_W];
    entry_r <= i_mem_req.addr[LUT_ADDR_W-1:0];
    wdata_r <= i_mem_req.wdata;
    for (int s = 1; s < REQUEST_STAGES; s++) begin
      request_r[s] <= request_r[s-1];
    end
  end

  // engine writes land one clock after they arrive, like the memory bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_valid_r <= 1'b0;
    end else begin
      engine_valid_r <= i_lut_wr.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lut_wr.valid) begin
      engine_entry_r <= i_lut_wr.entry;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        engine_data_r[b] <= i_lut_wr.data[b];
      end
    end
  end

  // the chain field is decoded before the actuator, and branches above NUM_BRANCHES are not built
  if (NUM_BRANCHES < NUM_BRANCHES_MAX) begin : g_unused_branches
    assign unused_lut_wr = ^{i_lut_wr.chain, i_lut_wr.data[NUM_BRANCHES_MAX-1:NUM_BRANCHES]};
  end else begin : g_all_branches
    assign unused_lut_wr = ^i_lut_wr.chain;
  end

  // the two writers never meet, because ownership refuses the bus a clock ahead
  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_access
    always_comb begin
      if (engine_valid_r) begin
        access[b] = '{en: 1'b1, write: 1'b1, addr: engine_entry_r, wdata: engine_data_r[b]};
      end else begin
        access[b] = '{
            en: request_valid_r[0] && !request_r[0].err && (request_r[0].branch == BRANCH_W'(b)),
            write: request_r[0].write,
            addr: entry_r,
            wdata: wdata_r
        };
      end
    end
  end

  assign last_request = request_r[REQUEST_STAGES-1];

  always_comb begin
    read_word = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (last_request.branch == BRANCH_W'(b)) begin
        read_word = access_rdata[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      response_r <= '0;
    end else begin
      response_r.valid <= request_valid_r[REQUEST_STAGES-1];
      response_r.err   <= request_valid_r[REQUEST_STAGES-1] && last_request.err;
      response_r.rdata <= '0;
      if (request_valid_r[REQUEST_STAGES-1] && !last_request.err && !last_request.write) begin
        response_r.rdata <= read_word;
      end
    end
  end

  assign o_mem_rsp = response_r;

  // branches
  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch
    crb_dpd_branch u_branch (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_window_signal(window_signal),
        .i_window_index (window_index),
        .i_select_valid (mark_r[SELECT_STAGE].valid),
        .i_tap          (i_tap[b]),
        .o_tap_active   (o_tap_active[b]),
        .i_swap         (swap_decide),
        .o_bank         (branch_bank[b]),
        .i_access       (access[b]),
        .o_access_rdata (access_rdata[b]),
        .o_term         (branch_term[b])
    );

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign lane_term[l][b] = branch_term[b][l];
    end
  end

  // adder tree per lane
  for (genvar l = 0; l < LANES; l++) begin : g_sum
    crb_dpd_sum #(
        .NUM_BRANCHES(NUM_BRANCHES)
    ) u_sum (
        .i_clk   (i_clk),
        .i_term  (lane_term[l]),
        .o_sample(sum_sample[l]),
        .o_sat   (sum_sat[l])
    );
  end

  // bypass samples
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      bypass_r[0][l] <= window_signal[LANES-1-l].u;
    end
    for (int d = 1; d < BYPASS_DELAY; d++) begin
      bypass_r[d] <= bypass_r[d-1];
    end
  end

  // output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stream_r <= STREAM_IDLE;
      sat_r <= '0;
    end else begin
      stream_r.valid <= mark_r[OUTPUT_STAGE-1].valid;
      stream_r.sym <= mark_r[OUTPUT_STAGE-1].sym;
      stream_r.flip <= mark_r[OUTPUT_STAGE-1].flip;
      stream_r.dl <= mark_r[OUTPUT_STAGE-1].dl;
      stream_r.sample <= '0;
      sat_r <= '0;
      if (mark_r[OUTPUT_STAGE-1].valid && mark_r[OUTPUT_STAGE-1].bypass) begin
        stream_r.sample <= bypass_r[BYPASS_DELAY-1];
      end else if (mark_r[OUTPUT_STAGE-1].valid) begin
        for (int l = 0; l < LANES; l++) begin
          stream_r.sample[l] <= sum_sample[l];
        end
        sat_r <= crb_event_t'(sum_sat[0]) + crb_event_t'(sum_sat[1]);
      end
    end
  end

  assign o_stream = stream_r;
  assign o_sat = sat_r;

  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_check
    a_one_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) branch_bank[b] == bank_r)
    else $error("crb_dpd_actuator: branch %0d reads another bank", b);

    a_tap_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swap_r |-> (int'(i_tap[b].lag) >= DPD_LAG_MIN) && (int'(i_tap[b].lag) <= DPD_LAG_MAX))
    else $error("crb_dpd_actuator: branch %0d lag out of range", b);

    a_source_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swap_r |-> dpd_source_valid(i_tap[b].source))
    else $error("crb_dpd_actuator: branch %0d signal source 3", b);
  end

  a_swap_at_sym :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_r |-> mark_r[SELECT_STAGE].sym)
  else $error("crb_dpd_actuator: swap without sym");

  a_flip_at_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> (o_swap_done == $changed(bank_r)))
  else $error("crb_dpd_actuator: bank flip outside a swap");

  a_done_after_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap_done |-> $past(o_swap_pending))
  else $error("crb_dpd_actuator: swap done without a pending swap");

  a_response_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_req.valid |-> ##MEM_RSP_LATENCY o_mem_rsp.valid)
  else $error("crb_dpd_actuator: missing memory response");

  a_no_extra_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_mem_req.valid |-> ##MEM_RSP_LATENCY !o_mem_rsp.valid)
  else $error("crb_dpd_actuator: memory response without a request");

  a_engine_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lut_wr.valid |-> i_lut_own)
  else $error("crb_dpd_actuator: engine write while the engine does not own the bank");

  a_engine_write_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lut_wr.valid |-> !o_swap_pending)
  else $error("crb_dpd_actuator: engine write while a swap is pending");

  a_bus_write_not_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    request_valid_r[0] && request_r[0].write && !request_r[0].err |-> !$past(i_lut_own))
  else $error("crb_dpd_actuator: memory bus write decided while the engine owns the bank");

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    engine_valid_r |-> !(request_valid_r[0] && !request_r[0].err))
  else $error("crb_dpd_actuator: engine and memory bus reach the shadow bank in one clock");

  a_owned_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mem_req.valid && i_lut_own) |-> ##MEM_RSP_LATENCY o_mem_rsp.err)
  else $error("crb_dpd_actuator: memory access accepted while the engine owns the bank");

  a_withdraw_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_withdraw && !swap_r |=> !o_swap_pending)
  else $error("crb_dpd_actuator: swap still pending after a withdrawal");

  a_pending_write_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mem_req.valid && i_mem_req.write && o_swap_pending) |-> ##MEM_RSP_LATENCY o_mem_rsp.err)
  else $error("crb_dpd_actuator: write accepted while a swap is pending");

  // swaps against writes
  c_swap_req_bus_write_landing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_swap_req && request_valid_r[0] && request_r[0].write && !request_r[0].err);

  c_write_refused_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_req.valid && i_mem_req.write && pending_r);

  c_swap_req_engine_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_req && i_lut_wr.valid);

  c_swap_after_engine_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) swap_decide && engine_valid_r);

  c_bus_refused_owned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_req.valid && i_lut_own);

  c_withdraw_at_decision :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r && !swap_r && mark_r[DECIDE_STAGE].sym && !i_flush && i_swap_withdraw);

  c_flush_swap_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && pending_r);
`endif
// verilog_format: on

endmodule
