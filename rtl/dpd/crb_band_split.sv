module crb_band_split
  import crb_pkg::*;
  import crb_band_coef_pkg::*;
  import crb_band_pkg::*;
#(
    parameter int NUM_LANES = 2,
    parameter int MARK_W = 3
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_valid,
    input  logic         [MARK_W-1:0] i_mark,
    input  crb_iq_t                   i_sample[NUM_LANES],
    output logic                      o_valid,
    output logic         [MARK_W-1:0] o_mark,
    output crb_iq_t                   o_sample[NUM_LANES],
    output crb_band_iq_t              o_band_a[NUM_LANES],
    output crb_band_iq_t              o_band_b[NUM_LANES]
);

  localparam int LATENCY = band_split_latency(NUM_LANES);
  localparam int REACH = band_split_reach(NUM_LANES);
  localparam int PAD = band_split_pad(NUM_LANES);
  localparam int CENTER_BEAT = PAD + REACH;
  localparam int HISTORY_BEATS = CENTER_BEAT + REACH + 1;
  localparam int WINDOW = HISTORY_BEATS * NUM_LANES;
  localparam int CENTER = REACH * NUM_LANES;

  typedef struct packed {
    logic              valid;
    logic [MARK_W-1:0] mark;
  } mark_t;

  mark_t   mark_r    [    1:LATENCY];
  logic    out_valid;
  crb_iq_t history_r [HISTORY_BEATS] [NUM_LANES];
  crb_iq_t window    [       WINDOW];

  // markers, cleared by reset and flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int p = 1; p <= LATENCY; p++) begin
        mark_r[p] <= '0;
      end
    end else begin
      mark_r[1] <= '{valid: i_valid, mark: i_mark};
      for (int p = 2; p <= LATENCY; p++) begin
        mark_r[p] <= mark_r[p-1];
      end
    end
  end

  // the output stage takes the flush too, so no beat in flight leaves after it
  assign out_valid = mark_r[LATENCY-1].valid && i_rst_n && !i_flush;

  assign o_valid = mark_r[LATENCY].valid;
  assign o_mark = mark_r[LATENCY].mark;

  // sample history, newest beat first, with invalid and flushed samples as zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int h = 0; h < HISTORY_BEATS; h++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          history_r[h][l] <= '0;
        end
      end
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        history_r[0][l] <= i_valid ? i_sample[l] : '0;
      end
      for (int h = 1; h < HISTORY_BEATS; h++) begin
        history_r[h] <= history_r[h-1];
      end
    end
  end

  // window position 0 is the oldest sample
  for (genvar h = 0; h < HISTORY_BEATS; h++) begin : g_window
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_slot
      assign window[NUM_LANES*(HISTORY_BEATS-1-h)+l] = history_r[h][l];
    end
  end

  if (BAND_SPLIT_DELAY > REACH) begin : g_center_check
    $error("crb_band_split: the history ends before the centre sample reaches the split stage");
  end

  // one filter per lane and output rail. The rails take the centre sample from older history beats
  // instead of delaying it. The two differ only after a flush, whose beats leave as zero.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    crb_real_t      plus_q   [BAND_PAIRS];
    crb_real_t      minus_q  [BAND_PAIRS];
    crb_real_t      plus_i   [BAND_PAIRS];
    crb_real_t      minus_i  [BAND_PAIRS];
    crb_band_real_t band_a_i;
    crb_band_real_t band_a_q;
    crb_band_real_t band_b_i;
    crb_band_real_t band_b_q;
    crb_real_t      center_i;
    crb_real_t      center_q;

    // B_I takes minus the Hilbert sum of Q, B_Q the sum of I
    for (genvar m = 0; m < BAND_PAIRS; m++) begin : g_pair
      assign plus_q[m]  = window[CENTER+l+2*m+1].q;
      assign minus_q[m] = window[CENTER+l-2*m-1].q;
      assign plus_i[m]  = window[CENTER+l-2*m-1].i;
      assign minus_i[m] = window[CENTER+l+2*m+1].i;
    end

    crb_band_rail u_rail_i (
        .i_clk           (i_clk),
        .i_center_combine(window[CENTER+l-NUM_LANES*BAND_COMBINE_DELAY].i),
        .i_center_split  (window[CENTER+l-NUM_LANES*BAND_SPLIT_DELAY].i),
        .i_plus          (plus_q),
        .i_minus         (minus_q),
        .i_out_valid     (out_valid),
        .o_center        (center_i),
        .o_band_a        (band_a_i),
        .o_band_b        (band_b_i)
    );

    crb_band_rail u_rail_q (
        .i_clk           (i_clk),
        .i_center_combine(window[CENTER+l-NUM_LANES*BAND_COMBINE_DELAY].q),
        .i_center_split  (window[CENTER+l-NUM_LANES*BAND_SPLIT_DELAY].q),
        .i_plus          (plus_i),
        .i_minus         (minus_i),
        .i_out_valid     (out_valid),
        .o_center        (center_q),
        .o_band_a        (band_a_q),
        .o_band_b        (band_b_q)
    );

    assign o_sample[l] = '{i: center_i, q: center_q};
    assign o_band_a[l] = '{i: band_a_i, q: band_a_q};
    assign o_band_b[l] = '{i: band_b_i, q: band_b_q};
  end

  // verilog_format: off
`ifndef SYNTHESIS
  // input beats and markers of the last LATENCY clocks
  crb_iq_t             check_sample_r[LATENCY] [NUM_LANES];
  logic   [MARK_W-1:0] check_mark_r  [LATENCY];

  always_ff @(posedge i_clk) begin
    check_sample_r[0] <= i_sample;
    check_mark_r[0]   <= i_mark;
    for (int d = 1; d < LATENCY; d++) begin
      check_sample_r[d] <= check_sample_r[d-1];
      check_mark_r[d]   <= check_mark_r[d-1];
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_check
    a_halves_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> ((BAND_W + 1)'(o_band_a[l].i) + (BAND_W + 1)'(o_band_b[l].i)
                   == (BAND_W + 1)'(o_sample[l].i))
               && ((BAND_W + 1)'(o_band_a[l].q) + (BAND_W + 1)'(o_band_b[l].q)
                   == (BAND_W + 1)'(o_sample[l].q)))
    else $error("crb_band_split: lane %0d halves do not add up to the sample", l);

    a_sample_delay :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_sample[l] == check_sample_r[LATENCY-1][l])
    else $error("crb_band_split: lane %0d sample is not the input of LATENCY clocks before", l);

    a_idle_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_valid |-> (o_sample[l] == '0) && (o_band_a[l] == '0) && (o_band_b[l] == '0))
    else $error("crb_band_split: lane %0d carries data in an idle beat", l);
  end

  a_mark_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_mark == check_mark_r[LATENCY-1])
  else $error("crb_band_split: markers are not those of LATENCY clocks before");

  a_flush_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !o_valid)
  else $error("crb_band_split: a beat left after a flush");
`endif
  // verilog_format: on

endmodule
