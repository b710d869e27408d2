module crb_gls_axi_mem_stim
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_ctrl_pkg::*;
#(
    parameter int CLOCKS     = 1000,
    parameter int NUM_CHAINS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic [  AXI_ID_W-1:0] i_awid,
    output logic [AXI_ADDR_W-1:0] i_awaddr,
    output logic [ AXI_LEN_W-1:0] i_awlen,
    output logic [           2:0] i_awsize,
    output logic [           1:0] i_awburst,
    output logic                  i_awvalid,
    input  logic                  o_awready,

    output logic [AXI_DATA_W-1:0] i_wdata,
    output logic [AXI_STRB_W-1:0] i_wstrb,
    output logic                  i_wlast,
    output logic                  i_wvalid,
    input  logic                  o_wready,

    input  logic o_bvalid,
    output logic i_bready,

    output logic [  AXI_ID_W-1:0] i_arid,
    output logic [AXI_ADDR_W-1:0] i_araddr,
    output logic [ AXI_LEN_W-1:0] i_arlen,
    output logic [           2:0] i_arsize,
    output logic [           1:0] i_arburst,
    output logic                  i_arvalid,
    input  logic                  o_arready,

    input  logic o_rvalid,
    input  logic o_rlast,
    output logic i_rready,

    input  crb_mem_req_t o_lut_req  [NUM_CHAINS],
    output crb_mem_rsp_t i_lut_rsp  [NUM_CHAINS],
    input  crb_mem_req_t o_pulse_req[NUM_CHAINS],
    output crb_mem_rsp_t i_pulse_rsp[NUM_CHAINS],
    input  crb_cap_req_t o_cap_req,
    output crb_mem_rsp_t i_cap_rsp
);

  localparam int PIPE = MEM_RSP_LATENCY - 1;
  localparam int BUSES = 2 * NUM_CHAINS + 1;

  typedef enum logic [1:0] {
    IDLE,
    ADDRESS,
    DATA,
    RESPONSE
  } phase_t;

  phase_t                     write_phase_r;
  phase_t                     read_phase_r;
  logic         [AXI_LEN_W:0] beats_left_r;
  crb_mem_req_t               request       [BUSES];
  logic                       request_pipe_r[BUSES] [PIPE];
  logic                       write_pipe_r  [BUSES] [PIPE];

  // addresses in every region, near its edges, and outside the map
  function automatic logic [AXI_ADDR_W-1:0] pick_address();
    logic [AXI_ADDR_W-1:0] address;
    case ($urandom_range(
        7
    ))
      0, 1, 2:
      address = AXI_ADDR_W
          '($urandom_range(5) * 32'h4000 + $urandom_range(15) * 32'h400 + 4 * $urandom_range(255));
      3, 4:
      address = AXI_ADDR_W'(32'h10000 + $urandom_range(5) * 32'h800 + $urandom_range(3) * 32'h200 +
                            4 * $urandom_range(127));
      5:
      address = AXI_ADDR_W'(32'h20000 + $urandom_range(1) * 32'h10000 + 4 * $urandom_range(16383));
      6: address = AXI_ADDR_W'($urandom) & ~AXI_ADDR_W'(3);
      default: address = AXI_ADDR_W'($urandom);
    endcase
    return address;
  endfunction

  function automatic logic [AXI_LEN_W-1:0] pick_length(input logic [1:0] burst);
    if (burst == AXI_BURST_WRAP && $urandom_range(7) != 0) begin
      return AXI_LEN_W'((2 << $urandom_range(3)) - 1);
    end
    case ($urandom_range(
        3
    ))
      0: return '0;
      1: return AXI_LEN_W'($urandom_range(255));
      default: return AXI_LEN_W'($urandom_range(15));
    endcase
  endfunction

  function automatic logic [1:0] pick_burst();
    case ($urandom_range(
        15
    ))
      0: return AXI_BURST_RESERVED;
      1, 2, 3: return AXI_BURST_FIXED;
      4, 5, 6, 7: return AXI_BURST_WRAP;
      default: return AXI_BURST_INCR;
    endcase
  endfunction

  // write manager
  always_ff @(posedge i_clk) begin
    logic [1:0] burst;
    logic [AXI_LEN_W:0] left;
    case (write_phase_r)
      IDLE: begin
        if ($urandom_range(15) == 0) begin
          burst = pick_burst();
          i_awid        <= AXI_ID_W'($urandom);
          i_awaddr      <= pick_address();
          i_awburst     <= burst;
          i_awlen       <= pick_length(burst);
          i_awsize      <= $urandom_range(31) == 0 ? 3'($urandom) : AXI_SIZE_WORD;
          i_awvalid     <= 1'b1;
          write_phase_r <= ADDRESS;
        end
      end
      ADDRESS: begin
        if (o_awready) begin
          i_awvalid     <= 1'b0;
          beats_left_r  <= (AXI_LEN_W + 1)'(i_awlen) + 1'b1;
          write_phase_r <= DATA;
        end
      end
      DATA: begin
        left = beats_left_r - (AXI_LEN_W + 1)'(i_wvalid && o_wready);
        beats_left_r <= left;
        if (!i_wvalid || o_wready) begin
          if (left == 0) begin
            i_wvalid      <= 1'b0;
            write_phase_r <= RESPONSE;
          end else begin
            i_wvalid <= $urandom_range(5) != 0;
            i_wdata  <= $urandom;
            i_wstrb  <= $urandom_range(15) == 0 ? 4'($urandom) : 4'hF;
            i_wlast  <= left == 1;
          end
        end
      end
      default: begin
        if (o_bvalid && i_bready) begin
          write_phase_r <= IDLE;
        end
      end
    endcase
    i_bready <= $urandom_range(3) != 0;
    if (!i_rst_n) begin
      write_phase_r <= IDLE;
      i_awvalid     <= 1'b0;
      i_wvalid      <= 1'b0;
      i_wlast       <= 1'b0;
    end
  end

  // read manager, ready dropped at random
  always_ff @(posedge i_clk) begin
    logic [1:0] burst;
    case (read_phase_r)
      IDLE: begin
        if ($urandom_range(15) == 0) begin
          burst = pick_burst();
          i_arid       <= AXI_ID_W'($urandom);
          i_araddr     <= pick_address();
          i_arburst    <= burst;
          i_arlen      <= pick_length(burst);
          i_arsize     <= $urandom_range(31) == 0 ? 3'($urandom) : AXI_SIZE_WORD;
          i_arvalid    <= 1'b1;
          read_phase_r <= ADDRESS;
        end
      end
      ADDRESS: begin
        if (o_arready) begin
          i_arvalid    <= 1'b0;
          read_phase_r <= DATA;
        end
      end
      default: begin
        if (o_rvalid && i_rready && o_rlast) begin
          read_phase_r <= IDLE;
        end
      end
    endcase
    i_rready <= $urandom_range(4) != 0;
    if (!i_rst_n) begin
      read_phase_r <= IDLE;
      i_arvalid    <= 1'b0;
    end
  end

  // units answer at their fixed latency, now and then with a refusal
  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      request[c]            = o_lut_req[c];
      request[NUM_CHAINS+c] = o_pulse_req[c];
    end
    request[BUSES-1] = '{valid: o_cap_req.valid, write: o_cap_req.write, addr: '0, wdata: '0};
  end

  always_ff @(posedge i_clk) begin
    for (int bus = 0; bus < BUSES; bus++) begin
      request_pipe_r[bus][0] <= request[bus].valid && i_rst_n;
      write_pipe_r[bus][0]   <= request[bus].write;
      for (int stage = 1; stage < PIPE; stage++) begin
        request_pipe_r[bus][stage] <= request_pipe_r[bus][stage-1] && i_rst_n;
        write_pipe_r[bus][stage]   <= write_pipe_r[bus][stage-1];
      end
    end
    for (int bus = 0; bus < BUSES; bus++) begin
      crb_mem_rsp_t response;
      response.valid = request_pipe_r[bus][PIPE-1] && i_rst_n;
      response.err = response.valid &&
          ($urandom_range(15) == 0 || bus == BUSES - 1 && write_pipe_r[bus][PIPE-1]);
      response.rdata = (response.valid && !response.err && !write_pipe_r[bus][PIPE-1]) ? $urandom : '0;
      if (bus < NUM_CHAINS) begin
        i_lut_rsp[bus] <= response;
      end else if (bus < BUSES - 1) begin
        i_pulse_rsp[bus-NUM_CHAINS] <= response;
      end else begin
        i_cap_rsp <= response;
      end
    end
  end

endmodule
