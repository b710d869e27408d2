module crb_gls_dfe_top_stim #(
    parameter int          NUM_CHAINS   = 2,
    parameter int          NUM_CARRIERS = 2,
    parameter logic [31:0] CONFIG       = 32'h0003_2322,
    parameter int          RESET_CLOCKS = 4,
    parameter int          CLOCKS       = 40,
    parameter logic [ 3:0] CHAIN_MASK   = 4'hF,
    parameter bit          CHECK_ENGINE = 1,
    parameter bit          FROM_X       = 1
) (
    output logic i_clk,
    output logic i_rst_n,

    output logic [NUM_CHAINS*NUM_CARRIERS*32-1:0] i_car_tdata,
    output logic [   NUM_CHAINS*NUM_CARRIERS-1:0] i_car_tvalid,
    input  logic [   NUM_CHAINS*NUM_CARRIERS-1:0] o_car_tready,

    input  logic [NUM_CHAINS*64-1:0] o_dac_tdata,
    input  logic [   NUM_CHAINS-1:0] o_dac_tvalid,
    output logic [   NUM_CHAINS-1:0] i_dac_tready,

    output logic [63:0] i_obs_tdata,
    output logic        i_obs_tvalid,
    input  logic        o_obs_tready,
    input  logic [ 1:0] o_obs_chain_sel,

    output logic i_tdd_dl_en,
    output logic i_symbol_strobe,

    output logic        i_psel,
    output logic        i_penable,
    output logic        i_pwrite,
    output logic [15:0] i_paddr,
    output logic [31:0] i_pwdata,
    output logic [ 3:0] i_pstrb,
    output logic [ 2:0] i_pprot,
    input  logic [31:0] o_prdata,
    input  logic        o_pready,
    input  logic        o_pslverr,

    output logic [ 3:0] i_awid,
    output logic [19:0] i_awaddr,
    output logic [ 7:0] i_awlen,
    output logic [ 2:0] i_awsize,
    output logic [ 1:0] i_awburst,
    output logic        i_awvalid,
    input  logic        o_awready,
    output logic [31:0] i_wdata,
    output logic [ 3:0] i_wstrb,
    output logic        i_wlast,
    output logic        i_wvalid,
    input  logic        o_wready,
    input  logic [ 3:0] o_bid,
    input  logic [ 1:0] o_bresp,
    input  logic        o_bvalid,
    output logic        i_bready,
    output logic [ 3:0] i_arid,
    output logic [19:0] i_araddr,
    output logic [ 7:0] i_arlen,
    output logic [ 2:0] i_arsize,
    output logic [ 1:0] i_arburst,
    output logic        i_arvalid,
    input  logic        o_arready,
    input  logic [ 3:0] o_rid,
    input  logic [31:0] o_rdata,
    input  logic [ 1:0] o_rresp,
    input  logic        o_rlast,
    input  logic        o_rvalid,
    output logic        i_rready,

    input logic o_irq
);

  localparam int R = RESET_CLOCKS;
  localparam int TRANSFERS = 4;
  localparam int SHOWN = 4;
  localparam logic [3:0] READ_ID = 4'h5;
  localparam logic [1:0] DECERR = 2'b11;

  // checks
  localparam int IN_RESET = 0;
  localparam int KNOWN = 1;
  localparam int CARRIER = 2;
  localparam int DAC = 3;
  localparam int OBSERVATION = 4;
  localparam int INTERRUPT = 5;
  localparam int APB = 6;
  localparam int AXI_WRITE = 7;
  localparam int AXI_READ = 8;
  localparam int START_X = 9;
  localparam int CHECKS = 10;

  string       names    [CHECKS];
  int          clocks   [CHECKS];
  int          failures [CHECKS];
  int          shown    [CHECKS];
  logic        failed   [CHECKS];

  logic [15:0] apb_addr [TRANSFERS];
  logic [31:0] apb_data [TRANSFERS];
  logic        apb_error[TRANSFERS];

  logic [NUM_CHAINS*NUM_CARRIERS-1:0] tready_mask;
  logic [           NUM_CHAINS-1:0] valid_mask;
  logic [        NUM_CHAINS*64-1:0] data_mask;

  int          clock;
  int          handshake;
  int          read_beats;

  initial begin
    names[IN_RESET] = "in_reset";
    names[KNOWN] = "known_after_reset";
    names[CARRIER] = "carrier_tready";
    names[DAC] = "dac_port";
    names[OBSERVATION] = "observation";
    names[INTERRUPT] = "interrupt";
    names[APB] = "apb_reads";
    names[AXI_WRITE] = "axi_write_channels";
    names[AXI_READ] = "axi_read";
    names[START_X] = "unknown_before_reset";
    for (int c = 0; c < CHECKS; c++) begin
      clocks[c]   = 0;
      failures[c] = 0;
      shown[c]    = 0;
    end

    // chains left out of a run, element [0] in the top bits
    for (int c = 0; c < NUM_CHAINS; c++) begin
      for (int k = 0; k < NUM_CARRIERS; k++) begin
        tready_mask[NUM_CHAINS*NUM_CARRIERS-1-c*NUM_CARRIERS-k] = CHAIN_MASK[c];
      end
      valid_mask[NUM_CHAINS-1-c] = CHAIN_MASK[c];
      data_mask[(NUM_CHAINS-1-c)*64+:64] = {64{CHAIN_MASK[c]}};
    end

    // CRB_ID, CRB_CONFIG, CRB_CH_CTRL of chain 0, a misaligned CRB_VERSION
    apb_addr[0]  = 16'h0000;
    apb_data[0]  = 32'h4352_4244;
    apb_error[0] = 1'b0;
    apb_addr[1]  = 16'h0008;
    apb_data[1]  = CONFIG;
    apb_error[1] = 1'b0;
    apb_addr[2]  = 16'h1000;
    apb_data[2]  = 32'h0000_0001;
    apb_error[2] = 1'b0;
    apb_addr[3]  = 16'h0006;
    apb_data[3]  = 32'h0;
    apb_error[3] = 1'b1;
  end

  task automatic expect_value(input int check, input string port, input logic [127:0] seen,
                              input logic [127:0] expected);
    failed[check] = failed[check] || seen !== expected;
    if (seen !== expected && shown[check] < SHOWN) begin
      $display("FAIL clock %0d %0s %0s seen %h expected %h", clock, names[check], port, seen, expected);
      shown[check]++;
    end
  endtask

  // every bit of a register output is X before the first edge, so nothing was given an initial value
  task automatic expect_unknown(input string port, input logic [127:0] seen, input logic [127:0] mask);
    for (int b = 0; b < 128; b++) begin
      if (mask[b] && !$isunknown(seen[b])) begin
        if (!failed[START_X] && shown[START_X] < SHOWN) begin
          $display("FAIL clock %0d %0s %0s seen %h", clock, names[START_X], port, seen);
          shown[START_X]++;
        end
        failed[START_X] = 1'b1;
      end
    end
  endtask

  task automatic expect_known(input string port, input logic [127:0] seen);
    failed[KNOWN] = failed[KNOWN] || $isunknown(seen);
    if ($isunknown(seen) && shown[KNOWN] < SHOWN) begin
      $display("FAIL clock %0d %0s %0s seen %h", clock, names[KNOWN], port, seen);
      shown[KNOWN]++;
    end
  endtask

  // inputs of one clock, driven after the edge that starts it
  task automatic drive();
    int transfer;
    int step;

    i_rst_n         = clock >= R;
    i_dac_tready    = '1;
    i_obs_tdata     = '0;
    i_obs_tvalid    = 1'b0;
    i_tdd_dl_en     = 1'b0;
    i_symbol_strobe = 1'b0;

    // every carrier offers one beat from the first clock after reset and holds it
    i_car_tvalid    = clock >= R ? '1 : '0;
    for (int b = 0; b < NUM_CHAINS * NUM_CARRIERS; b++) begin
      i_car_tdata[b*32+:32] = clock >= R ? 32'h1000_0800 + b : 32'h0;
    end

    // back-to-back reads, the first one set up in the first clock after reset
    transfer  = (clock - R) / 5;
    step      = (clock - R) % 5;
    i_psel    = clock >= R && transfer < TRANSFERS;
    i_penable = i_psel && step != 0;
    i_paddr   = i_psel ? apb_addr[transfer] : 16'h0;
    i_pwrite  = 1'b0;
    i_pwdata  = 32'h0;
    i_pstrb   = 4'h0;
    i_pprot   = 3'h0;

    // one read beat from an unmapped address, valid from the first clock after reset
    i_arvalid = clock >= R && handshake < 0;
    i_arid    = READ_ID;
    i_araddr  = 20'h4_0000;
    i_arlen   = 8'd0;
    i_arsize  = 3'd2;
    i_arburst = 2'd1;
    i_rready  = 1'b1;

    i_awvalid = 1'b0;
    i_awid    = 4'h0;
    i_awaddr  = 20'h0;
    i_awlen   = 8'd0;
    i_awsize  = 3'd2;
    i_awburst = 2'd1;
    i_wvalid  = 1'b0;
    i_wdata   = 32'h0;
    i_wstrb   = 4'h0;
    i_wlast   = 1'b0;
    i_bready  = 1'b1;
  endtask

  // outputs of one clock, sampled before the edge that ends it
  task automatic check();
    int   transfer;
    logic ready;
    logic read_beat;

    for (int c = 0; c < CHECKS; c++) failed[c] = 1'b0;

    if (clock == 0 && FROM_X) begin
      expect_unknown("o_car_tready", o_car_tready, tready_mask);
      expect_unknown("o_dac_tvalid", o_dac_tvalid, valid_mask);
      if (CHECK_ENGINE) expect_unknown("o_obs_tready", o_obs_tready, 1'b1);
      expect_unknown("o_pready", o_pready, 1'b1);
      expect_unknown("o_pslverr", o_pslverr, 1'b1);
      expect_unknown("o_awready", o_awready, 1'b1);
      expect_unknown("o_wready", o_wready, 1'b1);
      expect_unknown("o_arready", o_arready, 1'b1);
      expect_unknown("o_bvalid", o_bvalid, 1'b1);
      expect_unknown("o_rvalid", o_rvalid, 1'b1);
      expect_unknown("o_irq", o_irq, 1'b1);
      clocks[START_X]++;
    end

    if (clock >= 1 && clock <= R) begin
      expect_value(IN_RESET, "o_car_tready", o_car_tready & tready_mask, '0);
      expect_value(IN_RESET, "o_dac_tvalid", o_dac_tvalid & valid_mask, '0);
      expect_value(IN_RESET, "o_dac_tdata", o_dac_tdata & data_mask, '0);
      if (CHECK_ENGINE) begin
        expect_value(IN_RESET, "o_obs_tready", o_obs_tready, '0);
        expect_value(IN_RESET, "o_obs_chain_sel", o_obs_chain_sel, '0);
      end
      expect_value(IN_RESET, "o_pready", o_pready, '0);
      expect_value(IN_RESET, "o_pslverr", o_pslverr, '0);
      expect_value(IN_RESET, "o_prdata", o_prdata, '0);
      expect_value(IN_RESET, "o_awready", o_awready, '0);
      expect_value(IN_RESET, "o_wready", o_wready, '0);
      expect_value(IN_RESET, "o_arready", o_arready, '0);
      expect_value(IN_RESET, "o_bvalid", o_bvalid, '0);
      expect_value(IN_RESET, "o_rvalid", o_rvalid, '0);
      expect_value(IN_RESET, "o_irq", o_irq, '0);
      clocks[IN_RESET]++;
    end

    if (clock >= R) begin
      expect_known("o_car_tready", o_car_tready & tready_mask);
      expect_known("o_dac_tvalid", o_dac_tvalid & valid_mask);
      if (CHECK_ENGINE) begin
        expect_known("o_obs_tready", o_obs_tready);
        expect_known("o_obs_chain_sel", o_obs_chain_sel);
      end
      expect_known("o_pready", o_pready);
      expect_known("o_pslverr", o_pslverr);
      expect_known("o_awready", o_awready);
      expect_known("o_wready", o_wready);
      expect_known("o_bvalid", o_bvalid);
      expect_known("o_bid", o_bid);
      expect_known("o_bresp", o_bresp);
      expect_known("o_arready", o_arready);
      expect_known("o_rvalid", o_rvalid);
      expect_known("o_rid", o_rid);
      expect_known("o_rresp", o_rresp);
      expect_known("o_rlast", o_rlast);
      expect_known("o_irq", o_irq);
      clocks[KNOWN]++;

      // the carriers are disabled after reset, so no port opens
      if (CHAIN_MASK != 0) begin
        expect_value(CARRIER, "o_car_tready", o_car_tready & tready_mask, '0);
        clocks[CARRIER]++;
      end

      // no strobe has set the slot schedule, so no valid slot reaches the port
      if (CHAIN_MASK != 0) begin
        expect_value(DAC, "o_dac_tvalid", o_dac_tvalid & valid_mask, clock > R ? valid_mask : '0);
        expect_value(DAC, "o_dac_tdata", o_dac_tdata & data_mask, '0);
        clocks[DAC]++;
      end

      if (CHECK_ENGINE) begin
        expect_value(OBSERVATION, "o_obs_tready", o_obs_tready, clock > R);
        expect_value(OBSERVATION, "o_obs_chain_sel", o_obs_chain_sel, '0);
        clocks[OBSERVATION]++;
      end

      expect_value(INTERRUPT, "o_irq", o_irq, '0);
      clocks[INTERRUPT]++;

      // three wait states, ready in the fourth access clock
      transfer = (clock - R) / 5;
      ready = transfer < TRANSFERS && (clock - R) % 5 == 4;
      expect_value(APB, "o_pready", o_pready, ready);
      expect_value(APB, "o_pslverr", o_pslverr, ready && apb_error[transfer]);
      expect_value(APB, "o_prdata", o_prdata, ready && !apb_error[transfer] ? apb_data[transfer] : 32'h0);
      clocks[APB]++;

      expect_value(AXI_WRITE, "o_awready", o_awready, '0);
      expect_value(AXI_WRITE, "o_wready", o_wready, '0);
      expect_value(AXI_WRITE, "o_bvalid", o_bvalid, '0);
      clocks[AXI_WRITE]++;

      // accepted in the second clock after reset, the beat eight clocks after the handshake
      read_beat = handshake >= 0 && clock == handshake + 8;
      expect_value(AXI_READ, "o_arready", o_arready, clock == R + 1);
      expect_value(AXI_READ, "o_rvalid", o_rvalid, read_beat);
      expect_value(AXI_READ, "o_rid", o_rvalid ? o_rid : READ_ID, READ_ID);
      expect_value(AXI_READ, "o_rresp", o_rresp, read_beat ? DECERR : 2'b00);
      expect_value(AXI_READ, "o_rlast", o_rlast, read_beat);
      expect_value(AXI_READ, "o_rdata", o_rdata, '0);
      clocks[AXI_READ]++;
      if (o_arready === 1'b1 && i_arvalid && handshake < 0) handshake = clock;
      if (o_rvalid === 1'b1) read_beats++;
    end

    for (int c = 0; c < CHECKS; c++) failures[c] += failed[c];
  endtask

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  initial begin
    clock = 0;
    handshake = -1;
    read_beats = 0;
    drive();

    // clock 0 ends with the first rising edge, so its outputs are sampled before any edge
    #2;
    check();
    while (clock < CLOCKS - 1) begin
      @(posedge i_clk);
      #1;
      clock++;
      drive();
      @(negedge i_clk);
      check();
    end
    if (read_beats != 1) begin
      $display("FAIL %0s %0d read beats, expected 1", names[AXI_READ], read_beats);
      failures[AXI_READ]++;
    end
    for (int c = 0; c < CHECKS; c++) begin
      if ((c == CARRIER || c == DAC) && CHAIN_MASK == 0 || c == OBSERVATION && !CHECK_ENGINE) begin
        $display("CHECK %0s skipped: its units are stubbed", names[c]);
      end else if (c == START_X && !FROM_X) begin
        $display("CHECK %0s skipped: two-state simulation", names[c]);
      end else begin
        $display("CHECK %0s clocks %0d failed %0d", names[c], clocks[c], failures[c]);
      end
    end
    $display("GLS-TOP done clocks %0d", clock + 1);
    $finish;
  end

endmodule
