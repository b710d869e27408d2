module crb_cfr_stage
  import crb_pkg::*;
  import crb_cfr_pkg::*;
#(
    parameter int STAGE = 0,
    parameter int NUM_GENERATORS = 8,
    parameter bit CLIP = 1'b0
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_flush,
    input  crb_stream_t                      i_stream,
    output crb_stream_t                      o_stream,
    input  logic          [CFR_THRESH_W-1:0] i_thresh,
    input  crb_cfr_cfg_t                     i_cfg,
    input  logic                             i_plan_inflight,
    input  logic                             i_plan_lock,
    output logic                             o_plan_done,
    input  crb_mem_req_t                     i_mem_req,
    output crb_mem_rsp_t                     o_mem_rsp,
    output logic                             o_bank,
    output logic                             o_draining,
    output crb_event_t                       o_sat,
    output crb_event_t                       o_clip,
    output crb_event_t                       o_peak_det,
    output crb_event_t                       o_peak_drop,
    output logic                             o_drop_valid,
    output crb_drop_rec_t                    o_drop_rec
);

  localparam int LATENCY = CFR_OUT_OFFSET + 2 + (CLIP ? CFR_CLIP_LATENCY : 0);

  // input register, idle while invalid or flushed
  crb_pair_t                       pair_r;
  logic         [CFR_WINDOW_W-1:0] window_r;
  crb_cfr_ctl_t                    ctl_r       [CFR_CTL_DEPTH];
  logic                            out_valid;
  logic                            out_valid_r;
  logic                            out_sym_r;
  logic                            out_flip_r;
  logic                            out_dl_r;
  crb_pair_t                       out_sample;
  crb_event_t                      out_sat;
  crb_stream_t                     out_stream;

  always_ff @(posedge i_clk) begin
    pair_r   <= (i_stream.valid && !i_flush) ? i_stream.sample : '0;
    window_r <= i_cfg.window;
  end

  // per-beat control beside the samples
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int d = 0; d < CFR_CTL_DEPTH; d++) begin
        ctl_r[d] <= '0;
      end
    end else begin
      ctl_r[0].valid  <= i_stream.valid;
      ctl_r[0].sym    <= i_stream.sym;
      ctl_r[0].flip   <= i_stream.flip;
      ctl_r[0].dl     <= i_stream.dl;
      ctl_r[0].bypass <= i_cfg.bypass;
      for (int d = 1; d < CFR_CTL_DEPTH; d++) begin
        ctl_r[d] <= ctl_r[d-1];
      end
    end
  end

  // the output register takes the flush too, so no earlier beat follows a flush
  assign out_valid = ctl_r[CFR_OUT_OFFSET].valid && !i_flush && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
      out_sym_r   <= 1'b0;
      out_flip_r  <= 1'b0;
      out_dl_r    <= 1'b0;
    end else begin
      out_valid_r <= out_valid;
      out_sym_r   <= ctl_r[CFR_OUT_OFFSET].sym;
      out_flip_r  <= ctl_r[CFR_OUT_OFFSET].flip;
      out_dl_r    <= ctl_r[CFR_OUT_OFFSET].dl;
    end
  end

  // the cancellation unit registers the sample itself
  always_comb begin
    out_stream.valid  = out_valid_r;
    out_stream.sym    = out_sym_r;
    out_stream.flip   = out_flip_r;
    out_stream.dl     = out_dl_r;
    out_stream.sample = out_sample;
  end

  // peak detection
  crb_cfr_peak_t                    peak;
  logic          [CFR_THRESH_W-1:0] thresh_active;
  logic          [ CFR_POWER_W-1:0] thresh_square_active;

  crb_cfr_peak_detect u_detect (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_pair         (pair_r),
      .i_window       (window_r),
      .i_cmp_valid    (ctl_r[CFR_CMP_OFFSET].valid),
      .i_cmp_bypass   (ctl_r[CFR_CMP_OFFSET].bypass),
      .i_cmp_marker   (ctl_r[CFR_CMP_OFFSET].sym && ctl_r[CFR_CMP_OFFSET].flip),
      .i_thresh       (i_thresh),
      .i_plan_inflight(i_plan_inflight),
      .o_peak         (peak),
      .o_thresh       (thresh_active),
      .o_thresh_square(thresh_square_active)
  );

  // software access to the pulse banks
  crb_cfr_gen_write_t gen_write;

  crb_cfr_mem_port u_mem_port (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (i_mem_req),
      .o_rsp     (o_mem_rsp),
      .i_bank    (o_bank),
      .i_lock    (i_plan_lock),
      .i_draining(o_draining),
      .o_write   (gen_write)
  );

  // allocation, pulses and subtraction
  crb_cfr_cancel #(
      .STAGE         (STAGE),
      .NUM_GENERATORS(NUM_GENERATORS)
  ) u_cancel (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_pair         (pair_r),
      .i_alloc_valid  (ctl_r[CFR_ALLOC_OFFSET].valid),
      .i_alloc_marker (ctl_r[CFR_ALLOC_OFFSET].sym && ctl_r[CFR_ALLOC_OFFSET].flip),
      .i_sub_bypass   (ctl_r[CFR_SUB_OFFSET].bypass),
      .i_out_valid    (out_valid),
      .i_peak         (peak),
      .i_plan_inflight(i_plan_inflight),
      .i_write        (gen_write),
      .o_sample       (out_sample),
      .o_sat          (out_sat),
      .o_bank         (o_bank),
      .o_draining     (o_draining),
      .o_plan_done    (o_plan_done),
      .o_peak_det     (o_peak_det),
      .o_peak_drop    (o_peak_drop),
      .o_drop_valid   (o_drop_valid),
      .o_drop_rec     (o_drop_rec)
  );

  // output clip of the last stage
  logic [CFR_THRESH_W-1:0] thresh_beat;
  logic [ CFR_POWER_W-1:0] thresh_square_beat;

  if (CLIP) begin : g_clip
    // The clip needs the threshold each beat was compared with 65 clocks before. It keeps its own
    // copy and a queue of the thresholds of markers between the compare point and the clip. With
    // one stage in the chain, a plan re-armed at once can bring the next marker to the compare
    // point before the last one reaches the clip, so a single copy is not enough.
    logic                                    flush_r;
    logic                                    bypass_r;
    logic                                    marker_compared;
    logic                                    marker_at_clip;
    logic             [    CFR_THRESH_W-1:0] thresh_copy_r;
    logic             [     CFR_POWER_W-1:0] thresh_square_copy_r;
    logic             [    CFR_THRESH_W-1:0] queue_thresh_r       [CFR_CLIP_QUEUE_DEPTH];
    logic             [     CFR_POWER_W-1:0] queue_thresh_square_r[CFR_CLIP_QUEUE_DEPTH];
    logic             [CFR_CLIP_QUEUE_W-1:0] queue_count_r;
    logic             [CFR_CLIP_QUEUE_W-1:0] queue_slot;
    logic                                    apply;
    logic                                    clip_out_valid;
    crb_cfr_out_ctl_t                        out_ctl_r            [    CFR_CLIP_LATENCY];
    crb_pair_t                               clip_sample;
    logic             [           LANES-1:0] clipped;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flush_r <= 1'b0;
      end else begin
        flush_r <= i_flush;
      end
    end

    // the detector shows a marker's threshold in the clock after the marker's compare
    assign marker_compared = ctl_r[CFR_CMP_OFFSET+1].sym && ctl_r[CFR_CMP_OFFSET+1].flip;
    assign marker_at_clip  = out_stream.sym && out_stream.flip;

    always_comb begin
      if (flush_r) begin
        thresh_beat        = thresh_active;
        thresh_square_beat = thresh_square_active;
      end else if (marker_at_clip) begin
        thresh_beat        = queue_thresh_r[0];
        thresh_square_beat = queue_thresh_square_r[0];
      end else begin
        thresh_beat        = thresh_copy_r;
        thresh_square_beat = thresh_square_copy_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        thresh_copy_r        <= CFR_THRESH_RESET;
        thresh_square_copy_r <= CFR_THRESH_SQUARE_RESET;
      end else begin
        thresh_copy_r        <= thresh_beat;
        thresh_square_copy_r <= thresh_square_beat;
      end
    end

    // a flush removes every marker in flight
    assign queue_slot = queue_count_r - CFR_CLIP_QUEUE_W'(marker_at_clip);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        queue_count_r <= '0;
      end else begin
        queue_count_r <= queue_slot + CFR_CLIP_QUEUE_W'(marker_compared);
      end
    end

    always_ff @(posedge i_clk) begin
      if (marker_at_clip) begin
        for (int k = 0; k < CFR_CLIP_QUEUE_DEPTH - 1; k++) begin
          queue_thresh_r[k]        <= queue_thresh_r[k+1];
          queue_thresh_square_r[k] <= queue_thresh_square_r[k+1];
        end
      end
      for (int k = 0; k < CFR_CLIP_QUEUE_DEPTH; k++) begin
        if (marker_compared && (queue_slot == CFR_CLIP_QUEUE_W'(k))) begin
          queue_thresh_r[k]        <= thresh_active;
          queue_thresh_square_r[k] <= thresh_square_active;
        end
      end
    end

    // bypass of the beat leaving the cancellation
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        bypass_r <= 1'b0;
      end else begin
        bypass_r <= ctl_r[CFR_OUT_OFFSET].bypass;
      end
    end

    assign apply = out_stream.valid && !bypass_r;

    // stream control and saturation wait for the clip
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        for (int d = 0; d < CFR_CLIP_LATENCY; d++) begin
          out_ctl_r[d] <= '0;
        end
      end else begin
        out_ctl_r[0].valid <= out_stream.valid;
        out_ctl_r[0].sym   <= out_stream.sym;
        out_ctl_r[0].flip  <= out_stream.flip;
        out_ctl_r[0].dl    <= out_stream.dl;
        out_ctl_r[0].sat   <= out_sat;
        for (int d = 1; d < CFR_CLIP_LATENCY; d++) begin
          out_ctl_r[d] <= out_ctl_r[d-1];
        end
      end
    end

    assign clip_out_valid = out_ctl_r[CFR_CLIP_LATENCY-2].valid && !i_flush && i_rst_n;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      crb_cfr_clip u_clip (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_clear        (i_flush),
          .i_apply        (apply),
          .i_sample       (out_stream.sample[lane]),
          .i_thresh       (thresh_beat),
          .i_thresh_square(thresh_square_beat),
          .i_out_valid    (clip_out_valid),
          .o_sample       (clip_sample[lane]),
          .o_clipped      (clipped[lane])
      );
    end

    always_comb begin
      o_stream.valid  = out_ctl_r[CFR_CLIP_LATENCY-1].valid;
      o_stream.sym    = out_ctl_r[CFR_CLIP_LATENCY-1].sym;
      o_stream.flip   = out_ctl_r[CFR_CLIP_LATENCY-1].flip;
      o_stream.dl     = out_ctl_r[CFR_CLIP_LATENCY-1].dl;
      o_stream.sample = clip_sample;
      o_sat           = out_ctl_r[CFR_CLIP_LATENCY-1].sat;
      o_clip          = crb_event_t'(clipped[0]) + crb_event_t'(clipped[1]);
    end
  end else begin : g_no_clip
    logic unused_thresh;

    assign thresh_beat        = thresh_active;
    assign thresh_square_beat = thresh_square_active;
    assign unused_thresh      = ^{thresh_beat, thresh_square_beat};
    assign o_stream           = out_stream;
    assign o_sat              = out_sat;
    assign o_clip             = '0;
  end

`ifndef SYNTHESIS
  initial begin
    assert (STAGE >= 0 && STAGE < NUM_STAGES_MAX)
    else $fatal(1, "crb_cfr_stage: STAGE %0d out of range", STAGE);
    assert (NUM_GENERATORS >= 1 && NUM_GENERATORS <= NUM_GENERATORS_MAX)
    else $fatal(1, "crb_cfr_stage: NUM_GENERATORS %0d out of range", NUM_GENERATORS);
  end

  // every valid beat leaves exactly LATENCY clocks later
  logic [LATENCY-1:0] check_valid_r;
  logic [LATENCY-1:0] check_flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
      check_flush_r <= '0;
    end else begin
      check_valid_r <= {check_valid_r[LATENCY-2:0], i_stream.valid && !i_flush};
      check_flush_r <= {check_flush_r[LATENCY-2:0], i_flush};
    end
  end

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || (check_flush_r != '0))
    o_stream.valid == check_valid_r[LATENCY-1]);

  a_clip_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_clip != '0) |-> (o_stream.valid && (o_clip <= crb_event_t'(LANES))));

  // threshold each beat was compared with, the detector's active threshold one clock after the
  // beat's compare, carried down to the clip
  if (CLIP) begin : g_check_thresh
    localparam int THRESH_CHECK_DEPTH = CFR_OUT_OFFSET - CFR_CMP_OFFSET;

    logic [CFR_THRESH_W-1:0] check_thresh_r       [THRESH_CHECK_DEPTH];
    logic [ CFR_POWER_W-1:0] check_thresh_square_r[THRESH_CHECK_DEPTH];

    always_ff @(posedge i_clk) begin
      check_thresh_r[0]        <= thresh_active;
      check_thresh_square_r[0] <= thresh_square_active;
      for (int d = 1; d < THRESH_CHECK_DEPTH; d++) begin
        check_thresh_r[d]        <= check_thresh_r[d-1];
        check_thresh_square_r[d] <= check_thresh_square_r[d-1];
      end
    end

    a_clip_queue_filled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_clip.marker_at_clip |-> (g_clip.queue_count_r != '0));

    a_clip_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_clip.marker_compared |-> (32'(g_clip.queue_slot) < CFR_CLIP_QUEUE_DEPTH))
    else $error("crb_cfr_stage: more plan markers in flight than the clip can hold");

    a_clip_thresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r |-> ((thresh_beat == check_thresh_r[THRESH_CHECK_DEPTH-1])
                       && (thresh_square_beat == check_thresh_square_r[THRESH_CHECK_DEPTH-1])))
    else $error("crb_cfr_stage: clip threshold differs from the compared threshold");
  end
`endif

endmodule
