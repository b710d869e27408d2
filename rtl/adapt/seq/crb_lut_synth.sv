module crb_lut_synth
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_seq_pkg::*;
#(
    parameter int NUM_BRANCHES = 12
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_start,
    input  logic                                 i_abort,
    input  logic           [    CHAIN_IDX_W-1:0] i_chain,
    input  crb_basis_t     [      BASIS_MAX-1:0] i_basis,
    input  crb_scomplex_t                        i_coef     [  BASIS_MAX],
    input  crb_block_exp_t                       i_block_exp[BASIS_MAX+1],
    input  logic           [       SAMPLE_W-1:0] i_v_peak,
    output logic                                 o_busy,
    output logic                                 o_done,
    output logic           [LUT_SAT_COUNT_W-1:0] o_sat_count,
    output crb_lut_wr_t                          o_lut_wr
);

  localparam int POWERS = 1 << BASIS_POWER_W;
  localparam int STEPS = POWERS - 1;
  localparam int COEF_W = 29;
  localparam int MAG_W = COEF_W - 1;
  localparam int P_W = 32;
  localparam int U_W = LUT_ADDR_W + 1;
  localparam int WORD_W = MEM_DATA_W / 2;
  localparam int ROUNDED_W = P_W - 3;
  localparam int SETUP_CLOCKS = 27;
  localparam int SETUP_COUNT_W = $clog2(SETUP_CLOCKS);
  localparam int BASIS_IDX_MAX = BASIS_MAX - 1;
  localparam int BRANCH_LAST = NUM_BRANCHES - 1;
  localparam int PEAK_SHIFT = SAMPLE_W - 1 - LUT_ADDR_W;
  localparam logic signed [COEF_W:0] COEF_MAX = (COEF_W + 1)'((1 << MAG_W) - 1);
  localparam logic signed [COEF_W:0] COEF_MIN = -COEF_MAX;
  localparam logic signed [P_W:0] ROUND_HALF = (P_W + 1)'(8);
  localparam logic signed [ROUNDED_W-1:0] WORD_MAX = ROUNDED_W'(32767);
  localparam logic signed [ROUNDED_W-1:0] WORD_MIN = -ROUNDED_W'(32768);
  localparam int PARTS = 2;
  localparam int BASIS_DELAY = 3;

  localparam int SYNTH_STATE_W = 4;

  typedef enum logic [SYNTH_STATE_W-1:0] {
    SYNTH_IDLE  = 4'b0001,
    SYNTH_SETUP = 4'b0010,
    SYNTH_EVAL  = 4'b0100,
    SYNTH_FLUSH = 4'b1000
  } crb_synth_state_t;

  typedef logic [NUM_BRANCHES-1:0][POWERS-1:0][COEF_W-1:0] crb_coef_table_t;

  crb_synth_state_t                                       state_r;
  logic             [    CHAIN_IDX_W-1:0]                 chain_r;
  logic             [     LUT_ADDR_W-1:0]                 peak_bin_r;
  logic             [  SETUP_COUNT_W-1:0]                 setup_count_r;
  logic             [     LUT_ADDR_W-1:0]                 entry_r;
  logic             [       BRANCH_W-1:0]                 branch_r;
  logic                                                   issue;
  logic                                                   issue_last;
  logic                                                   flush_r;

  // coefficient conversion
  logic                                                   conv_issue;
  logic             [    BASIS_IDX_W-1:0]                 conv_index;
  crb_basis_t                                             basis_delay_r  [BASIS_DELAY];
  logic                                                   conv_valid     [      PARTS];
  logic                                                   conv_sign      [      PARTS];
  logic             [          MAG_W-1:0]                 conv_mag       [      PARTS];
  logic signed      [           COEF_W:0]                 table_sum      [      PARTS];
  logic signed      [         COEF_W-1:0]                 table_new      [      PARTS];

  // evaluation
  logic             [   NUM_BRANCHES-1:0][    COEF_W-1:0] power_coef     [      PARTS] [ POWERS];
  logic                                                   eval_valid_r;
  logic             [       BRANCH_W-1:0]                 eval_branch_r;
  logic             [            U_W-1:0]                 eval_u_r;
  logic signed      [            P_W-1:0]                 eval_p_r       [      PARTS];
  logic             [     LUT_ADDR_W-1:0]                 entry_held;
  logic                                                   step_valid     [      PARTS] [STEPS+1];
  logic             [       BRANCH_W-1:0]                 step_branch    [      PARTS] [STEPS+1];
  logic             [            U_W-1:0]                 step_u         [      PARTS] [STEPS+1];
  logic signed      [            P_W-1:0]                 step_p         [      PARTS] [STEPS+1];

  // rounding, saturation and collection
  logic                                                   round_valid_r;
  logic             [       BRANCH_W-1:0]                 round_branch_r;
  logic signed      [      ROUNDED_W-1:0]                 round_r        [      PARTS];
  logic                                                   word_valid_r;
  logic             [       BRANCH_W-1:0]                 word_branch_r;
  logic             [         WORD_W-1:0]                 word_r         [      PARTS];
  logic                                                   word_sat_r;
  logic             [   NUM_BRANCHES-1:0][MEM_DATA_W-1:0] collect_r;
  logic             [   NUM_BRANCHES-1:0][MEM_DATA_W-1:0] collect_word;
  logic             [     LUT_ADDR_W-1:0]                 write_entry_r;
  logic                                                   write_last_r;
  logic                                                   done_r;
  logic             [LUT_SAT_COUNT_W-1:0]                 sat_count_r;
  crb_lut_wr_t                                            wr_r;
  logic                                                   word_out;
  logic                                                   word_complete;

  // the pipeline is cleared one clock late to keep the abort fan-out registered, the writes stop at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= i_abort;
    end
  end

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= SYNTH_IDLE;
    end else begin
      case (state_r)
        SYNTH_IDLE: if (i_start) state_r <= SYNTH_SETUP;
        SYNTH_SETUP: if (setup_count_r == SETUP_COUNT_W'(SETUP_CLOCKS - 1)) state_r <= SYNTH_EVAL;
        SYNTH_EVAL: if (issue_last) state_r <= SYNTH_FLUSH;
        SYNTH_FLUSH: if (write_last_r) state_r <= SYNTH_IDLE;
        default: state_r <= SYNTH_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_count_r <= '0;
      entry_r       <= '0;
      branch_r      <= '0;
    end else if (state_r == SYNTH_IDLE) begin
      setup_count_r <= '0;
      entry_r       <= '0;
      branch_r      <= '0;
    end else if (state_r == SYNTH_SETUP) begin
      setup_count_r <= setup_count_r + SETUP_COUNT_W'(1);
    end else if (issue) begin
      if (32'(branch_r) == BRANCH_LAST) begin
        branch_r <= '0;
        entry_r  <= entry_r + LUT_ADDR_W'(1);
      end else begin
        branch_r <= branch_r + BRANCH_W'(1);
      end
    end
  end

  assign issue = state_r == SYNTH_EVAL;
  assign issue_last = issue && (entry_r == '1) && (32'(branch_r) == BRANCH_LAST);

  // operands of the iteration
  always_ff @(posedge i_clk) begin
    if (state_r == SYNTH_IDLE && i_start) begin
      chain_r <= i_chain;
      if (i_v_peak[SAMPLE_W-1]) peak_bin_r <= '1;
      else peak_bin_r <= i_v_peak[PEAK_SHIFT+:LUT_ADDR_W];
    end
  end

  // coefficient conversion, one basis entry per clock
  assign conv_issue = (state_r == SYNTH_SETUP) && (setup_count_r <= SETUP_COUNT_W'(BASIS_IDX_MAX));
  assign conv_index = setup_count_r;

  for (genvar part = 0; part < PARTS; part++) begin : g_conv
    crb_sfloat_t    conv_value;
    crb_block_exp_t conv_exp;

    always_comb begin
      conv_value = '0;
      conv_exp   = '0;
      for (int j = 0; j < BASIS_MAX; j++) begin
        if (32'(conv_index) == j) begin
          conv_value = (part == 0) ? i_coef[j].re : i_coef[j].im;
          conv_exp   = i_block_exp[j];
        end
      end
    end

    crb_lut_synth_conv #(
        .MAG_W(MAG_W)
    ) u_conv (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (flush_r),
        .i_valid    (conv_issue),
        .i_value    (conv_value),
        .i_exp_basis(conv_exp),
        .i_exp_x    (i_block_exp[BASIS_MAX]),
        .o_valid    (conv_valid[part]),
        .o_sign     (conv_sign[part]),
        .o_mag      (conv_mag[part])
    );
  end

  always_ff @(posedge i_clk) begin
    basis_delay_r[0] <= '0;
    for (int j = 0; j < BASIS_MAX; j++) begin
      if (32'(conv_index) == j) basis_delay_r[0] <= i_basis[j];
    end
    basis_delay_r[1] <= basis_delay_r[0];
    basis_delay_r[2] <= basis_delay_r[1];
  end

  // gather per branch and power, saturating after each add
  // one table per part, so that synthesis keeps it as flip-flops and not as a memory
  for (genvar part = 0; part < PARTS; part++) begin : g_gather
    crb_coef_table_t              table_r;
    logic signed     [COEF_W-1:0] current;

    always_comb begin
      current =
          $signed(table_r[basis_delay_r[BASIS_DELAY-1].branch][basis_delay_r[BASIS_DELAY-1].power]);
      if (conv_sign[part])
        table_sum[part] = (COEF_W + 1)'(current) - $signed({2'b00, conv_mag[part]});
      else table_sum[part] = (COEF_W + 1)'(current) + $signed({2'b00, conv_mag[part]});
      if (table_sum[part] > COEF_MAX) table_new[part] = COEF_MAX[COEF_W-1:0];
      else if (table_sum[part] < COEF_MIN) table_new[part] = COEF_MIN[COEF_W-1:0];
      else table_new[part] = table_sum[part][COEF_W-1:0];
    end

    always_ff @(posedge i_clk) begin
      if (state_r == SYNTH_IDLE) begin
        table_r <= '0;
      end else if (conv_valid[part] && basis_delay_r[BASIS_DELAY-1].used
          && (32'(basis_delay_r[BASIS_DELAY-1].branch) < NUM_BRANCHES)) begin
        table_r[basis_delay_r[BASIS_DELAY-1].branch][basis_delay_r[BASIS_DELAY-1].power] <= table_new[part];
      end
    end

    for (genvar k = 0; k < POWERS; k++) begin : g_power
      for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch
        assign power_coef[part][k][b] = table_r[b][k];
      end
    end
  end

  // evaluation input, held above the peak bin
  assign entry_held = (entry_r > peak_bin_r) ? peak_bin_r : entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_r) begin
      eval_valid_r <= 1'b0;
    end else begin
      eval_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    eval_branch_r <= branch_r;
    eval_u_r <= {entry_held, 1'b1};
    for (int part = 0; part < PARTS; part++) begin
      eval_p_r[part] <= P_W'($signed(power_coef[part][POWERS-1][branch_r]));
    end
  end

  // horner steps from power 6 down to 0
  for (genvar part = 0; part < PARTS; part++) begin : g_eval
    assign step_valid[part][0]  = eval_valid_r;
    assign step_branch[part][0] = eval_branch_r;
    assign step_u[part][0]      = eval_u_r;
    assign step_p[part][0]      = eval_p_r[part];

    for (genvar s = 0; s < STEPS; s++) begin : g_step
      crb_lut_synth_step #(
          .NUM_BRANCHES(NUM_BRANCHES),
          .P_W         (P_W),
          .COEF_W      (COEF_W),
          .U_W         (U_W)
      ) u_step (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_flush (flush_r),
          .i_valid (step_valid[part][s]),
          .i_branch(step_branch[part][s]),
          .i_u     (step_u[part][s]),
          .i_p     (step_p[part][s]),
          .i_coef  (power_coef[part][STEPS-1-s]),
          .o_valid (step_valid[part][s+1]),
          .o_branch(step_branch[part][s+1]),
          .o_u     (step_u[part][s+1]),
          .o_p     (step_p[part][s+1])
      );
    end
  end

  // round to Q2.14, then saturate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_r) begin
      round_valid_r <= 1'b0;
      word_valid_r  <= 1'b0;
    end else begin
      round_valid_r <= step_valid[0][STEPS];
      word_valid_r  <= round_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    round_branch_r <= step_branch[0][STEPS];
    word_branch_r  <= round_branch_r;
    for (int part = 0; part < PARTS; part++) begin
      round_r[part] <= ROUNDED_W'(((P_W + 1)'(step_p[part][STEPS]) + ROUND_HALF) >>> 4);
    end
  end

  always_ff @(posedge i_clk) begin
    word_sat_r <= 1'b0;
    for (int part = 0; part < PARTS; part++) begin
      if (round_r[part] > WORD_MAX) begin
        word_r[part] <= WORD_MAX[WORD_W-1:0];
        word_sat_r   <= 1'b1;
      end else if (round_r[part] < WORD_MIN) begin
        word_r[part] <= WORD_MIN[WORD_W-1:0];
        word_sat_r   <= 1'b1;
      end else begin
        word_r[part] <= round_r[part][WORD_W-1:0];
      end
    end
  end

  // collect the branches of one entry
  assign word_out = word_valid_r && (state_r != SYNTH_IDLE);
  assign word_complete = word_out && (32'(word_branch_r) == BRANCH_LAST);

  always_comb begin
    collect_word = collect_r;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (32'(word_branch_r) == b) collect_word[b] = {word_r[1], word_r[0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_out) collect_r <= collect_word;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      wr_r.valid    <= 1'b0;
      write_entry_r <= '0;
      write_last_r  <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      wr_r.valid   <= word_complete;
      write_last_r <= word_complete && (write_entry_r == '1);
      done_r       <= write_last_r;
      if (state_r == SYNTH_IDLE) begin
        write_entry_r <= '0;
      end else if (word_complete) begin
        write_entry_r <= write_entry_r + LUT_ADDR_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_complete) begin
      wr_r.chain <= chain_r;
      wr_r.entry <= write_entry_r;
      wr_r.data  <= '0;
      for (int b = 0; b < NUM_BRANCHES; b++) wr_r.data[b] <= collect_word[b];
    end
  end

  // saturated words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_count_r <= '0;
    end else if (state_r == SYNTH_IDLE && i_start) begin
      sat_count_r <= '0;
    end else if (word_out && word_sat_r) begin
      sat_count_r <= sat_count_r + LUT_SAT_COUNT_W'(1);
    end
  end

  assign o_busy      = state_r != SYNTH_IDLE;
  assign o_done      = done_r;
  assign o_sat_count = sat_count_r;
  assign o_lut_wr    = wr_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_state_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(state_r))
  else $error("crb_lut_synth: state 0x%0h not one-hot", state_r);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SYNTH_IDLE)
  else $error("crb_lut_synth: start while busy");

  a_no_write_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !wr_r.valid)
  else $error("crb_lut_synth: write in the clock after an abort");

  a_branch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_out && (word_branch_r != '0) |-> $past(word_out) && (word_branch_r == $past(word_branch_r) + 1'b1))
  else $error("crb_lut_synth: branch results out of order");

  a_parts_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_valid[0][STEPS] == step_valid[1][STEPS])
  else $error("crb_lut_synth: real and imaginary pipelines out of step");

  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> $past(wr_r.valid) && ($past(wr_r.entry) == '1))
  else $error("crb_lut_synth: done without the last entry written");
  // verilog_format: on
`endif

endmodule
