module crb_cfr_mem_port
  import crb_pkg::*;
  import crb_cfr_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  crb_mem_req_t       i_req,
    output crb_mem_rsp_t       o_rsp,
    input  logic               i_bank,
    input  logic               i_lock,
    input  logic               i_draining,
    output crb_cfr_gen_write_t o_write
);

  localparam int RSP_DEPTH = MEM_RSP_LATENCY - 2;

  typedef struct packed {
    logic valid;
    logic err;
    logic read;
  } flags_t;

  // request register and write refusal
  crb_mem_req_t req_r;
  logic         refuse_r;
  logic         shadow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r.valid <= 1'b0;
    end else begin
      req_r.valid <= i_req.valid;
    end
    req_r.write <= i_req.write;
    req_r.addr  <= i_req.addr;
    req_r.wdata <= i_req.wdata;
    refuse_r    <= i_req.write && (i_lock || i_draining);
    shadow_r    <= !i_bank;
  end

  // software copy, one tap per word
  logic                       soft_en;
  logic                       soft_write;
  logic [CFR_SOFT_ADDR_W-1:0] soft_addr;
  logic [     MEM_DATA_W-1:0] soft_rdata;
  logic [     MEM_DATA_W-1:0] soft_rdata_r;

  assign soft_write = req_r.write && !refuse_r;
  assign soft_en    = req_r.valid && (!req_r.write || soft_write);
  assign soft_addr  = {shadow_r, req_r.addr[PULSE_TAP_W-1:0]};

  crb_ram_1rw #(
      .WORDS(CFR_SOFT_WORDS),
      .WIDTH(MEM_DATA_W)
  ) u_soft_copy (
      .i_clk  (i_clk),
      .i_en   (soft_en),
      .i_we   (soft_write),
      .i_addr (soft_addr),
      .i_wdata(req_r.wdata),
      .o_rdata(soft_rdata)
  );

  always_ff @(posedge i_clk) begin
    soft_rdata_r <= soft_rdata;
  end

  // broadcast to the generator copies, one half of a tap pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write.en <= 1'b0;
    end else begin
      o_write.en <= req_r.valid && soft_write;
    end
    o_write.addr <= {shadow_r, req_r.addr[PULSE_TAP_W-1:1]};
    o_write.data <= {req_r.wdata, req_r.wdata};
    o_write.mask <= req_r.addr[0] ? {{MEM_DATA_W{1'b1}}, {MEM_DATA_W{1'b0}}}
                                  : {{MEM_DATA_W{1'b0}}, {MEM_DATA_W{1'b1}}};
  end

  // response, four clocks after the request
  flags_t flags_r[RSP_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < RSP_DEPTH; d++) begin
        flags_r[d] <= '0;
      end
    end else begin
      flags_r[0].valid <= req_r.valid;
      flags_r[0].err   <= req_r.valid && req_r.write && refuse_r;
      flags_r[0].read  <= req_r.valid && !req_r.write;
      for (int d = 1; d < RSP_DEPTH; d++) begin
        flags_r[d] <= flags_r[d-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp <= '0;
    end else begin
      o_rsp.valid <= flags_r[RSP_DEPTH-1].valid;
      o_rsp.err   <= flags_r[RSP_DEPTH-1].err;
      o_rsp.rdata <= flags_r[RSP_DEPTH-1].read ? soft_rdata_r : '0;
    end
  end

`ifndef SYNTHESIS
  logic [MEM_RSP_LATENCY-1:0] check_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_req_r <= '0;
    end else begin
      check_req_r <= {check_req_r[MEM_RSP_LATENCY-2:0], i_req.valid};
    end
  end

  a_response_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp.valid == check_req_r[MEM_RSP_LATENCY-1])
  else $error("crb_cfr_mem_port: response not %0d clocks after the request", MEM_RSP_LATENCY);

  a_write_shadow_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_write.en |-> (o_write.addr[CFR_GEN_ADDR_W-1] != i_bank))
  else $error("crb_cfr_mem_port: write to the active pulse bank");

  a_write_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (req_r.valid && req_r.write && !refuse_r) |=> o_write.en);

  // verilog_format: off
  // refusals and reads around a bank change
  c_write_refused_locked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req.valid && i_req.write && i_lock);

  c_write_refused_draining :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req.valid && i_req.write && i_draining && !i_lock);

  c_read_while_draining :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req.valid && !i_req.write && i_draining);
  // verilog_format: on
`endif

endmodule
