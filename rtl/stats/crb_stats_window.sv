module crb_stats_window
  import crb_pkg::*;
  import crb_stats_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  crb_stream_t                         i_cfr_in [NUM_CHAINS],
    input  crb_stream_t                         i_dpd_in [NUM_CHAINS],
    input  crb_stream_t                         i_dpd_out[NUM_CHAINS],
    input  logic                                i_start,
    input  logic                                i_abort,
    input  logic           [   CHAIN_SEL_W-1:0] i_chain,
    input  crb_stats_tap_t                      i_tap,
    input  logic                                i_dl_only,
    input  logic           [      LENGTH_W-1:0] i_length,
    input  logic           [SAMPLE_POWER_W-1:0] i_thresh [NUM_THRESH],
    output logic                                o_busy,
    output logic                                o_done,
    output logic           [       COUNT_W-1:0] o_samples,
    output logic           [   POWER_SUM_W-1:0] o_power,
    output logic           [SAMPLE_POWER_W-1:0] o_peak,
    output logic           [       COUNT_W-1:0] o_ccdf   [NUM_THRESH]
);

  // flag stages, the last beat loads the results at the end of stage 5
  localparam int STAGES = POWER_LATENCY + 2;
  localparam int ACC_STAGE = POWER_LATENCY + 1;

  typedef struct packed {
    logic counted;
    logic first;
    logic last;
  } crb_beat_flags_t;

  // window settings, copied at the start
  logic                                 run_r;
  logic            [   CHAIN_SEL_W-1:0] chain_r;
  crb_stats_tap_t                       tap_r;
  logic                                 dl_only_r;
  logic            [      LENGTH_W-1:0] last_index_r;
  logic            [      LENGTH_W-1:0] count_r;
  logic            [SAMPLE_POWER_W-1:0] thresh_r       [NUM_THRESH];

  // beat at the port
  logic                                 command;
  logic                                 selected_valid;
  logic                                 selected_dl;
  crb_pair_t                            selected_pair;
  crb_beat_flags_t                      flags;
  crb_beat_flags_t                      flags_r        [  1:STAGES];
  logic                                 pending;

  // powers and compares
  logic            [SAMPLE_POWER_W-1:0] power          [     LANES];
  logic            [  PAIR_POWER_W-1:0] pair_sum_r;
  logic            [SAMPLE_POWER_W-1:0] pair_max_r;
  crb_event_t                           hits_r         [NUM_THRESH];

  // accumulators
  logic            [       COUNT_W-1:0] samples_r;
  logic            [    HALF_SUM_W-1:0] power_lo_r;
  logic            [    HALF_SUM_W-1:0] power_hi_r;
  logic                                 carry_r;
  logic            [      HALF_SUM_W:0] lo_sum;
  logic            [    HALF_SUM_W-1:0] hi_sum;
  logic            [SAMPLE_POWER_W-1:0] peak_r;
  logic            [       COUNT_W-1:0] ccdf_r         [NUM_THRESH];
  logic                                 load;

  // results
  logic            [       COUNT_W-1:0] samples_out_r;
  logic            [   POWER_SUM_W-1:0] power_out_r;
  logic            [SAMPLE_POWER_W-1:0] peak_out_r;
  logic            [       COUNT_W-1:0] ccdf_out_r     [NUM_THRESH];

  assign command = i_start || i_abort;

  // stream selection
  always_comb begin
    selected_valid = 1'b0;
    selected_dl    = 1'b0;
    selected_pair  = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (32'(chain_r) == c) begin
        case (tap_r)
          TAP_CFR_IN: begin
            selected_valid = i_cfr_in[c].valid;
            selected_dl    = i_cfr_in[c].dl;
            selected_pair  = i_cfr_in[c].sample;
          end
          TAP_CFR_OUT: begin
            selected_valid = i_dpd_in[c].valid;
            selected_dl    = i_dpd_in[c].dl;
            selected_pair  = i_dpd_in[c].sample;
          end
          TAP_DPD_OUT: begin
            selected_valid = i_dpd_out[c].valid;
            selected_dl    = i_dpd_out[c].dl;
            selected_pair  = i_dpd_out[c].sample;
          end
          default: ;
        endcase
      end
    end

    flags.counted = run_r && selected_valid && (selected_dl || !dl_only_r);
    flags.first = flags.counted && (count_r == '0);
    flags.last = flags.counted && (count_r == last_index_r);
  end

  // window control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      chain_r      <= '0;
      tap_r        <= TAP_CFR_IN;
      dl_only_r    <= 1'b0;
      last_index_r <= '0;
      count_r      <= '0;
    end else if (command) begin
      run_r        <= i_start;
      chain_r      <= i_chain;
      tap_r        <= i_tap;
      dl_only_r    <= i_dl_only;
      last_index_r <= i_length - LENGTH_W'(1);
      count_r      <= '0;
    end else if (flags.counted) begin
      count_r <= count_r + LENGTH_W'(1);
      if (flags.last) run_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      thresh_r <= i_thresh;
    end
  end

  // a start or abort drops every beat in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || command) begin
      for (int p = 1; p <= STAGES; p++) flags_r[p] <= '0;
    end else begin
      flags_r[1] <= flags;
      for (int p = 2; p <= STAGES; p++) flags_r[p] <= flags_r[p-1];
    end
  end

  always_comb begin
    pending = 1'b0;
    for (int p = 1; p <= STAGES; p++) begin
      if (flags_r[p].last) pending = 1'b1;
    end
  end

  assign o_busy = run_r || pending;

  // sample powers
  crb_stats_power u_power (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(command),
      .i_live (flags.counted),
      .i_pair (selected_pair),
      .o_power(power)
  );

  // thresholds, pair sum and pair peak
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_THRESH; j++) begin
      hits_r[j] <= '0;
      if (flags_r[POWER_LATENCY].counted) begin
        hits_r[j] <= crb_event_t'(power[0] >= thresh_r[j]) + crb_event_t'(power[1] >= thresh_r[j]);
      end
    end
    pair_sum_r <= PAIR_POWER_W'(power[0]) + PAIR_POWER_W'(power[1]);
    pair_max_r <= (power[0] > power[1]) ? power[0] : power[1];
  end

  // accumulate, restarting at the first beat of a window
  assign lo_sum = (flags_r[ACC_STAGE].first ? '0 : {1'b0, power_lo_r}) + pair_sum_r;
  assign hi_sum = power_hi_r + HALF_SUM_W'(carry_r);

  always_ff @(posedge i_clk) begin
    if (flags_r[ACC_STAGE].first) begin
      samples_r  <= LANES;
      power_hi_r <= '0;
      peak_r     <= pair_max_r;
      for (int j = 0; j < NUM_THRESH; j++) ccdf_r[j] <= COUNT_W'(hits_r[j]);
    end else begin
      if (flags_r[ACC_STAGE].counted) samples_r <= samples_r + LANES;
      power_hi_r <= hi_sum;
      if (pair_max_r > peak_r) peak_r <= pair_max_r;
      for (int j = 0; j < NUM_THRESH; j++) ccdf_r[j] <= ccdf_r[j] + COUNT_W'(hits_r[j]);
    end
    power_lo_r <= lo_sum[HALF_SUM_W-1:0];
    carry_r    <= lo_sum[HALF_SUM_W];
  end

  // results
  assign load = flags_r[STAGES].last && !command;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      samples_out_r <= '0;
      power_out_r   <= '0;
      peak_out_r    <= '0;
      for (int j = 0; j < NUM_THRESH; j++) ccdf_out_r[j] <= '0;
    end else if (load) begin
      samples_out_r <= samples_r;
      power_out_r   <= {hi_sum, power_lo_r};
      peak_out_r    <= peak_r;
      ccdf_out_r    <= ccdf_r;
    end
  end

  assign o_done    = load;
  assign o_samples = samples_out_r;
  assign o_power   = power_out_r;
  assign o_peak    = peak_out_r;
  assign o_ccdf    = ccdf_out_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_first_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flags.first || flags.last) |-> flags.counted)
  else $error("crb_stats_window: first or last flag on a beat that is not counted");

  a_load_samples :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> samples_r == 2 * (32'(last_index_r) + 1))
  else $error("crb_stats_window: window of %0d samples, length %0d", samples_r, last_index_r + 1);

  a_one_last_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flags.last |-> !pending)
  else $error("crb_stats_window: a window ended while the previous one was still in flight");

  a_idle_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flags.last && !command |=> !run_r)
  else $error("crb_stats_window: window still running after its last beat");

  a_length_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_length != '0)
  else $error("crb_stats_window: window started with length zero");
  // verilog_format: on
`endif

endmodule
