module crb_protect_chain
  import crb_pkg::*;
  import crb_stats_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic                           i_restart,
    input  logic                           i_in_valid,
    input  crb_pair_t                      i_in_pair,
    input  logic                           i_out_valid,
    input  crb_pair_t                      i_out_pair,
    input  logic                           i_power_en,
    input  logic                           i_ratio_en,
    input  logic      [ WINDOW_LOG2_W-1:0] i_window_log2,
    input  logic      [SAMPLE_POWER_W-1:0] i_power_limit,
    input  logic      [       RATIO_W-1:0] i_ratio_limit,
    input  logic      [SAMPLE_POWER_W-1:0] i_floor,
    output logic                           o_power_trip,
    output logic                           o_ratio_trip,
    output logic      [SAMPLE_POWER_W-1:0] o_out_mean,
    output logic      [SAMPLE_POWER_W-1:0] o_in_mean
);

  // the actuator output lags its input by DPD_LATENCY clocks plus the two-sample look-ahead
  localparam int DELAY_CLOCKS = crb_dpd_pkg::DPD_LATENCY + 1;
  localparam int ACC_STAGE = POWER_LATENCY + 1;
  localparam int DECIDE_STAGES = 5;
  localparam int COMPARE_STAGE = 4;
  localparam int PART_W = 16;
  localparam int PARTS = 3;
  localparam int PART_PRODUCT_W = PART_W + RATIO_W;
  localparam int LOW_SUM_W = PART_PRODUCT_W + PART_W;
  localparam int PRODUCT_W = WINDOW_SUM_W + RATIO_W + 1;
  localparam int SPLIT = 30;

  typedef struct packed {
    logic first;
    logic last;
  } crb_window_flags_t;

  logic                                     restart;
  logic              [  WINDOW_COUNT_W-1:0] last_index;
  logic              [  WINDOW_COUNT_W-1:0] count_r;
  crb_window_flags_t                        flags;
  crb_window_flags_t                        flags_r        [    1:ACC_STAGE];

  // beat powers
  logic              [  SAMPLE_POWER_W-1:0] out_power      [          LANES];
  logic              [  SAMPLE_POWER_W-1:0] in_power       [          LANES];
  logic              [    PAIR_POWER_W-1:0] out_pair_r;
  logic              [    PAIR_POWER_W-1:0] in_delay_r     [ 0:DELAY_CLOCKS];
  logic                                     in_live_r      [ 0:DELAY_CLOCKS];
  logic              [    PAIR_POWER_W-1:0] in_delayed;

  // window sums
  logic              [    WINDOW_SUM_W-1:0] out_sum;
  logic              [    WINDOW_SUM_W-1:0] in_sum;
  logic              [    WINDOW_SUM_W-1:0] out_acc_r;
  logic              [    WINDOW_SUM_W-1:0] in_acc_r;
  logic              [    WINDOW_SUM_W-1:0] out_window_r;
  logic              [    WINDOW_SUM_W-1:0] in_window_r;

  // decisions
  logic                                     decide_r       [1:DECIDE_STAGES];
  logic                                     armed_r        [2:DECIDE_STAGES];
  logic              [    WINDOW_SUM_W-1:0] limit_scaled;
  logic              [    WINDOW_SUM_W-1:0] floor_scaled;
  logic              [    WINDOW_SUM_W-1:0] out_hold_r     [2:COMPARE_STAGE];
  logic              [  PART_PRODUCT_W-1:0] part_r         [          PARTS];
  logic              [  PART_PRODUCT_W-1:0] top_part_r;
  logic              [       LOW_SUM_W-1:0] low_sum_r;
  logic              [PRODUCT_W-PART_W-1:0] high_sum_r;
  logic              [          PART_W-1:0] low_bits_r;
  logic              [       PRODUCT_W-1:0] product;
  logic              [       PRODUCT_W-1:0] out_scaled;
  logic                                     high_greater_r;
  logic                                     high_equal_r;
  logic                                     low_greater_r;
  logic              [  SAMPLE_POWER_W-1:0] out_mean_r;
  logic              [  SAMPLE_POWER_W-1:0] in_mean_r;

  assign restart = i_flush || i_restart;

  // window count at the output port
  assign last_index = WINDOW_COUNT_W'((1 << (i_window_log2 - WINDOW_LOG2_W'(1))) - 1);

  always_comb begin
    flags.first = !restart && (count_r == '0);
    flags.last  = !restart && (count_r == last_index);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart || flags.last) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + WINDOW_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      for (int p = 1; p <= ACC_STAGE; p++) flags_r[p] <= '0;
    end else begin
      flags_r[1] <= flags;
      for (int p = 2; p <= ACC_STAGE; p++) flags_r[p] <= flags_r[p-1];
    end
  end

  // beat powers, the input delayed to line up with the output
  crb_stats_power u_out_power (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_live (i_out_valid),
      .i_pair (i_out_pair),
      .o_power(out_power)
  );

  crb_stats_power u_in_power (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_flush),
      .i_live (i_in_valid),
      .i_pair (i_in_pair),
      .o_power(in_power)
  );

  always_ff @(posedge i_clk) begin
    out_pair_r <= PAIR_POWER_W'(out_power[0]) + PAIR_POWER_W'(out_power[1]);
  end

  // a flush empties the delay so that no input power crosses a chain reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int d = 0; d <= DELAY_CLOCKS; d++) in_live_r[d] <= 1'b0;
    end else begin
      in_live_r[0] <= 1'b1;
      for (int d = 1; d <= DELAY_CLOCKS; d++) in_live_r[d] <= in_live_r[d-1];
    end
  end

  always_ff @(posedge i_clk) begin
    in_delay_r[0] <= PAIR_POWER_W'(in_power[0]) + PAIR_POWER_W'(in_power[1]);
    for (int d = 1; d <= DELAY_CLOCKS; d++) in_delay_r[d] <= in_delay_r[d-1];
  end

  assign in_delayed = in_live_r[DELAY_CLOCKS] ? in_delay_r[DELAY_CLOCKS] : '0;

  // window sums
  always_comb begin
    out_sum = (flags_r[ACC_STAGE].first ? '0 : out_acc_r) + WINDOW_SUM_W'(out_pair_r);
    in_sum  = (flags_r[ACC_STAGE].first ? '0 : in_acc_r) + WINDOW_SUM_W'(in_delayed);
  end

  always_ff @(posedge i_clk) begin
    out_acc_r <= out_sum;
    in_acc_r  <= in_sum;
    if (flags_r[ACC_STAGE].last) begin
      out_window_r <= out_sum;
      in_window_r  <= in_sum;
    end
  end

  // decision pipeline, emptied by a restart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      for (int p = 1; p <= DECIDE_STAGES; p++) decide_r[p] <= 1'b0;
      for (int p = 2; p <= DECIDE_STAGES; p++) armed_r[p] <= 1'b0;
    end else begin
      decide_r[1] <= flags_r[ACC_STAGE].last;
      for (int p = 2; p <= DECIDE_STAGES; p++) decide_r[p] <= decide_r[p-1];
      armed_r[2] <= i_ratio_en && (in_window_r > floor_scaled);
      for (int p = 3; p <= DECIDE_STAGES; p++) armed_r[p] <= armed_r[p-1];
    end
  end

  // power check and window means
  always_comb begin
    limit_scaled = WINDOW_SUM_W'(i_power_limit) << i_window_log2;
    floor_scaled = WINDOW_SUM_W'(i_floor) << i_window_log2;
  end

  assign o_power_trip = decide_r[1] && !restart && i_power_en && (out_window_r > limit_scaled);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_mean_r <= '0;
      in_mean_r  <= '0;
    end else if (decide_r[1] && !restart) begin
      out_mean_r <= SAMPLE_POWER_W'(out_window_r >> i_window_log2);
      in_mean_r  <= SAMPLE_POWER_W'(in_window_r >> i_window_log2);
    end
  end

  assign o_out_mean = out_mean_r;
  assign o_in_mean  = in_mean_r;

  // ratio limit times the input sum, from 16-bit parts
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PARTS; p++) begin
      part_r[p] <= PART_PRODUCT_W'(PART_W'(in_window_r >> (PART_W * p)) * i_ratio_limit);
    end
    out_hold_r[2] <= out_window_r;
  end

  always_ff @(posedge i_clk) begin
    low_sum_r     <= LOW_SUM_W'(part_r[0]) + (LOW_SUM_W'(part_r[1]) << PART_W);
    top_part_r    <= part_r[2];
    out_hold_r[3] <= out_hold_r[2];
  end

  always_ff @(posedge i_clk) begin
    high_sum_r <= (PRODUCT_W - PART_W)'(low_sum_r[LOW_SUM_W-1:PART_W])
                + ((PRODUCT_W - PART_W)'(top_part_r) << PART_W);
    low_bits_r <= low_sum_r[PART_W-1:0];
    out_hold_r[COMPARE_STAGE] <= out_hold_r[COMPARE_STAGE-1];
  end

  // compare 4096 x output sum with the product in two halves
  always_comb begin
    product    = {high_sum_r, low_bits_r};
    out_scaled = PRODUCT_W'(out_hold_r[COMPARE_STAGE]) << RATIO_FRAC_W;
  end

  always_ff @(posedge i_clk) begin
    high_greater_r <= out_scaled[PRODUCT_W-1:SPLIT] > product[PRODUCT_W-1:SPLIT];
    high_equal_r   <= out_scaled[PRODUCT_W-1:SPLIT] == product[PRODUCT_W-1:SPLIT];
    low_greater_r  <= out_scaled[SPLIT-1:0] > product[SPLIT-1:0];
  end

  assign o_ratio_trip = decide_r[DECIDE_STAGES] && armed_r[DECIDE_STAGES] && !restart
                      && (high_greater_r || (high_equal_r && low_greater_r));

`ifndef SYNTHESIS
  logic [WINDOW_SUM_W-1:0] window_max;
  assign window_max = WINDOW_SUM_W'(1) << (32'(i_window_log2) + SAMPLE_POWER_W - 1);

  // verilog_format: off
  a_window_log2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_window_log2 >= WINDOW_LOG2_W'(WINDOW_LOG2_MIN)) && (i_window_log2 <= WINDOW_LOG2_W'(WINDOW_LOG2_MAX)))
  else $error("crb_protect_chain: window code %0d out of range", i_window_log2);

  a_count_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= last_index)
  else $error("crb_protect_chain: window count %0d beyond %0d", count_r, last_index);

  a_power_trip_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_power_trip |-> decide_r[1] && i_power_en)
  else $error("crb_protect_chain: power trip outside a decision");

  a_ratio_trip_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ratio_trip |-> decide_r[DECIDE_STAGES])
  else $error("crb_protect_chain: ratio trip outside a decision");

  a_one_decision_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_r[1] |-> !flags_r[ACC_STAGE].last)
  else $error("crb_protect_chain: two window ends one clock apart");

  a_window_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide_r[1] |-> (out_window_r <= window_max) && (in_window_r <= window_max))
  else $error("crb_protect_chain: window sum above W x 2^31");

  // trips and the input floor
  c_power_trip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_power_trip);

  c_ratio_trip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_ratio_trip);

  c_ratio_below_floor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decide_r[DECIDE_STAGES] && i_ratio_en && !armed_r[DECIDE_STAGES] && !restart);
  // verilog_format: on
`endif

endmodule
