module crb_cfr_peak_detect
  import crb_pkg::*;
  import crb_cfr_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_flush,
    input  crb_pair_t                        i_pair,
    input  logic          [CFR_WINDOW_W-1:0] i_window,
    input  logic                             i_cmp_valid,
    input  logic                             i_cmp_bypass,
    input  logic                             i_cmp_marker,
    input  logic          [CFR_THRESH_W-1:0] i_thresh,
    input  logic                             i_plan_inflight,
    output crb_cfr_peak_t                    o_peak,
    output logic          [CFR_THRESH_W-1:0] o_thresh,
    output logic          [ CFR_POWER_W-1:0] o_thresh_square
);

  localparam int WINDOW_DEPTH = CFR_BEST_OFFSET;
  localparam int POINT_DEPTH = CFR_CMP_OFFSET - CFR_HALFBAND_LATENCY;

  typedef logic [CFR_POWER_W-1:0] power_t;
  typedef logic [CFR_WINDOW_W-1:0] window_t;
  typedef logic [CFR_GROUP_W-1:0] group_t;
  typedef logic [CFR_WINDOW_W+1:0] span_t;

  // per-beat window length, clamped
  window_t window_clamped;
  window_t window_r[WINDOW_DEPTH];

  always_comb begin
    if (i_window < window_t'(CFR_WINDOW_MIN)) begin
      window_clamped = window_t'(CFR_WINDOW_MIN);
    end else if (i_window > window_t'(CFR_WINDOW_MAX)) begin
      window_clamped = window_t'(CFR_WINDOW_MAX);
    end else begin
      window_clamped = i_window;
    end
  end

  always_ff @(posedge i_clk) begin
    window_r[0] <= window_clamped;
    for (int d = 1; d < WINDOW_DEPTH; d++) begin
      window_r[d] <= window_r[d-1];
    end
  end

  // x2 interpolation
  crb_iq_t point[CFR_POINTS];

  crb_cfr_halfband u_halfband (
      .i_clk  (i_clk),
      .i_clear(i_flush || !i_rst_n),
      .i_pair (i_pair),
      .o_point(point)
  );

  // power of the four points
  typedef logic [CFR_POWER_W-2:0] square_t;
  typedef logic signed [CFR_POWER_W-1:0] product_t;

  square_t square_i_r[CFR_POINTS];
  square_t square_q_r[CFR_POINTS];
  power_t  power_r   [CFR_POINTS];
  power_t  power_d_r [CFR_POINTS];
  power_t  power_last_r;
  crb_iq_t point_r   [POINT_DEPTH] [CFR_POINTS];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < CFR_POINTS; k++) begin
      square_i_r[k] <= square_t'(product_t'(point[k].i) * product_t'(point[k].i));
      square_q_r[k] <= square_t'(product_t'(point[k].q) * product_t'(point[k].q));
      power_r[k]    <= power_t'(square_i_r[k]) + power_t'(square_q_r[k]);
      power_d_r[k]  <= power_r[k];
    end
    power_last_r <= power_d_r[CFR_POINTS-1];
  end

  always_ff @(posedge i_clk) begin
    point_r[0] <= point;
    for (int d = 1; d < POINT_DEPTH; d++) begin
      point_r[d] <= point_r[d-1];
    end
  end

  // active threshold, copied at the plan marker
  logic   [CFR_THRESH_W-1:0] thresh_shadow_r;
  power_t                    thresh_square_shadow_r;
  logic   [CFR_THRESH_W-1:0] thresh_active_r;
  power_t                    thresh_square_active_r;
  logic   [CFR_THRESH_W-1:0] thresh_use;
  power_t                    thresh_square_use;

  always_ff @(posedge i_clk) begin
    thresh_shadow_r        <= i_thresh;
    thresh_square_shadow_r <= thresh_shadow_r * thresh_shadow_r;
  end

  always_comb begin
    if (i_cmp_marker || (i_flush && i_plan_inflight)) begin
      thresh_use        = thresh_shadow_r;
      thresh_square_use = thresh_square_shadow_r;
    end else begin
      thresh_use        = thresh_active_r;
      thresh_square_use = thresh_square_active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thresh_active_r        <= CFR_THRESH_RESET;
      thresh_square_active_r <= CFR_THRESH_SQUARE_RESET;
    end else begin
      thresh_active_r        <= thresh_use;
      thresh_square_active_r <= thresh_square_use;
    end
  end

  assign o_thresh        = thresh_active_r;
  assign o_thresh_square = thresh_square_active_r;

  // local maxima above the threshold
  logic    [  CFR_POINTS-1:0] candidate;
  logic    [  CFR_POINTS-1:0] candidate_r;
  power_t                     cand_power_r  [CFR_POINTS];
  crb_iq_t                    cand_point_r  [CFR_POINTS];
  logic    [CFR_THRESH_W-1:0] cand_thresh_r;

  always_comb begin
    for (int k = 0; k < CFR_POINTS; k++) begin
      power_t previous;
      power_t next;
      previous = (k == 0) ? power_last_r : power_d_r[(k+CFR_POINTS-1)%CFR_POINTS];
      next = (k == CFR_POINTS - 1) ? power_r[0] : power_d_r[(k+1)%CFR_POINTS];
      candidate[k] = i_cmp_valid && !i_cmp_bypass
                   && (power_d_r[k] > thresh_square_use)
                   && (power_d_r[k] >= previous)
                   && (power_d_r[k] > next);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      candidate_r <= '0;
    end else begin
      candidate_r <= candidate;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_power_r  <= power_d_r;
    cand_point_r  <= point_r[POINT_DEPTH-1];
    cand_thresh_r <= thresh_use;
  end

  // best candidate of the beat
  crb_cfr_cand_t                   best_early;
  crb_cfr_cand_t                   best_late;
  crb_cfr_cand_t                   best;
  crb_cfr_cand_t                   best_r;
  logic          [CFR_POINT_W-1:0] first_point;
  span_t                           window_span;
  group_t                          span_beats;
  group_t                          span_beats_r;

  always_comb begin
    best_early.keep   = candidate_r[0] || candidate_r[1];
    best_early.lane   = 1'b0;
    best_early.power  = candidate_r[0] ? cand_power_r[0] : cand_power_r[1];
    best_early.point  = candidate_r[0] ? cand_point_r[0] : cand_point_r[1];
    best_early.thresh = cand_thresh_r;
    best_late.keep    = candidate_r[2] || candidate_r[3];
    best_late.lane    = 1'b1;
    best_late.power   = candidate_r[2] ? cand_power_r[2] : cand_power_r[3];
    best_late.point   = candidate_r[2] ? cand_point_r[2] : cand_point_r[3];
    best_late.thresh  = cand_thresh_r;

    if (best_early.keep && (!best_late.keep || (best_early.power >= best_late.power))) begin
      best = best_early;
    end else begin
      best = best_late;
    end

    first_point = '0;
    for (int k = CFR_POINTS - 1; k >= 0; k--) begin
      if (candidate_r[k]) begin
        first_point = CFR_POINT_W'(k);
      end
    end

    // window closes at the end of the beat holding its 2W-th point
    window_span = span_t'(first_point) + (span_t'(window_r[WINDOW_DEPTH-1]) << 1) - span_t'(1);
    span_beats  = group_t'(window_span >> CFR_POINT_W);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      best_r.keep <= 1'b0;
    end else begin
      best_r.keep <= best.keep;
    end
    best_r.lane   <= best.lane;
    best_r.power  <= best.power;
    best_r.point  <= best.point;
    best_r.thresh <= best.thresh;
    span_beats_r  <= span_beats;
  end

  // grouping window
  logic   window_open_r;
  group_t remain_r;
  group_t age_r;
  power_t group_power_r;
  logic   window_start;
  logic   window_active;
  logic   window_close;
  logic   better;
  group_t remain_now;
  group_t age_now;

  always_comb begin
    window_start  = !window_open_r && best_r.keep;
    window_active = window_open_r || window_start;
    remain_now    = window_start ? span_beats_r : remain_r;
    better        = best_r.keep && (window_start || (best_r.power > group_power_r));
    age_now       = better ? '0 : age_r + group_t'(1);
    window_close  = window_active && (remain_now == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      window_open_r <= 1'b0;
      remain_r      <= '0;
      age_r         <= '0;
    end else begin
      window_open_r <= window_active && !window_close;
      remain_r      <= window_close ? '0 : remain_now - group_t'(window_active);
      age_r         <= age_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (better) begin
      group_power_r <= best_r.power;
    end
  end

  // every beat waits out the longest window, and its window marks it on the way if chosen
  crb_cfr_cand_t                      line_r   [CFR_KEEP_DEPTH];
  logic          [CFR_KEEP_DEPTH-1:0] chosen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      chosen_r <= '0;
      for (int d = 0; d < CFR_KEEP_DEPTH; d++) begin
        line_r[d].keep <= 1'b0;
      end
    end else begin
      line_r[0].keep <= best_r.keep;
      chosen_r[0]    <= window_close && (age_now == '0);
      for (int d = 1; d < CFR_KEEP_DEPTH; d++) begin
        line_r[d].keep <= line_r[d-1].keep;
        chosen_r[d]    <= chosen_r[d-1] || (window_close && (age_now == group_t'(d)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    line_r[0].lane   <= best_r.lane;
    line_r[0].power  <= best_r.power;
    line_r[0].point  <= best_r.point;
    line_r[0].thresh <= best_r.thresh;
    for (int d = 1; d < CFR_KEEP_DEPTH; d++) begin
      line_r[d].lane   <= line_r[d-1].lane;
      line_r[d].power  <= line_r[d-1].power;
      line_r[d].point  <= line_r[d-1].point;
      line_r[d].thresh <= line_r[d-1].thresh;
    end
  end

  // excess of the chosen peak
  crb_cfr_excess u_excess (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_flush),
      .i_valid (chosen_r[CFR_KEEP_DEPTH-1]),
      .i_lane  (line_r[CFR_KEEP_DEPTH-1].lane),
      .i_power (line_r[CFR_KEEP_DEPTH-1].power),
      .i_point (line_r[CFR_KEEP_DEPTH-1].point),
      .i_thresh(line_r[CFR_KEEP_DEPTH-1].thresh),
      .o_peak  (o_peak)
  );

`ifndef SYNTHESIS
  localparam int CHECK_DEPTH = CFR_EXCESS_LATENCY + CFR_KEEP_DEPTH;

  // beat history for the latency check
  logic [CHECK_DEPTH-1:0] check_has_r;
  logic [CHECK_DEPTH-1:0] check_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      check_has_r <= '0;
    end else begin
      check_has_r <= {check_has_r[CHECK_DEPTH-2:0], best_r.keep};
    end
    check_lane_r <= {check_lane_r[CHECK_DEPTH-2:0], best_r.lane};
  end

  // a peak leaves a fixed number of clocks after its beat, from that beat's best candidate
  a_peak_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_peak.valid |-> (check_has_r[CHECK_DEPTH-1] && (o_peak.lane == check_lane_r[CHECK_DEPTH-1])));

  a_chosen_has_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chosen_r[CFR_KEEP_DEPTH-1] |-> line_r[CFR_KEEP_DEPTH-1].keep);

  a_window_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_open_r |-> ((remain_r < group_t'(CFR_GROUP_MAX)) && (age_r < group_t'(CFR_GROUP_MAX))));

  a_candidates_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(candidate_r[0] && candidate_r[1]) && !(candidate_r[1] && candidate_r[2])
    && !(candidate_r[2] && candidate_r[3]));
`endif

endmodule
