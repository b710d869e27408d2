module crb_axi_mem
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_ctrl_pkg::*;
#(
    parameter int NUM_CHAINS   = 4,
    parameter int NUM_STAGES   = 3,
    parameter int NUM_BRANCHES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // write address
    input  logic [   AXI_ID_W-1:0] i_awid,
    input  logic [ AXI_ADDR_W-1:0] i_awaddr,
    input  logic [  AXI_LEN_W-1:0] i_awlen,
    input  logic [ AXI_SIZE_W-1:0] i_awsize,
    input  logic [AXI_BURST_W-1:0] i_awburst,
    input  logic                   i_awvalid,
    output logic                   o_awready,

    // write data
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    input  logic                  i_wvalid,
    output logic                  o_wready,

    // write response
    output logic [  AXI_ID_W-1:0] o_bid,
    output logic [AXI_RESP_W-1:0] o_bresp,
    output logic                  o_bvalid,
    input  logic                  i_bready,

    // read address
    input  logic [   AXI_ID_W-1:0] i_arid,
    input  logic [ AXI_ADDR_W-1:0] i_araddr,
    input  logic [  AXI_LEN_W-1:0] i_arlen,
    input  logic [ AXI_SIZE_W-1:0] i_arsize,
    input  logic [AXI_BURST_W-1:0] i_arburst,
    input  logic                   i_arvalid,
    output logic                   o_arready,

    // read data
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [AXI_RESP_W-1:0] o_rresp,
    output logic                  o_rlast,
    output logic                  o_rvalid,
    input  logic                  i_rready,

    // unit memory buses
    output crb_mem_req_t o_lut_req  [NUM_CHAINS],
    input  crb_mem_rsp_t i_lut_rsp  [NUM_CHAINS],
    output crb_mem_req_t o_pulse_req[NUM_CHAINS],
    input  crb_mem_rsp_t i_pulse_rsp[NUM_CHAINS],
    output crb_cap_req_t o_cap_req,
    input  crb_mem_rsp_t i_cap_rsp
);

  // a read beat is issued only with room reserved for its data, and the
  // issue-to-pop loop is seven clocks, so eight entries keep one beat per clock
  localparam int RSP_FIFO_DEPTH = 8;
  localparam int RSP_PTR_W = $clog2(RSP_FIFO_DEPTH);
  localparam int RSP_COUNT_W = $clog2(RSP_FIFO_DEPTH + 1);
  localparam int TRACK_DEPTH = MEM_RSP_LATENCY + 1;
  localparam int BEATS_W = AXI_LEN_W + 1;
  localparam int REGION_LSB = AXI_ADDR_W - AXI_REGION_W;
  localparam int BEAT_BYTES = 4;

  localparam logic [AXI_REGION_W-1:0] REGION_LUT = 4'h0;
  localparam logic [AXI_REGION_W-1:0] REGION_PULSE = 4'h1;
  localparam logic [AXI_REGION_W-1:0] REGION_TX_CAPTURE = 4'h2;
  localparam logic [AXI_REGION_W-1:0] REGION_OBS_CAPTURE = 4'h3;

  localparam int UNIT_W = 2;
  localparam int STATE_W = 6;

  typedef enum logic [UNIT_W-1:0] {
    UNIT_LUT,
    UNIT_PULSE,
    UNIT_CAPTURE
  } crb_axi_unit_t;

  typedef enum logic [STATE_W-1:0] {
    ST_IDLE  = 6'b000001,
    ST_AW    = 6'b000010,
    ST_AR    = 6'b000100,
    ST_WRITE = 6'b001000,
    ST_READ  = 6'b010000,
    ST_BRESP = 6'b100000
  } crb_axi_state_t;

  // one beat on its way to and from a unit
  typedef struct packed {
    logic                   valid;
    logic [AXI_RESP_W-1:0]  resp;
    crb_axi_unit_t          unit;
    logic [CHAIN_IDX_W-1:0] chain;
    logic                   last;
  } crb_axi_track_t;

  typedef struct packed {
    logic                  valid;
    logic [AXI_RESP_W-1:0] resp;
    logic                  last;
    logic [AXI_DATA_W-1:0] rdata;
  } crb_axi_beat_t;

  typedef struct packed {
    logic [AXI_RESP_W-1:0] resp;
    logic                  last;
    logic [AXI_DATA_W-1:0] rdata;
  } crb_axi_rsp_entry_t;

  crb_axi_state_t                        state_r;
  crb_axi_state_t                        state_nxt;
  logic                                  read_older_r;
  logic                                  write_done_r;
  logic                                  aw_handshake;
  logic                                  ar_handshake;
  logic                                  w_handshake;
  logic                                  b_handshake;
  logic                                  r_handshake;

  // burst
  logic               [    AXI_ID_W-1:0] id_r;
  logic               [  AXI_ADDR_W-1:0] addr_r;
  logic               [  AXI_ADDR_W-1:0] addr_nxt;
  logic               [  AXI_ADDR_W-1:0] wrap_mask_r;
  logic               [ AXI_BURST_W-1:0] burst_r;
  logic               [     BEATS_W-1:0] beats_left_r;
  logic                                  burst_err_r;
  logic                                  last_beat;
  logic                                  wready_r;
  logic               [  AXI_RESP_W-1:0] write_resp_r;
  logic               [  AXI_RESP_W-1:0] worst_resp;
  logic                                  bvalid_r;
  logic               [  AXI_RESP_W-1:0] bresp_r;

  // beat decode
  logic               [AXI_REGION_W-1:0] region;
  crb_axi_unit_t                         dec_unit;
  logic                                  dec_pulse;
  logic                                  dec_capture;
  logic               [ CHAIN_IDX_W-1:0] dec_chain;
  logic               [  MEM_ADDR_W-1:0] dec_addr;
  logic                                  dec_hit;
  logic               [  AXI_RESP_W-1:0] beat_resp;
  logic                                  issue;
  logic                                  issue_read;
  logic                                  send;

  // unit requests and tracking
  crb_mem_req_t                          lut_req_r    [    NUM_CHAINS];
  crb_mem_req_t                          pulse_req_r  [    NUM_CHAINS];
  crb_cap_req_t                          cap_req_r;
  crb_axi_track_t                        track_r      [   TRACK_DEPTH];
  crb_axi_track_t                        track_exit;
  crb_mem_rsp_t                          unit_rsp;
  crb_axi_beat_t                         beat_r;

  // read data fifo
  crb_axi_rsp_entry_t                    fifo_r       [RSP_FIFO_DEPTH];
  logic               [   RSP_PTR_W-1:0] fifo_wr_r;
  logic               [   RSP_PTR_W-1:0] fifo_rd_r;
  logic               [ RSP_COUNT_W-1:0] fifo_count_r;
  logic               [ RSP_COUNT_W-1:0] reserved_r;
  logic                                  fifo_push;
  logic                                  fifo_pop;
  logic                                  credit_ok;

  // handshakes
  assign aw_handshake = (state_r == ST_AW) && i_awvalid;
  assign ar_handshake = (state_r == ST_AR) && i_arvalid;
  assign w_handshake = wready_r && i_wvalid;
  assign b_handshake = bvalid_r && i_bready;
  assign r_handshake = o_rvalid && i_rready;

  assign o_awready = state_r == ST_AW;
  assign o_arready = state_r == ST_AR;
  assign o_wready = wready_r;

  // arrival order, a write wins a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_older_r <= 1'b0;
    end else if (ar_handshake) begin
      read_older_r <= 1'b0;
    end else if (aw_handshake) begin
      read_older_r <= i_arvalid;
    end else if (!i_arvalid) begin
      read_older_r <= 1'b0;
    end else if (!i_awvalid) begin
      read_older_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_done_r <= 1'b0;
    end else begin
      write_done_r <= b_handshake;
    end
  end

  // burst sequencing
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      // a read that waited through a write burst goes next, so writes cannot hold reads off
      ST_IDLE: begin
        if (i_awvalid && (!i_arvalid || !(read_older_r || write_done_r))) state_nxt = ST_AW;
        else if (i_arvalid) state_nxt = ST_AR;
      end
      ST_AW:   state_nxt = ST_WRITE;
      ST_AR:   state_nxt = ST_READ;
      ST_WRITE: begin
        if (beat_r.valid && beat_r.last) state_nxt = ST_BRESP;
      end
      ST_READ: begin
        if (r_handshake && o_rlast) state_nxt = ST_IDLE;
      end
      ST_BRESP: begin
        if (b_handshake) state_nxt = ST_IDLE;
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // next beat address
  always_comb begin
    case (burst_r)
      AXI_BURST_FIXED: addr_nxt = addr_r;
      AXI_BURST_WRAP:
      addr_nxt = (addr_r & ~wrap_mask_r) | ((addr_r + AXI_ADDR_W'(BEAT_BYTES)) & wrap_mask_r);
      default: addr_nxt = addr_r + AXI_ADDR_W'(BEAT_BYTES);
    endcase
  end

  // burst registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_r <= '0;
      addr_r <= '0;
      wrap_mask_r <= '0;
      burst_r <= AXI_BURST_INCR;
      beats_left_r <= '0;
      burst_err_r <= 1'b0;
      wready_r <= 1'b0;
    end else begin
      if (aw_handshake) begin
        id_r <= i_awid;
        addr_r <= i_awaddr;
        wrap_mask_r <= AXI_ADDR_W'({i_awlen[3:0], 2'b11});
        burst_r <= i_awburst;
        beats_left_r <= BEATS_W'(i_awlen) + 1'b1;
        burst_err_r <= burst_unsupported(i_awsize, i_awburst, i_awaddr[1:0], i_awlen);
        wready_r <= 1'b1;
      end else if (ar_handshake) begin
        id_r <= i_arid;
        addr_r <= i_araddr;
        wrap_mask_r <= AXI_ADDR_W'({i_arlen[3:0], 2'b11});
        burst_r <= i_arburst;
        beats_left_r <= BEATS_W'(i_arlen) + 1'b1;
        burst_err_r <= burst_unsupported(i_arsize, i_arburst, i_araddr[1:0], i_arlen);
      end else if (issue) begin
        addr_r <= addr_nxt;
        beats_left_r <= beats_left_r - 1'b1;
        if (last_beat) wready_r <= 1'b0;
      end
    end
  end

  // beat decode
  always_comb begin
    region = addr_r[AXI_ADDR_W-1:REGION_LSB];
    dec_pulse = region == REGION_PULSE;
    dec_capture = (region == REGION_TX_CAPTURE) || (region == REGION_OBS_CAPTURE);
    dec_unit = dec_capture ? UNIT_CAPTURE : (dec_pulse ? UNIT_PULSE : UNIT_LUT);
    dec_chain = '0;
    dec_addr = '0;
    dec_hit = 1'b0;
    if (region == REGION_LUT) begin
      dec_chain = addr_r[15:14];
      dec_addr  = {addr_r[13:10], addr_r[9:2]};
      dec_hit   = (32'(dec_chain) < NUM_CHAINS) && (32'(addr_r[13:10]) < NUM_BRANCHES);
    end else if (region == REGION_PULSE) begin
      dec_chain = addr_r[12:11];
      dec_addr = {3'd0, addr_r[10:9], addr_r[8:2]};
      dec_hit = (addr_r[15:13] == 3'd0) && (32'(dec_chain) < NUM_CHAINS)
              && (32'(addr_r[10:9]) < NUM_STAGES);
    end else if (dec_capture) begin
      dec_hit = 1'b1;
    end
  end

  // beat issue
  assign credit_ok = (reserved_r != RSP_COUNT_W'(RSP_FIFO_DEPTH)) || fifo_pop;
  assign issue_read = (state_r == ST_READ) && (beats_left_r != '0) && credit_ok;
  assign issue = issue_read || w_handshake;
  assign last_beat = beats_left_r == BEATS_W'(1);

  always_comb begin
    if (burst_err_r) beat_resp = AXI_RESP_SLVERR;
    else if (!dec_hit) beat_resp = AXI_RESP_DECERR;
    else if (w_handshake && (i_wstrb != '1)) beat_resp = AXI_RESP_SLVERR;
    else beat_resp = AXI_RESP_OKAY;
    send = issue && (beat_resp == AXI_RESP_OKAY);
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (!i_rst_n) begin
        lut_req_r[c]   <= '0;
        pulse_req_r[c] <= '0;
      end else begin
        lut_req_r[c].valid   <= send && (dec_unit == UNIT_LUT) && (32'(dec_chain) == c);
        pulse_req_r[c].valid <= send && (dec_unit == UNIT_PULSE) && (32'(dec_chain) == c);
        if (send) begin
          lut_req_r[c].write <= w_handshake;
          lut_req_r[c].addr <= dec_addr;
          lut_req_r[c].wdata <= w_handshake ? i_wdata : '0;
          pulse_req_r[c].write <= w_handshake;
          pulse_req_r[c].addr <= dec_addr;
          pulse_req_r[c].wdata <= w_handshake ? i_wdata : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_req_r <= '0;
    end else begin
      cap_req_r.valid <= send && dec_capture;
      if (send && dec_capture) begin
        cap_req_r.write <= w_handshake;
        cap_req_r.obs   <= region == REGION_OBS_CAPTURE;
        cap_req_r.addr  <= addr_r[2+:CAP_SAMPLE_ADDR_W];
      end
    end
  end

  assign o_lut_req   = lut_req_r;
  assign o_pulse_req = pulse_req_r;
  assign o_cap_req   = cap_req_r;

  // beats in flight, aligned with the unit response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < TRACK_DEPTH; n++) track_r[n] <= '0;
    end else begin
      track_r[0].valid <= issue;
      track_r[0].resp  <= beat_resp;
      track_r[0].unit  <= dec_unit;
      track_r[0].chain <= dec_chain;
      track_r[0].last  <= last_beat;
      for (int n = 1; n < TRACK_DEPTH; n++) track_r[n] <= track_r[n-1];
    end
  end

  assign track_exit = track_r[TRACK_DEPTH-1];

  always_comb begin
    unit_rsp = '0;
    if (track_exit.unit == UNIT_CAPTURE) begin
      unit_rsp = i_cap_rsp;
    end else begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (32'(track_exit.chain) == c) begin
          unit_rsp = (track_exit.unit == UNIT_PULSE) ? i_pulse_rsp[c] : i_lut_rsp[c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else begin
      beat_r.valid <= track_exit.valid;
      beat_r.last  <= track_exit.last;
      if (track_exit.resp != AXI_RESP_OKAY) begin
        beat_r.resp  <= track_exit.resp;
        beat_r.rdata <= '0;
      end else if (unit_rsp.err) begin
        beat_r.resp  <= AXI_RESP_SLVERR;
        beat_r.rdata <= '0;
      end else begin
        beat_r.resp  <= AXI_RESP_OKAY;
        beat_r.rdata <= unit_rsp.rdata;
      end
    end
  end

  // write response, worst beat of the burst
  assign worst_resp = (beat_r.resp > write_resp_r) ? beat_r.resp : write_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_resp_r <= AXI_RESP_OKAY;
      bvalid_r <= 1'b0;
      bresp_r <= AXI_RESP_OKAY;
    end else begin
      if (aw_handshake) begin
        write_resp_r <= AXI_RESP_OKAY;
      end else if (beat_r.valid && (state_r == ST_WRITE)) begin
        write_resp_r <= worst_resp;
      end

      if (beat_r.valid && beat_r.last && (state_r == ST_WRITE)) begin
        bvalid_r <= 1'b1;
        bresp_r  <= worst_resp;
      end else if (b_handshake) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  assign o_bid = id_r;
  assign o_bresp = bresp_r;
  assign o_bvalid = bvalid_r;

  // read data fifo
  assign fifo_push = beat_r.valid && (state_r == ST_READ);
  assign fifo_pop = r_handshake;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r <= '0;
      fifo_rd_r <= '0;
      fifo_count_r <= '0;
      reserved_r <= '0;
    end else begin
      if (fifo_push) fifo_wr_r <= fifo_wr_r + 1'b1;
      if (fifo_pop) fifo_rd_r <= fifo_rd_r + 1'b1;
      fifo_count_r <= fifo_count_r + RSP_COUNT_W'(fifo_push) - RSP_COUNT_W'(fifo_pop);
      reserved_r   <= reserved_r + RSP_COUNT_W'(issue_read) - RSP_COUNT_W'(fifo_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_r[fifo_wr_r].resp  <= beat_r.resp;
      fifo_r[fifo_wr_r].last  <= beat_r.last;
      fifo_r[fifo_wr_r].rdata <= beat_r.rdata;
    end
  end

  // the entries have no reset, so the beat is zero while o_rvalid is low
  assign o_rvalid = fifo_count_r != '0;
  assign o_rid = id_r;
  assign o_rdata = o_rvalid ? fifo_r[fifo_rd_r].rdata : '0;
  assign o_rresp = o_rvalid ? fifo_r[fifo_rd_r].resp : AXI_RESP_OKAY;
  assign o_rlast = o_rvalid && fifo_r[fifo_rd_r].last;

`ifndef SYNTHESIS
  localparam int OPEN_BURSTS_W = 2;

  logic [OPEN_BURSTS_W-1:0] open_bursts_r;
  logic [BEATS_W-1:0] r_beats_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_bursts_r  <= '0;
      r_beats_left_r <= '0;
    end else begin
      open_bursts_r <= open_bursts_r + OPEN_BURSTS_W'(aw_handshake || ar_handshake)
                     - OPEN_BURSTS_W'(b_handshake || (r_handshake && o_rlast));
      if (ar_handshake) r_beats_left_r <= BEATS_W'(i_arlen) + 1'b1;
      else if (r_handshake) r_beats_left_r <= r_beats_left_r - 1'b1;
    end
  end

  a_state_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(state_r))
  else $error("crb_axi_mem: state 0x%0h not one-hot", state_r);

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid && $stable(
      i_awid
  ) && $stable(
      i_awaddr
  ) && $stable(
      i_awlen
  ) && $stable(
      i_awsize
  ) && $stable(
      i_awburst
  ))
  else $error("crb_axi_mem: write address changed before awready");

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable(
      i_arid
  ) && $stable(
      i_araddr
  ) && $stable(
      i_arlen
  ) && $stable(
      i_arsize
  ) && $stable(
      i_arburst
  ))
  else $error("crb_axi_mem: read address changed before arready");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable(
      i_wdata
  ) && $stable(
      i_wstrb
  ) && $stable(
      i_wlast
  ))
  else $error("crb_axi_mem: write data changed before wready");

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_handshake |-> i_wlast == (beats_left_r == BEATS_W'(1)))
  else $error("crb_axi_mem: wlast does not match awlen");

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ) && $stable(
      o_rresp
  ) && $stable(
      o_rlast
  ) && $stable(
      o_rid
  ))
  else $error("crb_axi_mem: read beat changed before rready");

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bresp
  ) && $stable(
      o_bid
  ))
  else $error("crb_axi_mem: write response changed before bready");

  a_one_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_bursts_r <= OPEN_BURSTS_W'(1))
  else $error("crb_axi_mem: more than one burst open");

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bvalid || o_rvalid) |-> open_bursts_r == 2'd1)
  else $error("crb_axi_mem: response without an open burst");

  a_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid |-> o_rlast == (r_beats_left_r == BEATS_W'(1)))
  else $error("crb_axi_mem: rlast not on the last beat");

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_push |-> (fifo_count_r != RSP_COUNT_W'(RSP_FIFO_DEPTH)) || fifo_pop)
  else $error("crb_axi_mem: read data fifo overflow");

  a_reserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (reserved_r <= RSP_COUNT_W'(RSP_FIFO_DEPTH)) && (fifo_count_r <= reserved_r))
  else $error("crb_axi_mem: read data reservation broken");

  a_unit_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_exit.valid && (track_exit.resp == AXI_RESP_OKAY) |-> unit_rsp.valid)
  else $error("crb_axi_mem: unit did not answer a request");

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_rsp_check
    a_lut_rsp_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lut_rsp[c].valid == (track_exit.valid && (track_exit.resp == AXI_RESP_OKAY)
        && (track_exit.unit == UNIT_LUT) && (32'(track_exit.chain) == c)))
    else $error("crb_axi_mem: LUT response of chain %0d off its fixed latency", c);

    a_pulse_rsp_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pulse_rsp[c].valid == (track_exit.valid && (track_exit.resp == AXI_RESP_OKAY)
        && (track_exit.unit == UNIT_PULSE) && (32'(track_exit.chain) == c)))
    else $error("crb_axi_mem: pulse response of chain %0d off its fixed latency", c);
  end

  a_cap_rsp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cap_rsp.valid == (track_exit.valid && (track_exit.resp == AXI_RESP_OKAY)
      && (track_exit.unit == UNIT_CAPTURE)))
  else $error("crb_axi_mem: capture response off its fixed latency");

  a_cap_write_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cap_rsp.valid && (state_r == ST_WRITE) |-> i_cap_rsp.err)
  else $error("crb_axi_mem: capture write accepted");

  a_read_after_write_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_done_r && i_arvalid |=> o_arready)
  else $error("crb_axi_mem: read waiting through a write burst was not served next");

  // verilog_format: off
  // burst kinds
  c_wrap_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_handshake && (i_awburst == AXI_BURST_WRAP) && !burst_unsupported(i_awsize, i_awburst, i_awaddr[1:0], i_awlen));

  c_wrap_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_handshake && (i_arburst == AXI_BURST_WRAP) && !burst_unsupported(i_arsize, i_arburst, i_araddr[1:0], i_arlen));

  c_wrap_turns :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && !burst_err_r && (burst_r == AXI_BURST_WRAP) && ((addr_nxt & wrap_mask_r) == '0) && (beats_left_r > BEATS_W'(1)));

  c_fixed_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_handshake && (i_awburst == AXI_BURST_FIXED) && (i_awlen != '0));

  c_fixed_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_handshake && (i_arburst == AXI_BURST_FIXED) && (i_arlen != '0));

  c_longest_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_handshake && (i_awlen == '1));

  c_longest_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_handshake && (i_arlen == '1));

  // arbitration and flow control
  c_read_waits_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_WRITE) && i_arvalid);

  c_read_before_next_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_IDLE) && write_done_r && i_arvalid && i_awvalid);

  c_read_credit_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_READ) && (beats_left_r != '0) && !credit_ok);

  c_write_response_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_bvalid && !i_bready && i_arvalid);
  // verilog_format: on
`endif

endmodule
