module crb_align
  import crb_pkg::*;
  import crb_adapt_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_start,
    input  crb_align_cfg_t i_cfg,
    output crb_cap_rd_t    o_rd,
    input  crb_cap_rdata_t i_rdata,
    output logic           o_busy,
    output logic           o_est_done,
    output crb_align_res_t o_res,
    input  logic           i_pass_req,
    output crb_fit_pair_t  o_pair
);

  // correlation passes of 16 lags, 1,024 words each after eight words of tx history
  localparam int PASS_LAGS = 16;
  localparam int PASSES = ALIGN_LAGS / PASS_LAGS;
  localparam int PASS_WARMUP = PASS_LAGS / LANES;
  localparam int PASS_READS = 1024 + PASS_WARMUP;
  localparam int PASS_W = $clog2(PASSES);
  localparam int READ_W = $clog2(PASS_READS);
  localparam int CORR_SUM_W = 44;
  localparam int CORR_OBS_BASE = 3576;
  localparam int CORR_TX_BASE = 3640;
  localparam int METRIC_W = 31;
  localparam int EXP_W = 6;

  // aligned stream, two priming words then 4,096 words of pairs
  localparam int STREAM_READS = FIT_PAIRS / LANES + 2;
  localparam int STREAM_TX_BASE = 2046;
  localparam int STREAM_OBS_BASE = 3967;
  localparam int CROSS_W = 46;
  localparam int POWER_SUM_W = 45;

  // schedule in clocks after the start request
  localparam int CYCLE_W = 15;
  localparam int FINE_START = 16544;
  localparam int GAIN_START = 16712;
  localparam int SOLVE_START = 20822;
  localparam int EST_CLOCKS = 21118;

  // refinement over the lag sums of SIDE lags on each side of the peak
  localparam int SIDE = 6;
  localparam int SPAN = 2 * SIDE + 1;
  localparam logic [ALIGN_LAG_W-1:0] REFINE_FIRST = ALIGN_LAG_W'(SIDE);
  localparam logic [ALIGN_LAG_W-1:0] REFINE_LAST = ALIGN_LAG_W'(ALIGN_LAGS - 1 - SIDE);
  localparam int DELAY_W = ALIGN_LAG_W + ALIGN_FRAC_W;

  typedef logic [CAP_WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [CAP_SAMPLE_ADDR_W-1:0] sample_addr_t;
  typedef logic [$clog2(STREAM_READS)-1:0] step_t;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_CORR,
    READ_GAIN,
    READ_PASS
  } read_t;

  // estimation control
  logic                                est_busy_r;
  logic                                est_valid_r;
  logic           [       CYCLE_W-1:0] cycle_r;
  logic                                accept_start;
  logic                                accept_pass;
  logic           [         RHO_W-1:0] rho_r;
  logic                                peak_clear;

  // buffer reads
  read_t                               read_r;
  logic           [        PASS_W-1:0] pass_r;
  logic           [        READ_W-1:0] word_r;
  step_t                               step_r;
  logic                                skip_r;
  logic                                rd_en_r;
  word_addr_t                          rd_obs_addr_r;
  word_addr_t                          rd_tx_addr_r;
  logic                                rd_corr_r;
  logic                                rd_add_r;
  logic                                rd_load_r;
  logic                                rd_last_r;
  logic                                rd_stream_r;
  logic                                rd_pairs_r;
  logic           [CAP_RD_LATENCY-1:0] data_corr_r;
  logic           [CAP_RD_LATENCY-1:0] data_add_r;
  logic           [CAP_RD_LATENCY-1:0] data_load_r;
  logic           [CAP_RD_LATENCY-1:0] data_last_r;
  logic           [CAP_RD_LATENCY-1:0] data_stream_r;
  logic           [CAP_RD_LATENCY-1:0] data_pairs_r;
  sample_addr_t                        first_tap;
  word_addr_t                          stream_obs_base_r;
  logic                                stream_odd_r;

  // correlation and peak
  logic signed    [    CORR_SUM_W-1:0] bank_re           [PASS_LAGS];
  logic signed    [    CORR_SUM_W-1:0] bank_im           [PASS_LAGS];
  logic                                bank_valid;
  logic           [   ALIGN_LAG_W-1:0] peak_lag;
  logic           [      METRIC_W-1:0] peak_metric       [        3];
  logic           [         EXP_W-1:0] peak_exp          [        3];
  logic signed    [    CORR_SUM_W-1:0] peak_sum_re       [     SPAN];
  logic signed    [    CORR_SUM_W-1:0] peak_sum_im       [     SPAN];
  logic                                fine_start;
  logic           [   ALIGN_LAG_W-1:0] fine_lag;
  logic           [  ALIGN_FRAC_W-1:0] fine_frac;
  logic                                fine_done;
  logic           [      METRIC_W-1:0] fine_metric       [        3];
  logic           [         EXP_W-1:0] fine_exp          [        3];
  logic           [       DELAY_W-1:0] fine_base;
  logic                                refine_phase_r;
  logic           [       DELAY_W-1:0] first_delay_r;
  logic                                refine_start;
  logic           [      METRIC_W-1:0] refine_metric     [        3];
  logic           [         EXP_W-1:0] refine_exp        [        3];
  logic                                refine_done;
  logic                                refine_skip;
  logic           [   ALIGN_LAG_W-1:0] delay_lag_r;
  logic           [  ALIGN_FRAC_W-1:0] delay_frac_r;
  logic                                delay_ready_r;

  // gain pass and solution
  crb_pair_t                           stream_obs;
  crb_pair_t                           stream_tx;
  logic                                stream_valid;
  logic                                gain_phase_r;
  logic signed    [       CROSS_W-1:0] cross_re;
  logic signed    [       CROSS_W-1:0] cross_im;
  logic           [   POWER_SUM_W-1:0] tx_power;
  logic           [   POWER_SUM_W-1:0] obs_power;
  logic           [       POWER_W-1:0] obs_peak;
  logic                                solve_start;
  crb_gain_t                           solve_gain;
  logic                                solve_gain_sat;
  logic                                solve_quality_low;
  logic           [      SAMPLE_W-1:0] solve_v_peak;
  logic                                solve_done;
  crb_align_res_t                      res_r;
  logic                                est_done_r;

  // pair stream
  logic                                pass_busy_r;
  logic           [   FIT_INDEX_W-2:0] pair_word_r;
  crb_iq_t                             serial_obs_r;
  crb_iq_t                             serial_tx_r;
  logic                                serial_valid_r;
  logic                                serial_first_r;
  logic                                serial_last_r;
  crb_iq_t                             hold_obs_r;
  crb_iq_t                             hold_tx_r;
  logic                                hold_pending_r;
  logic                                hold_last_r;
  crb_fit_pair_t                       pair;

  assign accept_start = i_start && !o_busy;
  assign accept_pass  = i_pass_req && !i_start && !o_busy && est_valid_r;

  // estimation schedule
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_busy_r   <= 1'b0;
      est_valid_r  <= 1'b0;
      cycle_r      <= '0;
      gain_phase_r <= 1'b0;
    end else begin
      if (accept_start) begin
        est_busy_r   <= 1'b1;
        est_valid_r  <= 1'b0;
        cycle_r      <= CYCLE_W'(1);
        gain_phase_r <= 1'b0;
      end else if (est_busy_r) begin
        cycle_r <= cycle_r + 1'b1;
        if (cycle_r == CYCLE_W'(GAIN_START - 1)) begin
          gain_phase_r <= 1'b1;
        end
        if (cycle_r == CYCLE_W'(EST_CLOCKS)) begin
          est_busy_r   <= 1'b0;
          est_valid_r  <= 1'b1;
          gain_phase_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_start) begin
      rho_r <= i_cfg.rho;
    end
  end

  assign peak_clear  = accept_start;
  assign fine_start  = (est_busy_r && cycle_r == CYCLE_W'(FINE_START)) || refine_done;
  assign solve_start = est_busy_r && cycle_r == CYCLE_W'(SOLVE_START);

  // read sequencer, o_rd is loaded one clock ahead of its use
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r      <= READ_IDLE;
      pass_r      <= '0;
      word_r      <= '0;
      step_r      <= '0;
      skip_r      <= 1'b0;
      rd_en_r     <= 1'b0;
      rd_corr_r   <= 1'b0;
      rd_stream_r <= 1'b0;
    end else begin
      rd_en_r     <= 1'b0;
      rd_corr_r   <= 1'b0;
      rd_stream_r <= 1'b0;
      case (read_r)
        READ_IDLE: begin
          pass_r <= '0;
          word_r <= '0;
          step_r <= '0;
          skip_r <= 1'b0;
          if (accept_start) begin
            read_r    <= READ_CORR;
            rd_en_r   <= 1'b1;
            rd_corr_r <= 1'b1;
            word_r    <= READ_W'(1);
          end else if (est_busy_r && cycle_r == CYCLE_W'(GAIN_START - 1)) begin
            read_r      <= READ_GAIN;
            rd_en_r     <= 1'b1;
            rd_stream_r <= 1'b1;
            step_r      <= step_t'(1);
          end else if (accept_pass) begin
            read_r      <= READ_PASS;
            rd_en_r     <= 1'b1;
            rd_stream_r <= 1'b1;
            step_r      <= step_t'(1);
            skip_r      <= 1'b1;
          end
        end
        READ_CORR: begin
          rd_en_r   <= 1'b1;
          rd_corr_r <= 1'b1;
          if (word_r == READ_W'(PASS_READS - 1)) begin
            word_r <= '0;
            pass_r <= pass_r + 1'b1;
          end else begin
            word_r <= word_r + 1'b1;
          end
          if (pass_r == PASS_W'(PASSES - 1) && word_r == READ_W'(PASS_READS - 1)) begin
            read_r <= READ_IDLE;
          end
        end
        default: begin
          skip_r <= (read_r == READ_PASS) && !skip_r;
          if (!skip_r) begin
            rd_en_r     <= 1'b1;
            rd_stream_r <= 1'b1;
            step_r      <= step_r + 1'b1;
            if (step_r == step_t'(STREAM_READS)) begin
              read_r      <= READ_IDLE;
              rd_en_r     <= 1'b0;
              rd_stream_r <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  // addresses and data flags of the next read
  always_ff @(posedge i_clk) begin
    if (read_r == READ_CORR || accept_start) begin
      rd_obs_addr_r <= word_addr_t'(CORR_OBS_BASE) + word_addr_t'(word_r);
      rd_tx_addr_r  <= word_addr_t'(CORR_TX_BASE) - word_addr_t'({pass_r, 3'b000}) + word_addr_t'(word_r);
    end else begin
      rd_obs_addr_r <= stream_obs_base_r + word_addr_t'(step_r);
      rd_tx_addr_r  <= word_addr_t'(STREAM_TX_BASE) + word_addr_t'(step_r);
    end
    if (accept_start) begin
      rd_obs_addr_r <= word_addr_t'(CORR_OBS_BASE);
      rd_tx_addr_r  <= word_addr_t'(CORR_TX_BASE);
    end else if (read_r == READ_IDLE) begin
      rd_obs_addr_r <= stream_obs_base_r;
      rd_tx_addr_r  <= word_addr_t'(STREAM_TX_BASE);
    end
    rd_add_r   <= word_r >= READ_W'(PASS_WARMUP);
    rd_load_r  <= word_r == READ_W'(PASS_WARMUP);
    rd_last_r  <= word_r == READ_W'(PASS_READS - 1);
    rd_pairs_r <= step_r >= step_t'(2);
    if (read_r == READ_IDLE) begin
      rd_add_r   <= 1'b0;
      rd_load_r  <= 1'b0;
      rd_last_r  <= 1'b0;
      rd_pairs_r <= 1'b0;
    end
  end

  assign o_rd.en       = rd_en_r;
  assign o_rd.obs_addr = rd_obs_addr_r;
  assign o_rd.tx_addr  = rd_tx_addr_r;

  // flags of the data CAP_RD_LATENCY clocks later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_corr_r   <= '0;
      data_stream_r <= '0;
    end else begin
      data_corr_r   <= {data_corr_r[CAP_RD_LATENCY-2:0], rd_corr_r};
      data_stream_r <= {data_stream_r[CAP_RD_LATENCY-2:0], rd_stream_r};
    end
  end

  always_ff @(posedge i_clk) begin
    data_add_r   <= {data_add_r[CAP_RD_LATENCY-2:0], rd_add_r};
    data_load_r  <= {data_load_r[CAP_RD_LATENCY-2:0], rd_load_r};
    data_last_r  <= {data_last_r[CAP_RD_LATENCY-2:0], rd_last_r};
    data_pairs_r <= {data_pairs_r[CAP_RD_LATENCY-2:0], rd_pairs_r};
  end

  // coarse lag
  crb_align_corr #(
      .LAGS  (PASS_LAGS),
      .CORR_W(CORR_SUM_W)
  ) u_corr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rdata(i_rdata),
      .i_valid(data_corr_r[CAP_RD_LATENCY-1]),
      .i_add  (data_add_r[CAP_RD_LATENCY-1]),
      .i_load (data_load_r[CAP_RD_LATENCY-1]),
      .i_last (data_last_r[CAP_RD_LATENCY-1]),
      .o_re   (bank_re),
      .o_im   (bank_im),
      .o_valid(bank_valid)
  );

  crb_align_peak #(
      .LAGS  (PASS_LAGS),
      .CORR_W(CORR_SUM_W),
      .MAG_W ((METRIC_W - 1) / 2),
      .EXP_W (EXP_W),
      .SIDE  (SIDE)
  ) u_peak (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (peak_clear),
      .i_re    (bank_re),
      .i_im    (bank_im),
      .i_valid (bank_valid),
      .o_lag   (peak_lag),
      .o_metric(peak_metric),
      .o_exp   (peak_exp),
      .o_sum_re(peak_sum_re),
      .o_sum_im(peak_sum_im)
  );

  // fine delay, first from the lags around the peak, then from the refined points
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refine_phase_r <= 1'b0;
      delay_ready_r  <= 1'b0;
    end else if (accept_start) begin
      refine_phase_r <= 1'b0;
      delay_ready_r  <= 1'b0;
    end else if (fine_done) begin
      refine_phase_r <= 1'b1;
      delay_ready_r  <= refine_phase_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fine_done && !refine_phase_r) begin
      first_delay_r <= {fine_lag, fine_frac};
    end
  end

  assign refine_start = fine_done && !refine_phase_r;
  assign refine_skip  = peak_lag < REFINE_FIRST || peak_lag > REFINE_LAST;
  assign fine_base    = refine_phase_r ? first_delay_r : {peak_lag, ALIGN_FRAC_W'(0)};
  assign fine_metric  = refine_phase_r ? refine_metric : peak_metric;
  assign fine_exp     = refine_phase_r ? refine_exp : peak_exp;

  crb_align_refine #(
      .CORR_W(CORR_SUM_W),
      .SIDE  (SIDE),
      .MAG_W ((METRIC_W - 1) / 2),
      .EXP_W (EXP_W)
  ) u_refine (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (refine_start),
      .i_peak  (peak_lag),
      .i_delay (first_delay_r),
      .i_sum_re(peak_sum_re),
      .i_sum_im(peak_sum_im),
      .o_metric(refine_metric),
      .o_exp   (refine_exp),
      .o_done  (refine_done)
  );

  crb_align_fine #(
      .METRIC_W(METRIC_W),
      .EXP_W   (EXP_W)
  ) u_fine (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (fine_start),
      .i_refine(refine_phase_r),
      .i_peak  (peak_lag),
      .i_base  (fine_base),
      .i_metric(fine_metric),
      .i_exp   (fine_exp),
      .o_lag   (fine_lag),
      .o_frac  (fine_frac),
      .o_done  (fine_done)
  );

  // refined delay, or the first one near the ends of the lag range
  always_ff @(posedge i_clk) begin
    if (fine_done && refine_phase_r) begin
      if (refine_skip) begin
        {delay_lag_r, delay_frac_r} <= first_delay_r;
      end else begin
        {delay_lag_r, delay_frac_r} <= {fine_lag, fine_frac};
      end
    end
  end

  assign first_tap = sample_addr_t'(STREAM_OBS_BASE) + sample_addr_t'(delay_lag_r);

  always_ff @(posedge i_clk) begin
    if (delay_ready_r) begin
      stream_obs_base_r <= first_tap[CAP_SAMPLE_ADDR_W-1:1];
      stream_odd_r      <= first_tap[0];
    end
  end

  // aligned observation
  crb_align_stream u_stream (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rdata(i_rdata),
      .i_shift(data_stream_r[CAP_RD_LATENCY-1]),
      .i_valid(data_stream_r[CAP_RD_LATENCY-1] && data_pairs_r[CAP_RD_LATENCY-1]),
      .i_odd  (stream_odd_r),
      .i_frac (delay_frac_r),
      .o_obs  (stream_obs),
      .o_tx   (stream_tx),
      .o_valid(stream_valid)
  );

  // loop gain, quality and peak bound
  crb_align_gain_sum #(
      .CROSS_W    (CROSS_W),
      .POWER_SUM_W(POWER_SUM_W)
  ) u_gain_sum (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (accept_start),
      .i_obs      (stream_obs),
      .i_tx       (stream_tx),
      .i_valid    (stream_valid && gain_phase_r),
      .o_cross_re (cross_re),
      .o_cross_im (cross_im),
      .o_tx_power (tx_power),
      .o_obs_power(obs_power),
      .o_obs_peak (obs_peak)
  );

  crb_align_solve #(
      .CROSS_W    (CROSS_W),
      .POWER_SUM_W(POWER_SUM_W)
  ) u_solve (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (solve_start),
      .i_rho        (rho_r),
      .i_cross_re   (cross_re),
      .i_cross_im   (cross_im),
      .i_tx_power   (tx_power),
      .i_obs_power  (obs_power),
      .i_obs_peak   (obs_peak),
      .o_gain       (solve_gain),
      .o_gain_sat   (solve_gain_sat),
      .o_quality_low(solve_quality_low),
      .o_v_peak     (solve_v_peak),
      .o_done       (solve_done)
  );

  // estimates
  always_ff @(posedge i_clk) begin
    if (solve_done) begin
      res_r.lag         <= delay_lag_r;
      res_r.frac        <= delay_frac_r;
      res_r.gain_inv    <= solve_gain;
      res_r.gain_sat    <= solve_gain_sat;
      res_r.quality_low <= solve_quality_low;
      res_r.lag_edge    <= (peak_lag == '0) || (peak_lag == '1);
      res_r.v_peak      <= solve_v_peak;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_done_r <= 1'b0;
    end else begin
      est_done_r <= solve_done;
    end
  end

  // two lanes per word to one pair per clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_busy_r    <= 1'b0;
      pair_word_r    <= '0;
      serial_valid_r <= 1'b0;
      hold_pending_r <= 1'b0;
    end else begin
      if (accept_pass) begin
        pass_busy_r <= 1'b1;
        pair_word_r <= '0;
      end else if (pair.valid && pair.last) begin
        pass_busy_r <= 1'b0;
      end
      serial_valid_r <= 1'b0;
      hold_pending_r <= 1'b0;
      if (stream_valid && pass_busy_r) begin
        serial_valid_r <= 1'b1;
        hold_pending_r <= 1'b1;
        pair_word_r    <= pair_word_r + 1'b1;
      end else if (hold_pending_r) begin
        serial_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_valid && pass_busy_r) begin
      serial_obs_r   <= stream_obs[0];
      serial_tx_r    <= stream_tx[0];
      serial_first_r <= pair_word_r == '0;
      serial_last_r  <= 1'b0;
      hold_obs_r     <= stream_obs[1];
      hold_tx_r      <= stream_tx[1];
      hold_last_r    <= pair_word_r == '1;
    end else begin
      serial_obs_r   <= hold_obs_r;
      serial_tx_r    <= hold_tx_r;
      serial_first_r <= 1'b0;
      serial_last_r  <= hold_last_r;
    end
  end

  crb_align_apply u_apply (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_gain (res_r.gain_inv),
      .i_obs  (serial_obs_r),
      .i_tx   (serial_tx_r),
      .i_valid(serial_valid_r),
      .i_first(serial_first_r),
      .i_last (serial_last_r),
      .o_pair (pair)
  );

  assign o_pair     = pair;
  assign o_res      = res_r;
  assign o_est_done = est_done_r;
  assign o_busy     = est_busy_r || pass_busy_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("crb_align: start request while busy");

  a_pass_request_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_req |-> !i_start && !o_busy && est_valid_r)
  else $error("crb_align: pass request while busy, with a start or before the estimates");

  a_reads_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd.en |-> o_busy)
  else $error("crb_align: buffer read outside an estimation or a pass");

  a_read_purpose :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_corr_r || rd_stream_r) |-> rd_en_r && !(rd_corr_r && rd_stream_r))
  else $error("crb_align: correlation or stream flag without exactly one buffer read");

  a_estimation_clocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_start |-> ##EST_CLOCKS o_est_done)
  else $error("crb_align: estimates not done after %0d clocks", EST_CLOCKS);

  a_estimates_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_est_done |=> $stable(o_res) || o_est_done)
  else $error("crb_align: estimates changed outside est_done");

  a_pass_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pair.valid && o_pair.first |-> ##(FIT_PAIRS - 1) o_pair.valid && o_pair.last)
  else $error("crb_align: pass without its last pair after %0d clocks", FIT_PAIRS - 1);

  a_pairs_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pair.valid && !o_pair.last |=> o_pair.valid && !o_pair.first)
  else $error("crb_align: gap in a pass");

  a_pass_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_pass |-> ##18 o_pair.valid && o_pair.first)
  else $error("crb_align: first pair not 18 clocks after the request");

  a_delay_before_gain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) est_busy_r && cycle_r == CYCLE_W'(GAIN_START - 2) |-> delay_ready_r)
  else $error("crb_align: refined delay not ready before the gain pass");

  a_refine_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refine_done |-> refine_phase_r && !delay_ready_r)
  else $error("crb_align: refinement done outside its phase");

  a_two_vertices :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fine_done && refine_phase_r |-> !delay_ready_r)
  else $error("crb_align: more than two vertex runs in one estimation");

  a_no_pass_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(est_busy_r && pass_busy_r))
  else $error("crb_align: pass during an estimation");

  c_refine_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fine_done && refine_phase_r && refine_skip);

  c_refine_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fine_done && refine_phase_r && !refine_skip && u_fine.limit_r && !u_fine.flat_r);

  c_refine_hollow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fine_done && refine_phase_r && !refine_skip && u_fine.flat_r);
  // verilog_format: on
`endif

endmodule
