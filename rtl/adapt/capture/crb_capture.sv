module crb_capture
  import crb_pkg::*;
  import crb_adapt_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_bus_rst_n,
    input  logic                             i_start,
    input  logic           [CHAIN_IDX_W-1:0] i_chain,
    input  crb_cap_cfg_t                     i_cfg,
    input  crb_stream_t                      i_dpd_out      [NUM_CHAINS],
    input  logic                             i_gate_open    [NUM_CHAINS],
    input  logic           [CHAIN_IDX_W-1:0] i_obs_chain_sel,
    input  logic           [     2*IQ_W-1:0] i_obs_tdata,
    input  logic                             i_obs_tvalid,
    output logic                             o_obs_tready,
    output logic                             o_busy,
    output logic                             o_done,
    output crb_cap_meas_t                    o_meas,
    input  logic                             i_own,
    input  crb_cap_rd_t                      i_rd,
    output crb_cap_rdata_t                   o_rdata,
    input  crb_cap_req_t                     i_cap_req,
    output crb_mem_rsp_t                     o_cap_rsp
);

  localparam int COUNT_W = 16;
  localparam int TICK_W = CAP_SAMPLE_ADDR_W;
  localparam int MEAS_LATENCY = 4;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [TICK_W-1:0] WINDOW_LAST = TICK_W'(CAP_WORDS - 1);

  localparam int STATE_W = 2;

  typedef enum logic [STATE_W-1:0] {
    IDLE,
    WAIT,
    RUN
  } state_t;

  typedef logic [CAP_WORD_ADDR_W-1:0] word_addr_t;

  state_t                             state_r;
  logic         [    CHAIN_IDX_W-1:0] chain_r;
  crb_cap_cfg_t                       cfg_r;
  logic         [         TICK_W-1:0] tick_r;
  logic         [         TICK_W-1:0] obs_last_r;
  logic         [         TICK_W-1:0] end_tick_r;
  logic                               done_r;
  logic                               tready_r;

  logic         [    CHAIN_IDX_W-1:0] sel_prev_r;
  logic         [        COUNT_W-1:0] settle_r;
  logic         [        COUNT_W-1:0] dl_run_r         [NUM_CHAINS];
  logic                               sel_changed;
  logic                               ready_to_start;

  crb_stream_t                        tx_stream;
  logic                               tx_gate;
  logic         [        COUNT_W-1:0] tx_dl_run;
  logic                               unused_markers;
  logic                               tx_window;
  logic                               obs_window;
  logic                               gate_window;
  logic                               watch_window;
  logic                               writing;

  logic                               uplink_r;
  logic                               gap_r;
  logic                               moved_r;
  logic                               gate_closed_r;

  logic         [     CAP_WORD_W-1:0] tx_word_r;
  logic         [     CAP_WORD_W-1:0] obs_word_r;
  logic                               tx_write_r;
  logic                               obs_write_r;
  word_addr_t                         tx_write_addr_r;
  word_addr_t                         obs_write_addr_r;

  logic                               mem_read;
  logic                               tx_en;
  logic                               obs_en;
  word_addr_t                         tx_addr;
  word_addr_t                         obs_addr;
  logic         [     CAP_WORD_W-1:0] tx_ram_rdata;
  logic         [     CAP_WORD_W-1:0] obs_ram_rdata;
  logic         [     CAP_WORD_W-1:0] tx_rdata_r;
  logic         [     CAP_WORD_W-1:0] obs_rdata_r;

  logic         [MEM_RSP_LATENCY-1:0] rsp_valid_r;
  logic         [MEM_RSP_LATENCY-2:0] rsp_err_r;
  logic         [ CAP_RD_LATENCY-1:0] rsp_obs_r;
  logic         [ CAP_RD_LATENCY-1:0] rsp_half_r;
  logic         [     CAP_WORD_W-1:0] rsp_word;
  logic         [           IQ_W-1:0] rsp_sample_r;
  crb_mem_rsp_t                       rsp_r;

  logic                               meas_clear;
  logic         [    CAP_COUNT_W-1:0] clip_count;
  logic         [        POWER_W-1:0] tx_power;
  logic         [        POWER_W-1:0] obs_power;
  logic         [        POWER_W-1:0] obs_peak;

  // settling and downlink counters
  assign sel_changed = i_obs_chain_sel != sel_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_prev_r <= '0;
      settle_r   <= '0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        dl_run_r[c] <= '0;
      end
    end else begin
      sel_prev_r <= i_obs_chain_sel;
      if (sel_changed) begin
        settle_r <= '0;
      end else if (settle_r != COUNT_MAX) begin
        settle_r <= settle_r + 1'b1;
      end
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (!i_dpd_out[c].dl) begin
          dl_run_r[c] <= '0;
        end else if (dl_run_r[c] != COUNT_MAX) begin
          dl_run_r[c] <= dl_run_r[c] + 1'b1;
        end
      end
    end
  end

  // selected chain
  always_comb begin
    tx_stream = STREAM_IDLE;
    tx_gate   = 1'b0;
    tx_dl_run = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (32'(chain_r) == c) begin
        tx_stream = i_dpd_out[c];
        tx_gate   = i_gate_open[c];
        tx_dl_run = dl_run_r[c];
      end
    end
  end

  assign ready_to_start = (settle_r >= cfg_r.holdoff) && (tx_dl_run >= cfg_r.lead_in);

  // capture control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
      tick_r  <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        IDLE: begin
          if (i_start) begin
            state_r <= WAIT;
          end
        end
        WAIT: begin
          if (ready_to_start) begin
            state_r <= RUN;
            tick_r  <= '0;
          end
        end
        default: begin
          tick_r <= tick_r + 1'b1;
          if (tick_r == obs_last_r) begin
            done_r <= 1'b1;
          end
          if (tick_r == end_tick_r) begin
            state_r <= IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == IDLE && i_start) begin
      chain_r    <= i_chain;
      cfg_r      <= i_cfg;
      obs_last_r <= TICK_W'(i_cfg.obs_delay) + WINDOW_LAST;
      end_tick_r <= TICK_W'(i_cfg.obs_delay) + WINDOW_LAST + TICK_W'(MEAS_LATENCY + 1);
    end
  end

  // windows of the current clock
  assign unused_markers = ^{tx_stream.valid, tx_stream.sym, tx_stream.flip};
  assign tx_window = (state_r == RUN) && (tick_r <= WINDOW_LAST);
  assign obs_window = (state_r == RUN) && (tick_r >= TICK_W'(cfg_r.obs_delay)) && (tick_r <= obs_last_r);
  assign gate_window = (state_r == RUN) && (tick_r <= obs_last_r);
  assign watch_window = (state_r == WAIT) || gate_window;
  assign writing = (state_r == WAIT) || gate_window || obs_write_r;

  // window flags
  assign meas_clear = (state_r == IDLE) && i_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || meas_clear) begin
      uplink_r      <= 1'b0;
      gap_r         <= 1'b0;
      moved_r       <= 1'b0;
      gate_closed_r <= 1'b0;
    end else begin
      if (tx_window && !tx_stream.dl) begin
        uplink_r <= 1'b1;
      end
      if (obs_window && !i_obs_tvalid) begin
        gap_r <= 1'b1;
      end
      if (watch_window && sel_changed) begin
        moved_r <= 1'b1;
      end
      if (gate_window && !tx_gate) begin
        gate_closed_r <= 1'b1;
      end
    end
  end

  // buffer writes, one clock after the port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_write_r  <= 1'b0;
      obs_write_r <= 1'b0;
    end else begin
      tx_write_r  <= tx_window;
      obs_write_r <= obs_window;
    end
  end

  always_ff @(posedge i_clk) begin
    tx_word_r        <= tx_stream.sample;
    obs_word_r       <= i_obs_tvalid ? i_obs_tdata : '0;
    tx_write_addr_r  <= tick_r[CAP_WORD_ADDR_W-1:0];
    obs_write_addr_r <= CAP_WORD_ADDR_W'(tick_r - TICK_W'(cfg_r.obs_delay));
  end

  // buffer ports, capture writes and the two readers never meet
  assign mem_read = i_cap_req.valid && !i_cap_req.write && !i_own && (state_r == IDLE) && i_rst_n;
  assign tx_en = tx_write_r || i_rd.en || (mem_read && !i_cap_req.obs);
  assign obs_en = obs_write_r || i_rd.en || (mem_read && i_cap_req.obs);

  always_comb begin
    if (tx_write_r) begin
      tx_addr = tx_write_addr_r;
    end else if (i_rd.en) begin
      tx_addr = i_rd.tx_addr;
    end else begin
      tx_addr = i_cap_req.addr[CAP_SAMPLE_ADDR_W-1:1];
    end
    if (obs_write_r) begin
      obs_addr = obs_write_addr_r;
    end else if (i_rd.en) begin
      obs_addr = i_rd.obs_addr;
    end else begin
      obs_addr = i_cap_req.addr[CAP_SAMPLE_ADDR_W-1:1];
    end
  end

  crb_ram_1rw #(
      .WORDS(CAP_WORDS),
      .WIDTH(CAP_WORD_W)
  ) u_tx_buffer (
      .i_clk  (i_clk),
      .i_en   (tx_en),
      .i_we   (tx_write_r),
      .i_addr (tx_addr),
      .i_wdata(tx_word_r),
      .o_rdata(tx_ram_rdata)
  );

  crb_ram_1rw #(
      .WORDS(CAP_WORDS),
      .WIDTH(CAP_WORD_W)
  ) u_obs_buffer (
      .i_clk  (i_clk),
      .i_en   (obs_en),
      .i_we   (obs_write_r),
      .i_addr (obs_addr),
      .i_wdata(obs_word_r),
      .o_rdata(obs_ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    tx_rdata_r  <= tx_ram_rdata;
    obs_rdata_r <= obs_ram_rdata;
  end

  assign o_rdata.tx  = tx_rdata_r;
  assign o_rdata.obs = obs_rdata_r;

  // memory port responses
  // the valid bits follow the bus reset alone, so a request that meets a reset of
  // the engine alone still gets its response and the memory port never waits for it
  always_ff @(posedge i_clk) begin
    if (!i_bus_rst_n) begin
      rsp_valid_r <= '0;
      rsp_r.valid <= 1'b0;
    end else begin
      rsp_valid_r <= {rsp_valid_r[MEM_RSP_LATENCY-2:0], i_cap_req.valid};
      rsp_r.valid <= rsp_valid_r[MEM_RSP_LATENCY-2];
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_err_r  <= {rsp_err_r[MEM_RSP_LATENCY-3:0], !mem_read};
    rsp_obs_r  <= {rsp_obs_r[CAP_RD_LATENCY-2:0], i_cap_req.obs};
    rsp_half_r <= {rsp_half_r[CAP_RD_LATENCY-2:0], i_cap_req.addr[0]};
  end

  assign rsp_word = rsp_obs_r[CAP_RD_LATENCY-1] ? obs_rdata_r : tx_rdata_r;

  always_ff @(posedge i_clk) begin
    rsp_sample_r <= rsp_half_r[CAP_RD_LATENCY-1] ? rsp_word[CAP_WORD_W-1:IQ_W] : rsp_word[IQ_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    rsp_r.err   <= rsp_err_r[MEM_RSP_LATENCY-2];
    rsp_r.rdata <= rsp_err_r[MEM_RSP_LATENCY-2] ? '0 : rsp_sample_r;
  end

  assign o_cap_rsp = rsp_r;

  // observation port ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r <= 1'b0;
    end else begin
      tready_r <= 1'b1;
    end
  end

  assign o_obs_tready = tready_r;

  // figures
  crb_capture_meas u_meas (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (meas_clear),
      .i_clip_level(cfg_r.clip_level),
      .i_tx        (tx_word_r),
      .i_tx_valid  (tx_write_r),
      .i_obs       (obs_word_r),
      .i_obs_valid (obs_write_r),
      .o_clip_count(clip_count),
      .o_tx_power  (tx_power),
      .o_obs_power (obs_power),
      .o_obs_peak  (obs_peak)
  );

  assign o_meas.uplink       = uplink_r;
  assign o_meas.gap          = gap_r;
  assign o_meas.switch_moved = moved_r;
  assign o_meas.gate_closed  = gate_closed_r;
  assign o_meas.clip_count   = clip_count;
  assign o_meas.tx_power     = tx_power;
  assign o_meas.obs_power    = obs_power;
  assign o_meas.obs_peak     = obs_peak;

  assign o_busy              = state_r != IDLE;
  assign o_done              = done_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_tready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_obs_tready)
  else $error("crb_capture: observation ready high after a reset clock");

  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd.en |-> i_own)
  else $error("crb_capture: buffer read while the engine does not own the buffers");

  a_no_capture_while_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_own && (writing || (i_start && !o_busy))))
  else $error("crb_capture: capture while the alignment reader owns the buffers");

  a_chain_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !o_busy |-> 32'(i_chain) < NUM_CHAINS)
  else $error("crb_capture: chain %0d out of range", i_chain);

  a_response_latency :
  assert property (@(posedge i_clk) disable iff (!i_bus_rst_n) i_cap_req.valid |-> ##MEM_RSP_LATENCY o_cap_rsp.valid)
  else $error("crb_capture: memory response missing");

  a_response_requested :
  assert property (@(posedge i_clk) disable iff (!i_bus_rst_n)
    o_cap_rsp.valid |-> $past(i_cap_req.valid, MEM_RSP_LATENCY) && $past(i_bus_rst_n, MEM_RSP_LATENCY))
  else $error("crb_capture: memory response without a request");

  a_response_error_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_bus_rst_n)
    i_cap_req.valid && !i_rst_n |-> ##MEM_RSP_LATENCY o_cap_rsp.err)
  else $error("crb_capture: request in an engine reset answered without an error");

  a_error_data_zero :
  assert property (@(posedge i_clk) disable iff (!i_bus_rst_n) o_cap_rsp.valid && o_cap_rsp.err |-> o_cap_rsp.rdata == '0)
  else $error("crb_capture: error response with data");

  a_engine_reset_within_bus_reset :
  assert property (@(posedge i_clk) !i_bus_rst_n |-> !i_rst_n)
  else $error("crb_capture: bus reset without the engine reset");

  // window conditions
  c_capture_in_uplink :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_window && !tx_stream.dl);

  c_obs_tvalid_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) obs_window && !i_obs_tvalid);

  c_switch_in_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_window && sel_changed);

  c_gate_closed_in_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gate_window && !tx_gate);

  c_clipped_capture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == RUN) && (tick_r == end_tick_r) && (clip_count != '0));

  // settling counter held at its top
  c_settle_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (settle_r == COUNT_MAX) && !sel_changed);

  // engine reset alone
  c_engine_reset_in_capture :
  cover property (@(posedge i_clk) disable iff (!i_bus_rst_n) !i_rst_n && $past(i_rst_n) && $past(state_r != IDLE));

  c_bus_read_in_engine_reset :
  cover property (@(posedge i_clk) disable iff (!i_bus_rst_n) !i_rst_n && i_cap_req.valid && !i_cap_req.write);
  // verilog_format: on
`endif

endmodule
