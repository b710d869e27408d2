module crb_stats
  import crb_pkg::*;
  import crb_ctrl_pkg::*;
  import crb_stats_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int NUM_CARRIERS = 4,
    parameter int NUM_STAGES   = 3
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  crb_stream_t  i_cfr_in   [NUM_CHAINS],
    input  crb_stream_t  i_dpd_in   [NUM_CHAINS],
    input  crb_stream_t  i_dpd_out  [NUM_CHAINS],
    input  crb_event_t   i_peak_det [NUM_CHAINS][  NUM_STAGES],
    input  crb_event_t   i_peak_drop[NUM_CHAINS][  NUM_STAGES],
    input  crb_duc_sat_t i_duc_sat  [NUM_CHAINS][NUM_CARRIERS],
    input  crb_reg_cmd_t i_reg_cmd,
    output crb_reg_rsp_t o_reg_rsp,
    output logic         o_irq
);

  localparam int INDEX_W = 2;
  localparam int THRESH_INDEX_W = $clog2(NUM_THRESH);
  localparam logic [LENGTH_W-1:0] LENGTH_RESET = 31'h0000_1000;

  localparam int STATS_REG_W = 4;

  typedef enum logic [STATS_REG_W-1:0] {
    STATS_NONE,
    STATS_CTRL,
    STATS_LENGTH,
    STATS_CMD,
    STATS_STATUS,
    STATS_IRQ_STATUS,
    STATS_IRQ_ENABLE,
    STATS_SAMPLES,
    STATS_POWER_LO,
    STATS_POWER_HI,
    STATS_PEAK,
    STATS_THRESH,
    STATS_CCDF,
    STATS_PEAK_COUNT,
    STATS_SAT_COUNT
  } crb_stats_reg_t;

  // settings
  logic           [   CHAIN_SEL_W-1:0] chain_r;
  crb_stats_tap_t                      tap_r;
  logic                                dl_only_r;
  logic           [      LENGTH_W-1:0] length_r;
  logic           [SAMPLE_POWER_W-1:0] thresh_r      [NUM_THRESH];
  logic                                done_r;
  logic                                done_enable_r;
  crb_reg_rsp_t                        rsp_r;

  // window results
  logic                                start;
  logic                                abort;
  logic                                busy;
  logic                                done;
  logic           [       COUNT_W-1:0] samples;
  logic           [   POWER_SUM_W-1:0] power_sum;
  logic           [SAMPLE_POWER_W-1:0] peak;
  logic           [       COUNT_W-1:0] ccdf          [NUM_THRESH];

  // registered events, clears and counters
  crb_event_t                          peak_event_r  [NUM_CHAINS] [  NUM_STAGES][NUM_PEAK_COUNTERS];
  crb_event_t                          sat_event_r   [NUM_CHAINS] [NUM_CARRIERS][ NUM_SAT_COUNTERS];
  crb_event_t                          peak_inc_r    [NUM_CHAINS] [  NUM_STAGES][NUM_PEAK_COUNTERS];
  crb_event_t                          sat_inc_r     [NUM_CHAINS] [NUM_CARRIERS][ NUM_SAT_COUNTERS];
  logic                                peak_clear_r  [NUM_CHAINS] [  NUM_STAGES][NUM_PEAK_COUNTERS];
  logic                                sat_clear_r   [NUM_CHAINS] [NUM_CARRIERS][ NUM_SAT_COUNTERS];
  logic           [       COUNT_W-1:0] peak_count    [NUM_CHAINS] [  NUM_STAGES][NUM_PEAK_COUNTERS];
  logic           [       COUNT_W-1:0] sat_count     [NUM_CHAINS] [NUM_CARRIERS][ NUM_SAT_COUNTERS];

  // addressed counter
  logic           [       COUNT_W-1:0] held_count;
  crb_event_t                          held_inc;
  logic                                held_clear;
  logic           [       COUNT_W-1:0] held_base;
  logic           [         COUNT_W:0] held_sum;
  logic           [       COUNT_W-1:0] count_value;

  // access decode
  crb_stats_reg_t                      kind;
  logic           [THRESH_INDEX_W-1:0] entry;
  logic           [       INDEX_W-1:0] chain;
  logic           [       INDEX_W-1:0] unit;
  logic           [       INDEX_W-1:0] sub;
  logic           [    APB_DATA_W-1:0] current;
  logic           [    APB_DATA_W-1:0] value;
  logic           [    APB_DATA_W-1:0] merged;
  logic                                range_bad;
  logic                                access_err;
  logic                                write_en;
  logic                                counter_clear;

  // address decode
  always_comb begin
    kind  = STATS_NONE;
    entry = i_reg_cmd.offset[5:2];
    chain = i_reg_cmd.offset[7:6];
    unit  = i_reg_cmd.offset[5:4];
    sub   = i_reg_cmd.offset[3:2];

    if (i_reg_cmd.offset[11:6] == 6'h00) begin
      case (i_reg_cmd.offset[5:2])
        4'h0: kind = STATS_CTRL;
        4'h1: kind = STATS_LENGTH;
        4'h2: kind = STATS_CMD;
        4'h3: kind = STATS_STATUS;
        4'h4: kind = STATS_IRQ_STATUS;
        4'h5: kind = STATS_IRQ_ENABLE;
        4'h8: kind = STATS_SAMPLES;
        4'h9: kind = STATS_POWER_LO;
        4'ha: kind = STATS_POWER_HI;
        4'hb: kind = STATS_PEAK;
        default: kind = STATS_NONE;
      endcase
    end else if (i_reg_cmd.offset[11:6] == 6'h01) begin
      kind = STATS_THRESH;
    end else if (i_reg_cmd.offset[11:6] == 6'h02) begin
      kind = STATS_CCDF;
    end else if (i_reg_cmd.offset[11:8] == 4'h1) begin
      if ((32'(chain) < NUM_CHAINS) && (32'(unit) < NUM_STAGES)
          && (32'(sub) < NUM_PEAK_COUNTERS)) begin
        kind = STATS_PEAK_COUNT;
      end
    end else if (i_reg_cmd.offset[11:8] == 4'h2) begin
      if ((32'(chain) < NUM_CHAINS) && (32'(unit) < NUM_CARRIERS)
          && (32'(sub) < NUM_SAT_COUNTERS)) begin
        kind = STATS_SAT_COUNT;
      end
    end
  end

  // image of the writable registers
  always_comb begin
    current = '0;
    case (kind)
      STATS_CTRL: current = {23'd0, dl_only_r, 2'd0, tap_r, 2'd0, chain_r};
      STATS_LENGTH: current = {1'b0, length_r};
      STATS_IRQ_ENABLE: current[0] = done_enable_r;
      STATS_THRESH: current = thresh_r[entry];
      default: current = '0;
    endcase
  end

  // The counter flops run one clock behind the registers, so a read returns the value that the
  // counter takes at the next edge.
  always_comb begin
    held_count = '0;
    held_inc   = '0;
    held_clear = 1'b0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        for (int n = 0; n < NUM_PEAK_COUNTERS; n++) begin
          if ((kind == STATS_PEAK_COUNT) && (32'(chain) == c) && (32'(unit) == s) && (32'(sub) == n)) begin
            held_count = peak_count[c][s][n];
            held_inc   = peak_inc_r[c][s][n];
            held_clear = peak_clear_r[c][s][n];
          end
        end
      end
      for (int k = 0; k < NUM_CARRIERS; k++) begin
        for (int n = 0; n < NUM_SAT_COUNTERS; n++) begin
          if ((kind == STATS_SAT_COUNT) && (32'(chain) == c) && (32'(unit) == k) && (32'(sub) == n)) begin
            held_count = sat_count[c][k][n];
            held_inc   = sat_inc_r[c][k][n];
            held_clear = sat_clear_r[c][k][n];
          end
        end
      end
    end

    held_base = held_clear ? '0 : held_count;
    held_sum = {1'b0, held_base} + (COUNT_W + 1)'(held_inc);
    count_value = held_sum[COUNT_W] ? '1 : held_sum[COUNT_W-1:0];
  end

  // read image of the addressed register
  always_comb begin
    value = current;
    case (kind)
      STATS_STATUS: value[0] = busy;
      STATS_IRQ_STATUS: value[0] = done_r;
      STATS_SAMPLES: value = samples;
      STATS_POWER_LO: value = power_sum[HALF_SUM_W-1:0];
      STATS_POWER_HI: value = power_sum[POWER_SUM_W-1:HALF_SUM_W];
      STATS_PEAK: value = peak;
      STATS_CCDF: value = ccdf[entry];
      STATS_PEAK_COUNT, STATS_SAT_COUNT: value = count_value;
      default: ;
    endcase
  end

  // write merge and range checks
  always_comb begin
    merged = apply_write(current, i_reg_cmd.wdata, i_reg_cmd.strb);
    case (kind)
      STATS_CTRL: range_bad = (32'(merged[1:0]) >= NUM_CHAINS) || (merged[5:4] == 2'd3);
      STATS_LENGTH: range_bad = (merged == '0) || merged[APB_DATA_W-1];
      default: range_bad = 1'b0;
    endcase
    access_err = (kind == STATS_NONE) || (i_reg_cmd.write && range_bad);
    write_en = i_reg_cmd.valid && i_reg_cmd.write && !access_err;

    start = write_en && (kind == STATS_CMD) && i_reg_cmd.strb[0] && i_reg_cmd.wdata[0];
    abort = write_en && (kind == STATS_CMD) && i_reg_cmd.strb[0] && i_reg_cmd.wdata[1] && !start;
  end

  // counter writes are never refused, so the clear leaves out the range checks
  assign counter_clear = i_reg_cmd.valid && i_reg_cmd.write
                         && ((kind == STATS_PEAK_COUNT) || (kind == STATS_SAT_COUNT));

  // register access response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.valid <= i_reg_cmd.valid;
      rsp_r.err   <= i_reg_cmd.valid && access_err;
      rsp_r.rdata <= (i_reg_cmd.valid && !i_reg_cmd.write && !access_err) ? value : '0;
    end
  end

  assign o_reg_rsp = rsp_r;

  // settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r   <= '0;
      tap_r     <= TAP_CFR_IN;
      dl_only_r <= 1'b0;
      length_r  <= LENGTH_RESET;
      for (int j = 0; j < NUM_THRESH; j++) thresh_r[j] <= '0;
    end else if (write_en) begin
      case (kind)
        STATS_CTRL: begin
          chain_r   <= merged[1:0];
          tap_r     <= crb_stats_tap_t'(merged[5:4]);
          dl_only_r <= merged[8];
        end
        STATS_LENGTH: length_r <= merged[LENGTH_W-1:0];
        STATS_THRESH: thresh_r[entry] <= merged;
        default: ;
      endcase
    end
  end

  // done interrupt, a load in the clearing clock survives the clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r        <= 1'b0;
      done_enable_r <= 1'b0;
    end else begin
      if (done) begin
        done_r <= 1'b1;
      end else if (write_en && (kind == STATS_IRQ_STATUS) && i_reg_cmd.wdata[0] && i_reg_cmd.strb[0]) begin
        done_r <= 1'b0;
      end
      if (write_en && (kind == STATS_IRQ_ENABLE)) done_enable_r <= merged[0];
    end
  end

  assign o_irq = done_r && done_enable_r;

  // window statistics
  crb_stats_window #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_window (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfr_in (i_cfr_in),
      .i_dpd_in (i_dpd_in),
      .i_dpd_out(i_dpd_out),
      .i_start  (start),
      .i_abort  (abort),
      .i_chain  (chain_r),
      .i_tap    (tap_r),
      .i_dl_only(dl_only_r),
      .i_length (length_r),
      .i_thresh (thresh_r),
      .o_busy   (busy),
      .o_done   (done),
      .o_samples(samples),
      .o_power  (power_sum),
      .o_peak   (peak),
      .o_ccdf   (ccdf)
  );

  // Events and clears reach the counters one clock late, so the command decode ends at a flop
  // next to each counter and not at its 32 bits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int s = 0; s < NUM_STAGES; s++) begin
          peak_event_r[c][s] <= '{default: '0};
          peak_inc_r[c][s]   <= '{default: '0};
          peak_clear_r[c][s] <= '{default: '0};
        end
        for (int k = 0; k < NUM_CARRIERS; k++) begin
          sat_event_r[c][k] <= '{default: '0};
          sat_inc_r[c][k]   <= '{default: '0};
          sat_clear_r[c][k] <= '{default: '0};
        end
      end
    end else begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        for (int s = 0; s < NUM_STAGES; s++) begin
          peak_event_r[c][s][PEAK_DET]   <= i_peak_det[c][s];
          peak_event_r[c][s][PEAK_ALLOC] <= i_peak_det[c][s] - i_peak_drop[c][s];
          peak_event_r[c][s][PEAK_DROP]  <= i_peak_drop[c][s];
          peak_inc_r[c][s]               <= peak_event_r[c][s];
          for (int n = 0; n < NUM_PEAK_COUNTERS; n++) begin
            peak_clear_r[c][s][n] <= counter_clear && (kind == STATS_PEAK_COUNT) && (32'(chain) == c)
                                     && (32'(unit) == s) && (32'(sub) == n);
          end
        end
        for (int k = 0; k < NUM_CARRIERS; k++) begin
          sat_event_r[c][k][SAT_GAIN]     <= i_duc_sat[c][k].gain;
          sat_event_r[c][k][SAT_HALFBAND] <= i_duc_sat[c][k].halfband;
          sat_event_r[c][k][SAT_INTERP]   <= i_duc_sat[c][k].interp;
          sat_inc_r[c][k]                 <= sat_event_r[c][k];
          for (int n = 0; n < NUM_SAT_COUNTERS; n++) begin
            sat_clear_r[c][k][n] <= counter_clear && (kind == STATS_SAT_COUNT) && (32'(chain) == c)
                                    && (32'(unit) == k) && (32'(sub) == n);
          end
        end
      end
    end
  end

  // counters
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
      for (genvar n = 0; n < NUM_PEAK_COUNTERS; n++) begin : g_peak
        crb_sat_counter #(
            .COUNT_W(COUNT_W)
        ) u_counter (
            .i_clk  (i_clk),
            .i_rst_n(i_rst_n),
            .i_clear(peak_clear_r[c][s][n]),
            .i_inc  (peak_inc_r[c][s][n]),
            .o_count(peak_count[c][s][n])
        );
      end
    end

    for (genvar k = 0; k < NUM_CARRIERS; k++) begin : g_carrier
      for (genvar n = 0; n < NUM_SAT_COUNTERS; n++) begin : g_sat
        crb_sat_counter #(
            .COUNT_W(COUNT_W)
        ) u_counter (
            .i_clk  (i_clk),
            .i_rst_n(i_rst_n),
            .i_clear(sat_clear_r[c][k][n]),
            .i_inc  (sat_inc_r[c][k][n]),
            .o_count(sat_count[c][k][n])
        );
      end
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  a_response_next_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.valid == $past(i_reg_cmd.valid))
  else $error("crb_stats: response not in the clock after its command");

  a_error_without_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.err |-> o_reg_rsp.rdata == '0)
  else $error("crb_stats: error response with read data");

  a_settings_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(chain_r) < NUM_CHAINS) && (tap_r != 2'd3) && (length_r != '0))
  else $error("crb_stats: setting out of range");

  a_start_abort_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(start && abort))
  else $error("crb_stats: start and abort in one clock");

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_check_chain
    for (genvar s = 0; s < NUM_STAGES; s++) begin : g_check_stage
      a_drop_within_detect :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peak_drop[c][s] <= i_peak_det[c][s])
      else $error("crb_stats: chain %0d stage %0d dropped %0d of %0d peaks", c, s,
                  i_peak_drop[c][s], i_peak_det[c][s]);
    end
  end
  // verilog_format: on
`endif

endmodule
