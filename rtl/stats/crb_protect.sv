module crb_protect
  import crb_pkg::*;
  import crb_ctrl_pkg::*;
  import crb_stats_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_chain_flush[NUM_CHAINS],
    input  crb_stream_t  i_dpd_in     [NUM_CHAINS],
    input  crb_stream_t  i_dpd_out    [NUM_CHAINS],
    output logic         o_trip       [NUM_CHAINS],
    output logic         o_bypass     [NUM_CHAINS],
    input  crb_reg_cmd_t i_reg_cmd,
    output crb_reg_rsp_t o_reg_rsp,
    output logic         o_irq
);

  localparam int INDEX_W = 3;
  localparam int RATIO_LSB = 8;
  localparam int ALARM_W = RATIO_LSB + NUM_CHAINS_MAX;
  localparam logic [ALARM_W-1:0] ALARM_IMPLEMENTED =
      ALARM_W'(((1 << NUM_CHAINS) - 1) << RATIO_LSB) | ALARM_W'((1 << NUM_CHAINS) - 1);
  localparam logic [WINDOW_LOG2_W-1:0] WINDOW_LOG2_RESET = WINDOW_LOG2_W'(WINDOW_LOG2_MAX);

  localparam int PROT_REG_W = 4;

  typedef enum logic [PROT_REG_W-1:0] {
    PROT_NONE,
    PROT_ALARM,
    PROT_IRQ_ENABLE,
    PROT_CH_CTRL,
    PROT_CH_POWER_LIMIT,
    PROT_CH_RATIO_LIMIT,
    PROT_CH_FLOOR,
    PROT_CH_OUT_POWER,
    PROT_CH_IN_POWER
  } crb_prot_reg_t;

  // settings per chain
  logic                               power_en_r   [NUM_CHAINS];
  logic                               ratio_en_r   [NUM_CHAINS];
  logic          [ WINDOW_LOG2_W-1:0] window_log2_r[NUM_CHAINS];
  logic          [SAMPLE_POWER_W-1:0] power_limit_r[NUM_CHAINS];
  logic          [       RATIO_W-1:0] ratio_limit_r[NUM_CHAINS];
  logic          [SAMPLE_POWER_W-1:0] floor_r      [NUM_CHAINS];

  // alarms
  logic          [       ALARM_W-1:0] alarm_r;
  logic          [       ALARM_W-1:0] alarm_set;
  logic          [       ALARM_W-1:0] alarm_clear;
  logic          [       ALARM_W-1:0] enable_r;
  logic                               power_trip   [NUM_CHAINS];
  logic                               ratio_trip   [NUM_CHAINS];
  logic          [SAMPLE_POWER_W-1:0] out_mean     [NUM_CHAINS];
  logic          [SAMPLE_POWER_W-1:0] in_mean      [NUM_CHAINS];
  logic                               restart      [NUM_CHAINS];
  crb_reg_rsp_t                       rsp_r;

  // access decode
  crb_prot_reg_t                      kind;
  logic          [       INDEX_W-1:0] chain;
  logic          [    APB_DATA_W-1:0] value;
  logic          [    APB_DATA_W-1:0] merged;
  logic          [ WINDOW_LOG2_W-1:0] window_new;
  logic                               range_bad;
  logic                               access_err;
  logic                               write_en;

  // address decode, chain blocks of 0x20 from 0x040
  always_comb begin
    kind  = PROT_NONE;
    chain = i_reg_cmd.offset[7:5] - INDEX_W'(2);

    if (i_reg_cmd.offset == 12'h000) begin
      kind = PROT_ALARM;
    end else if (i_reg_cmd.offset == 12'h004) begin
      kind = PROT_IRQ_ENABLE;
    end else if ((i_reg_cmd.offset[11:8] == 4'h0) && (i_reg_cmd.offset[7:5] >= 3'd2)
                 && (32'(chain) < NUM_CHAINS)) begin
      case (i_reg_cmd.offset[4:2])
        3'd0: kind = PROT_CH_CTRL;
        3'd1: kind = PROT_CH_POWER_LIMIT;
        3'd2: kind = PROT_CH_RATIO_LIMIT;
        3'd3: kind = PROT_CH_FLOOR;
        3'd4: kind = PROT_CH_OUT_POWER;
        3'd5: kind = PROT_CH_IN_POWER;
        default: kind = PROT_NONE;
      endcase
    end
  end

  // read image of the addressed register
  always_comb begin
    value = '0;
    case (kind)
      PROT_ALARM: value[ALARM_W-1:0] = alarm_r;
      PROT_IRQ_ENABLE: value[ALARM_W-1:0] = enable_r;
      default: begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (32'(chain) == c) begin
            case (kind)
              PROT_CH_CTRL: value = {20'd0, window_log2_r[c], 6'd0, ratio_en_r[c], power_en_r[c]};
              PROT_CH_POWER_LIMIT: value = power_limit_r[c];
              PROT_CH_RATIO_LIMIT: value = {16'd0, ratio_limit_r[c]};
              PROT_CH_FLOOR: value = floor_r[c];
              PROT_CH_OUT_POWER: value = out_mean[c];
              PROT_CH_IN_POWER: value = in_mean[c];
              default: value = '0;
            endcase
          end
        end
      end
    endcase
  end

  // write merge and range check
  always_comb begin
    merged = apply_write(value, i_reg_cmd.wdata, i_reg_cmd.strb);
    window_new = merged[8+:WINDOW_LOG2_W];
    range_bad = (kind == PROT_CH_CTRL) && ((window_new < WINDOW_LOG2_W'(WINDOW_LOG2_MIN))
                                        || (window_new > WINDOW_LOG2_W'(WINDOW_LOG2_MAX)));
    access_err = (kind == PROT_NONE) || (i_reg_cmd.write && range_bad);
    write_en = i_reg_cmd.valid && i_reg_cmd.write && !access_err;
  end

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
      for (int c = 0; c < NUM_CHAINS; c++) begin
        power_en_r[c]    <= 1'b0;
        ratio_en_r[c]    <= 1'b0;
        window_log2_r[c] <= WINDOW_LOG2_RESET;
        power_limit_r[c] <= '1;
        ratio_limit_r[c] <= '1;
        floor_r[c]       <= '0;
      end
    end else if (write_en) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (32'(chain) == c) begin
          case (kind)
            PROT_CH_CTRL: begin
              power_en_r[c]    <= merged[0];
              ratio_en_r[c]    <= merged[1];
              window_log2_r[c] <= window_new;
            end
            PROT_CH_POWER_LIMIT: power_limit_r[c] <= merged;
            PROT_CH_RATIO_LIMIT: ratio_limit_r[c] <= merged[RATIO_W-1:0];
            PROT_CH_FLOOR: floor_r[c] <= merged;
            default: ;
          endcase
        end
      end
    end
  end

  // chains
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    assign restart[c] = write_en && (kind == PROT_CH_CTRL) && (32'(chain) == c);

    crb_protect_chain u_chain (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_chain_flush[c]),
        .i_restart    (restart[c]),
        .i_in_valid   (i_dpd_in[c].valid),
        .i_in_pair    (i_dpd_in[c].sample),
        .i_out_valid  (i_dpd_out[c].valid),
        .i_out_pair   (i_dpd_out[c].sample),
        .i_power_en   (power_en_r[c]),
        .i_ratio_en   (ratio_en_r[c]),
        .i_window_log2(window_log2_r[c]),
        .i_power_limit(power_limit_r[c]),
        .i_ratio_limit(ratio_limit_r[c]),
        .i_floor      (floor_r[c]),
        .o_power_trip (power_trip[c]),
        .o_ratio_trip (ratio_trip[c]),
        .o_out_mean   (out_mean[c]),
        .o_in_mean    (in_mean[c])
    );
  end

  // alarms, a trip in the clearing clock keeps its alarm
  always_comb begin
    alarm_set = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      alarm_set[c] = power_trip[c];
      alarm_set[RATIO_LSB+c] = ratio_trip[c];
    end
    alarm_clear = '0;
    if (write_en && (kind == PROT_ALARM)) begin
      alarm_clear = ALARM_W'(i_reg_cmd.wdata & strb_mask(i_reg_cmd.strb));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alarm_r  <= '0;
      enable_r <= '0;
    end else begin
      alarm_r <= ((alarm_r & ~alarm_clear) | alarm_set) & ALARM_IMPLEMENTED;
      if (write_en && (kind == PROT_IRQ_ENABLE))
        enable_r <= merged[ALARM_W-1:0] & ALARM_IMPLEMENTED;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      o_trip[c]   = alarm_r[c];
      o_bypass[c] = alarm_r[RATIO_LSB+c];
    end
  end

  assign o_irq = |(alarm_r & enable_r);

`ifndef SYNTHESIS
  // verilog_format: off
  a_response_next_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.valid == $past(i_reg_cmd.valid))
  else $error("crb_protect: response not in the clock after its command");

  a_error_without_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.err |-> o_reg_rsp.rdata == '0)
  else $error("crb_protect: error response with read data");

  a_alarm_falls_on_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> (($past(alarm_r) & ~alarm_r) & ~$past(alarm_clear)) == '0)
  else $error("crb_protect: alarm fell without a clearing write");

  a_alarm_implemented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alarm_r & ~ALARM_IMPLEMENTED) == '0)
  else $error("crb_protect: alarm of a chain that is not built");
  // verilog_format: on
`endif

endmodule
