package crb_ctrl_pkg;

  import crb_pkg::*;

  // register port
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int APB_PROT_W = 3;
  localparam int REG_OFFSET_W = 12;
  localparam int REG_BLOCK_W = APB_ADDR_W - REG_OFFSET_W;
  localparam int REG_INDEX_W = 4;

  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic [REG_OFFSET_W-1:0] offset;
    logic [APB_DATA_W-1:0]   wdata;
    logic [APB_STRB_W-1:0]   strb;
  } crb_reg_cmd_t;

  typedef struct packed {
    logic                  valid;
    logic                  err;
    logic [APB_DATA_W-1:0] rdata;
  } crb_reg_rsp_t;

  // chain register decode
  localparam int REG_KIND_W = 5;

  typedef enum logic [REG_KIND_W-1:0] {
    REG_NONE,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_PLAN_ARM,
    REG_SWAP,
    REG_CAR_CTRL,
    REG_CAR_FREQ,
    REG_CAR_PHASE,
    REG_CFR_THRESH,
    REG_CFR_CTRL,
    REG_DPD_TAP,
    REG_DPD_TAP_ACTIVE,
    REG_OC_DELAY,
    REG_OC_GAIN,
    REG_OC_IQ_I,
    REG_OC_IQ_Q,
    REG_OC_DC,
    REG_OC_RAMP,
    REG_CNT_UNDERFLOW,
    REG_CNT_CHAIN,
    REG_CNT_STAGE,
    REG_DROPLOG_STATUS,
    REG_DROPLOG_INDEX,
    REG_DROPLOG_INFO
  } crb_reg_kind_t;

  // chain counters at 0x190 to 0x19c
  localparam int CNT_COMB_SAT = 0;
  localparam int CNT_DPD_SAT = 1;
  localparam int CNT_OUT_SAT = 2;
  localparam int CNT_DAC_DROP = 3;
  localparam int NUM_CHAIN_COUNTERS = 4;

  // stage counters, stride 0x10
  localparam int CNT_CFR_SAT = 0;
  localparam int CNT_PEAK_DET = 1;
  localparam int CNT_PEAK_DROP = 2;
  localparam int CNT_CFR_CLIP = 3;
  localparam int NUM_STAGE_COUNTERS = 4;

  // chain interrupt bits
  localparam int IRQ_DAC_DROP = 4;
  localparam int IRQ_COMB_SAT = 5;
  localparam int IRQ_CFR_SAT = 6;
  localparam int IRQ_PEAK_DROP = 7;
  localparam int IRQ_DPD_SAT = 8;
  localparam int IRQ_OUT_SAT = 9;
  localparam int IRQ_PLAN_DONE = 10;
  localparam int IRQ_SWAP_DONE = 11;
  localparam int CHAIN_IRQ_W = 12;

  // global interrupt bits
  localparam int IRQ_STROBE_ERR = 8;
  localparam int IRQ_EXT_LSB = 16;

  // external register blocks at 0x8000 to 0xffff, one per 4 KiB
  localparam int EXT_BLOCKS = 8;
  localparam int EXT_BLOCK_BASE = 8;
  localparam int EXT_ADAPT = 0;
  localparam int EXT_ADAPT_BLOCKS = 2;
  localparam int EXT_STATS = 4;
  localparam int EXT_PROTECT = 5;

  // carrier plan states
  localparam int PLAN_STATE_W = 3;

  typedef enum logic [PLAN_STATE_W-1:0] {
    PLAN_IDLE     = 3'b001,
    PLAN_ARMED    = 3'b010,
    PLAN_INFLIGHT = 3'b100
  } crb_plan_state_t;

  // byte lanes of pstrb as a bit mask
  function automatic logic [APB_DATA_W-1:0] strb_mask(input logic [APB_STRB_W-1:0] strb);
    logic [APB_DATA_W-1:0] mask;
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      mask[8*lane+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

  // register image after a write, byte lanes by pstrb
  function automatic logic [APB_DATA_W-1:0] apply_write(input logic [APB_DATA_W-1:0] current,
                                                        input logic [APB_DATA_W-1:0] wdata,
                                                        input logic [APB_STRB_W-1:0] strb);
    logic [APB_DATA_W-1:0] mask;
    mask = strb_mask(strb);
    return (current & ~mask) | (wdata & mask);
  endfunction

  // branch settings in CRB_CH_DPD_TAP, CRB_CH_DPD_TAP_ACTIVE and CRB_ADAPT_TAP
  localparam int TAP_MEM_DELAY_LSB = 0;
  localparam int TAP_LAG_LSB = 4;
  localparam int TAP_SOURCE_LSB = 8;
  localparam int TAP_INDEX_LSB = 12;

  function automatic logic [APB_DATA_W-1:0] tap_image(input crb_dpd_tap_t tap);
    logic [APB_DATA_W-1:0] image;
    image = '0;
    image[TAP_MEM_DELAY_LSB+:DPD_MEM_DELAY_W] = tap.mem_delay;
    image[TAP_LAG_LSB+:DPD_LAG_W] = tap.lag;
    image[TAP_SOURCE_LSB+:DPD_SOURCE_W] = tap.source;
    image[TAP_INDEX_LSB+:DPD_INDEX_W] = tap.index;
    return image;
  endfunction

  // the reserved bits of the image are dropped
  function automatic crb_dpd_tap_t tap_from_image(input logic [APB_DATA_W-1:0] image);
    crb_dpd_tap_t tap;
    logic         unused_reserved;
    unused_reserved = ^image;
    tap.mem_delay = image[TAP_MEM_DELAY_LSB+:DPD_MEM_DELAY_W];
    tap.lag = image[TAP_LAG_LSB+:DPD_LAG_W];
    tap.source = crb_dpd_source_e'(image[TAP_SOURCE_LSB+:DPD_SOURCE_W]);
    tap.index = crb_dpd_index_e'(image[TAP_INDEX_LSB+:DPD_INDEX_W]);
    return tap;
  endfunction

  // memory port
  localparam int AXI_ADDR_W = 20;
  localparam int AXI_DATA_W = 32;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_SIZE_W = 3;
  localparam int AXI_BURST_W = 2;
  localparam int AXI_RESP_W = 2;

  // unit region in the top address bits
  localparam int AXI_REGION_W = 4;

  localparam logic [AXI_BURST_W-1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_RESERVED = 2'b11;

  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_WORD = 3'd2;

  // ordered so that the worse response is the larger value
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_DECERR = 2'b11;

  // bursts answered with SLVERR on every beat
  function automatic logic burst_unsupported(
      input logic [AXI_SIZE_W-1:0] size, input logic [AXI_BURST_W-1:0] burst,
      input logic [1:0] addr_low, input logic [AXI_LEN_W-1:0] len);
    logic wrap_len_bad;
    wrap_len_bad = !(len inside {8'd1, 8'd3, 8'd7, 8'd15});
    return (size != AXI_SIZE_WORD) || (burst == AXI_BURST_RESERVED) || (addr_low != 2'b00)
        || ((burst == AXI_BURST_WRAP) && wrap_len_bad);
  endfunction

endpackage
