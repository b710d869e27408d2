module crb_corr_accum
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_accum_sched_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_start,
    input  crb_fit_cfg_t                      i_cfg,
    input  logic            [   SAMPLE_W-1:0] i_v_peak,
    output logic                              o_pass_req,
    input  crb_fit_pair_t                     i_pair,
    output logic                              o_busy,
    output logic                              o_done,
    input  logic                              i_prob_rd_en,
    input  logic            [PROB_ADDR_W-1:0] i_prob_rd_addr,
    output crb_prob_entry_t                   o_prob_rd_data,
    output crb_block_exp_t                    o_block_exp   [BASIS_MAX+1]
);

  localparam int STEP_W = 7;
  localparam int PASS_CHOICES = 2 ** PASS_IDX_W;
  localparam int LAST_PASS = ACC_PASSES - 1;
  localparam int LANE_GROUP_W = $clog2(LANE_GROUP);
  localparam int GROUP_IDX_W = LANE_IDX_W - LANE_GROUP_W;
  localparam int CONTROL_STAGES = 3;
  localparam int FULL_DRAIN_STEPS = ACC_LANES + DRAIN_TAIL_CLOCKS;
  localparam int LAST_DRAIN_STEPS = pass_entries(LAST_PASS) + DRAIN_TAIL_CLOCKS;

  typedef enum logic [2:0] {
    IDLE,
    SETUP,
    REQUEST,
    RECEIVE,
    FLUSH,
    DRAIN
  } state_t;

  // control
  state_t                               state_r;
  state_t                               state_nxt;
  logic              [      STEP_W-1:0] step_r;
  logic              [      STEP_W-1:0] step_nxt;
  logic              [PAIR_COUNT_W-1:0] pair_count_r;
  logic              [PAIR_COUNT_W-1:0] pair_count_nxt;
  logic              [  PASS_IDX_W-1:0] pass_r;
  logic              [  PASS_IDX_W-1:0] pass_nxt;
  logic                                 load;
  logic                                 done_nxt;
  logic                                 accept;
  logic              [      STEP_W-1:0] drain_steps;
  logic                                 pass_req_r;
  logic                                 busy_r;
  logic                                 done_r;

  // datapath
  logic                                 in_valid_r;
  logic                                 in_first_r;
  crb_iq_t                              in_v_r;
  crb_iq_t                              in_x_r;
  logic              [PEAK_SHIFT_W-1:0] peak_shift;
  logic              [      POWERS-1:2] norm_shift;
  logic              [     SHIFT_W-1:0] basis_shift    [  BASIS_MAX];
  logic              [PEAK_SHIFT_W-1:0] x_shift;
  logic                                 mag_valid;
  logic                                 mag_first;
  crb_iq_t                              mag_v;
  crb_iq_t                              mag_x;
  crb_mag_t                             mag;
  logic                                 sample_valid;
  logic                                 sample_first;
  crb_accum_sample_t                    sample;
  logic                                 operand_valid;
  logic                                 operand_first;
  crb_cmant_t                           operand        [   OPERANDS];
  crb_prob_entry_t                      lane_acc       [  ACC_LANES];

  // lane groups and drain
  logic              [  PASS_IDX_W-1:0] group_pass_r   [LANE_GROUPS];
  logic                                 group_add_r    [LANE_GROUPS] [CONTROL_STAGES];
  logic                                 group_clear_r  [LANE_GROUPS] [CONTROL_STAGES];
  logic              [LANE_GROUP_W-1:0] group_drain_r  [LANE_GROUPS];
  crb_prob_entry_t                      group_data_r   [LANE_GROUPS];
  logic                                 drain_valid_r;
  logic              [  LANE_IDX_W-1:0] drain_lane_r;
  logic                                 write_en_r;
  logic              [ PROB_ADDR_W-1:0] write_addr_r;
  crb_prob_entry_t                      write_data_r;
  logic                                 ram_en;
  logic              [ PROB_ADDR_W-1:0] ram_addr;
  crb_prob_entry_t                      ram_rdata;

  // sequence of one iteration
  assign accept = (state_r == RECEIVE) && i_pair.valid;
  assign drain_steps = (pass_r == PASS_IDX_W'(LAST_PASS)) ? STEP_W'(LAST_DRAIN_STEPS) :
      STEP_W'(FULL_DRAIN_STEPS);

  always_comb begin
    state_nxt = state_r;
    step_nxt = step_r + STEP_W'(1);
    pair_count_nxt = pair_count_r;
    pass_nxt = pass_r;
    load = 1'b0;
    done_nxt = 1'b0;
    case (state_r)
      IDLE: begin
        step_nxt = '0;
        if (i_start) begin
          state_nxt = SETUP;
          pass_nxt  = '0;
        end
      end
      SETUP: begin
        if (step_r == STEP_W'(SETUP_CLOCKS - 2)) begin
          load = 1'b1;
          state_nxt = REQUEST;
        end
      end
      REQUEST: begin
        state_nxt = RECEIVE;
        pair_count_nxt = '0;
      end
      RECEIVE: begin
        step_nxt = '0;
        if (accept) begin
          pair_count_nxt = pair_count_r + PAIR_COUNT_W'(1);
          if (pair_count_r == PAIR_COUNT_W'(FIT_PAIRS - 1)) begin
            state_nxt = FLUSH;
          end
        end
      end
      FLUSH: begin
        if (step_r == STEP_W'(FLUSH_CLOCKS - 1)) begin
          state_nxt = DRAIN;
          step_nxt  = '0;
        end
      end
      DRAIN: begin
        if (step_r == drain_steps - STEP_W'(1)) begin
          if (pass_r == PASS_IDX_W'(LAST_PASS)) begin
            state_nxt = IDLE;
            done_nxt  = 1'b1;
          end else begin
            state_nxt = REQUEST;
            pass_nxt  = pass_r + PASS_IDX_W'(1);
          end
        end
      end
      default: begin
        state_nxt = IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      step_r <= '0;
      pair_count_r <= '0;
      pass_r <= '0;
      pass_req_r <= 1'b0;
      busy_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      step_r <= step_nxt;
      pair_count_r <= pair_count_nxt;
      pass_r <= pass_nxt;
      pass_req_r <= (state_nxt == REQUEST);
      busy_r <= (state_nxt != IDLE);
      done_r <= done_nxt;
    end
  end

  assign o_pass_req = pass_req_r;
  assign o_busy = busy_r;
  assign o_done = done_r;

  // block exponents and shifts
  crb_accum_scale u_scale (
      .i_clk        (i_clk),
      .i_load       (load),
      .i_v_peak     (i_v_peak),
      .i_basis      (i_cfg.basis),
      .o_peak_shift (peak_shift),
      .o_norm_shift (norm_shift),
      .o_basis_shift(basis_shift),
      .o_x_shift    (x_shift),
      .o_block_exp  (o_block_exp)
  );

  // pairs of the pass, counted from the first one taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_first_r <= 1'b0;
    end else begin
      in_valid_r <= accept;
      in_first_r <= accept && (pair_count_r == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    in_v_r <= i_pair.v;
    in_x_r <= i_pair.x;
  end

  // magnitude, powers and basis values
  crb_accum_mag u_mag (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (in_valid_r),
      .i_first     (in_first_r),
      .i_v         (in_v_r),
      .i_x         (in_x_r),
      .i_peak_shift(peak_shift),
      .o_valid     (mag_valid),
      .o_first     (mag_first),
      .o_v         (mag_v),
      .o_x         (mag_x),
      .o_mag       (mag)
  );

  crb_accum_power u_power (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (mag_valid),
      .i_first     (mag_first),
      .i_v         (mag_v),
      .i_x         (mag_x),
      .i_mag       (mag),
      .i_norm_shift(norm_shift),
      .o_valid     (sample_valid),
      .o_first     (sample_first),
      .o_sample    (sample)
  );

  crb_accum_basis u_basis (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (load),
      .i_cfg        (i_cfg),
      .i_basis_shift(basis_shift),
      .i_x_shift    (x_shift),
      .i_valid      (sample_valid),
      .i_first      (sample_first),
      .i_sample     (sample),
      .o_valid      (operand_valid),
      .o_first      (operand_first),
      .o_operand    (operand)
  );

  // controls registered per group of lanes
  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_group
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int s = 0; s < CONTROL_STAGES; s++) begin
          group_add_r[g][s]   <= 1'b0;
          group_clear_r[g][s] <= 1'b0;
        end
      end else begin
        group_add_r[g][0]   <= operand_valid;
        group_clear_r[g][0] <= operand_first;
        for (int s = 1; s < CONTROL_STAGES; s++) begin
          group_add_r[g][s]   <= group_add_r[g][s-1];
          group_clear_r[g][s] <= group_clear_r[g][s-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      group_pass_r[g]  <= pass_r;
      group_drain_r[g] <= step_nxt[LANE_GROUP_W-1:0];
      group_data_r[g]  <= lane_acc[g*LANE_GROUP+int'(group_drain_r[g])];
    end
  end

  // lanes, each taking one entry per pass from the constant schedule
  for (genvar l = 0; l < ACC_LANES; l++) begin : g_lane
    localparam int GROUP = l / LANE_GROUP;

    crb_cmant_t left_choice [PASS_CHOICES];
    crb_cmant_t right_choice[PASS_CHOICES];

    for (genvar p = 0; p < PASS_CHOICES; p++) begin : g_pass
      localparam int ADDRESS = lane_address(p, l);

      if (p < ACC_PASSES && ADDRESS < PROB_ENTRIES) begin : g_entry
        assign left_choice[p]  = operand[entry_row(ADDRESS)];
        assign right_choice[p] = operand[entry_col(ADDRESS)];
      end else begin : g_idle
        assign left_choice[p]  = '0;
        assign right_choice[p] = '0;
      end
    end

    crb_accum_lane u_lane (
        .i_clk  (i_clk),
        .i_left (left_choice[group_pass_r[GROUP]]),
        .i_right(right_choice[group_pass_r[GROUP]]),
        .i_add  (group_add_r[GROUP][CONTROL_STAGES-1]),
        .i_clear(group_clear_r[GROUP][CONTROL_STAGES-1]),
        .o_acc  (lane_acc[l])
    );
  end

  // drain, lane d of pass p to address 64 p + d
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_valid_r <= 1'b0;
      write_en_r <= 1'b0;
    end else begin
      drain_valid_r <= (state_r == DRAIN) && (step_r < drain_steps - STEP_W'(DRAIN_TAIL_CLOCKS));
      write_en_r <= drain_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    drain_lane_r <= step_r[LANE_IDX_W-1:0];
    write_addr_r <= {pass_r, drain_lane_r};
    write_data_r <= group_data_r[drain_lane_r[LANE_IDX_W-1-:GROUP_IDX_W]];
  end

  // problem memory, reads answered two clocks later
  assign ram_en   = write_en_r || i_prob_rd_en;
  assign ram_addr = write_en_r ? write_addr_r : i_prob_rd_addr;

  crb_ram_1rw #(
      .WORDS(PROB_ENTRIES),
      .WIDTH($bits(crb_prob_entry_t))
  ) u_prob_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (write_en_r),
      .i_addr (ram_addr),
      .i_wdata(write_data_r),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    o_prob_rd_data <= ram_rdata;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  logic [PROB_ADDR_W:0] write_count_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == IDLE)) begin
      write_count_q <= '0;
    end else if (write_en_r) begin
      write_count_q <= write_count_q + 1'b1;
    end
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("crb_corr_accum: start while busy");

  a_pair_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pair.valid |-> (state_r == RECEIVE))
  else $error("crb_corr_accum: pair outside a requested pass");

  a_first_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (i_pair.first == (pair_count_r == '0)))
  else $error("crb_corr_accum: first flag on pair %0d", pair_count_r);

  a_last_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (i_pair.last == (pair_count_r == PAIR_COUNT_W'(FIT_PAIRS - 1))))
  else $error("crb_corr_accum: last flag on pair %0d", pair_count_r);

  a_pairs_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == RECEIVE) && (pair_count_r != '0)) |-> i_pair.valid)
  else $error("crb_corr_accum: gap after pair %0d", pair_count_r);

  a_no_read_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_prob_rd_en |-> !o_busy)
  else $error("crb_corr_accum: problem memory read while accumulating");

  a_diagonal_real :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write_en_r && is_diagonal(int'(write_addr_r))) |-> (write_data_r.im == '0))
  else $error("crb_corr_accum: diagonal entry %0d with imaginary part", write_addr_r);

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_en_r |-> (int'(write_addr_r) == int'(write_count_q)))
  else $error("crb_corr_accum: write of address %0d out of order", write_addr_r);

  a_done_after_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> ($past(write_en_r) && (int'($past(write_addr_r)) == PROB_ENTRIES - 1)
                  && (int'(write_count_q) == PROB_ENTRIES) && !write_en_r))
  else $error("crb_corr_accum: done before the last write");

  a_pass_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_req |=> !o_pass_req)
  else $error("crb_corr_accum: pass request longer than one clock");
  // verilog_format: on
`endif

endmodule
