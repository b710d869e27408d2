// The netlist flattens every unpacked array port into one vector with element [0] in the most
// significant bits. This wrapper gives the harness the ports of the RTL top and adds no logic.
module crb_gls_top
  import crb_pkg::*;
#(
    parameter int NUM_CHAINS = 2,
    parameter int NUM_CARRIERS = 2,
    parameter int NUM_STAGES = 3,
    parameter int NUM_GENERATORS = 2,
    parameter int NUM_BRANCHES = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [IQ_W-1:0] i_car_tdata [NUM_CHAINS][NUM_CARRIERS],
    input  logic            i_car_tvalid[NUM_CHAINS][NUM_CARRIERS],
    output logic            o_car_tready[NUM_CHAINS][NUM_CARRIERS],

    output logic [2*IQ_W-1:0] o_dac_tdata [NUM_CHAINS],
    output logic              o_dac_tvalid[NUM_CHAINS],
    input  logic              i_dac_tready[NUM_CHAINS],

    input  logic [2*IQ_W-1:0] i_obs_tdata,
    input  logic              i_obs_tvalid,
    output logic              o_obs_tready,
    output logic [       1:0] o_obs_chain_sel,

    input logic i_tdd_dl_en,
    input logic i_symbol_strobe,

    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    input  logic [ 3:0] i_awid,
    input  logic [19:0] i_awaddr,
    input  logic [ 7:0] i_awlen,
    input  logic [ 2:0] i_awsize,
    input  logic [ 1:0] i_awburst,
    input  logic        i_awvalid,
    output logic        o_awready,
    input  logic [31:0] i_wdata,
    input  logic [ 3:0] i_wstrb,
    input  logic        i_wlast,
    input  logic        i_wvalid,
    output logic        o_wready,
    output logic [ 3:0] o_bid,
    output logic [ 1:0] o_bresp,
    output logic        o_bvalid,
    input  logic        i_bready,
    input  logic [ 3:0] i_arid,
    input  logic [19:0] i_araddr,
    input  logic [ 7:0] i_arlen,
    input  logic [ 2:0] i_arsize,
    input  logic [ 1:0] i_arburst,
    input  logic        i_arvalid,
    output logic        o_arready,
    output logic [ 3:0] o_rid,
    output logic [31:0] o_rdata,
    output logic [ 1:0] o_rresp,
    output logic        o_rlast,
    output logic        o_rvalid,
    input  logic        i_rready,

    output logic o_irq
);

  localparam int Carriers = NUM_CHAINS * NUM_CARRIERS;

  logic [Carriers*IQ_W-1:0] car_tdata;
  logic [Carriers-1:0] car_tvalid;
  logic [Carriers-1:0] car_tready;
  logic [NUM_CHAINS*2*IQ_W-1:0] dac_tdata;
  logic [NUM_CHAINS-1:0] dac_tvalid;
  logic [NUM_CHAINS-1:0] dac_tready;

  // array ports
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    localparam int Chain = NUM_CHAINS - 1 - c;

    assign o_dac_tdata[c] = dac_tdata[Chain*2*IQ_W+:2*IQ_W];
    assign o_dac_tvalid[c] = dac_tvalid[Chain];
    assign dac_tready[Chain] = i_dac_tready[c];

    for (genvar k = 0; k < NUM_CARRIERS; k++) begin : g_carrier
      localparam int Slot = Carriers - 1 - (c * NUM_CARRIERS + k);

      assign car_tdata[Slot*IQ_W+:IQ_W] = i_car_tdata[c][k];
      assign car_tvalid[Slot] = i_car_tvalid[c][k];
      assign o_car_tready[c][k] = car_tready[Slot];
    end
  end

  crb_dfe_top u_netlist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_car_tdata    (car_tdata),
      .i_car_tvalid   (car_tvalid),
      .o_car_tready   (car_tready),
      .o_dac_tdata    (dac_tdata),
      .o_dac_tvalid   (dac_tvalid),
      .i_dac_tready   (dac_tready),
      .i_obs_tdata    (i_obs_tdata),
      .i_obs_tvalid   (i_obs_tvalid),
      .o_obs_tready   (o_obs_tready),
      .o_obs_chain_sel(o_obs_chain_sel),
      .i_tdd_dl_en    (i_tdd_dl_en),
      .i_symbol_strobe(i_symbol_strobe),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .i_awid         (i_awid),
      .i_awaddr       (i_awaddr),
      .i_awlen        (i_awlen),
      .i_awsize       (i_awsize),
      .i_awburst      (i_awburst),
      .i_awvalid      (i_awvalid),
      .o_awready      (o_awready),
      .i_wdata        (i_wdata),
      .i_wstrb        (i_wstrb),
      .i_wlast        (i_wlast),
      .i_wvalid       (i_wvalid),
      .o_wready       (o_wready),
      .o_bid          (o_bid),
      .o_bresp        (o_bresp),
      .o_bvalid       (o_bvalid),
      .i_bready       (i_bready),
      .i_arid         (i_arid),
      .i_araddr       (i_araddr),
      .i_arlen        (i_arlen),
      .i_arsize       (i_arsize),
      .i_arburst      (i_arburst),
      .i_arvalid      (i_arvalid),
      .o_arready      (o_arready),
      .o_rid          (o_rid),
      .o_rdata        (o_rdata),
      .o_rresp        (o_rresp),
      .o_rlast        (o_rlast),
      .o_rvalid       (o_rvalid),
      .i_rready       (i_rready),
      .o_irq          (o_irq)
  );

endmodule
