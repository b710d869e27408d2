module crb_dpd_branch
  import crb_pkg::*;
  import crb_dpd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // sample window, newest first
    input crb_dpd_signal_t    i_window_signal[WINDOW_SAMPLES],
    input crb_dpd_index_set_t i_window_index [WINDOW_SAMPLES],
    input logic               i_select_valid,

    // delays, sources and bank
    input  crb_dpd_tap_t i_tap,
    output crb_dpd_tap_t o_tap_active,
    input  logic         i_swap,
    output logic         o_bank,

    // shadow bank access
    input  crb_lut_access_t                  i_access,
    output logic            [MEM_DATA_W-1:0] o_access_rdata,

    output crb_dpd_term_t o_term[LANES]
);

  localparam int BANKS = 2;
  localparam int COPIES = LANES;
  localparam int READ_DELAY = 2;
  localparam int WINDOW_SEL_W = $clog2(WINDOW_SAMPLES);

  typedef logic signed [PRODUCT_W-1:0] product_t;

  typedef struct packed {
    product_t ii;
    product_t qq;
    product_t iq;
    product_t qi;
  } products_t;

  logic                            swap_r;
  logic                            read_r;
  logic                            bank_r;
  crb_dpd_tap_t                    tap_active_r;
  crb_dpd_tap_t                    tap_use;

  crb_band_iq_t                    select_data_r [     LANES];
  crb_lut_index_t                  select_index_r[     LANES];
  crb_band_iq_t                    data_r        [READ_DELAY] [ LANES];
  logic                            read_bank_r   [READ_DELAY];
  logic                            access_bank_r [READ_DELAY];

  logic                            ram_en        [     BANKS] [COPIES];
  logic                            ram_we        [     BANKS] [COPIES];
  logic           [LUT_ADDR_W-1:0] ram_addr      [     BANKS] [COPIES];
  logic           [MEM_DATA_W-1:0] ram_rdata     [     BANKS] [COPIES];
  logic           [MEM_DATA_W-1:0] ram_q_r       [     BANKS] [COPIES];

  products_t                       products_r    [     LANES];
  crb_dpd_term_t                   term_r        [     LANES];

  // swap at the marked beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_r <= 1'b0;
      bank_r <= 1'b0;
      tap_active_r <= '0;
    end else begin
      swap_r <= i_swap;
      if (swap_r) begin
        bank_r <= !bank_r;
        tap_active_r <= i_tap;
      end
    end
  end

  // the marked beat already selects with the new delays and sources
  assign tap_use = swap_r ? i_tap : tap_active_r;

  assign o_tap_active = tap_active_r;
  assign o_bank = bank_r;

  // data and index select
  for (genvar l = 0; l < LANES; l++) begin : g_select
    logic            [WINDOW_SEL_W-1:0] data_pos;
    logic            [WINDOW_SEL_W-1:0] index_pos;
    crb_dpd_signal_t                    signal;
    crb_band_iq_t                       data;

    assign data_pos = WINDOW_SEL_W'(LANES - 1 - l + DATA_DELAY_BASE)
                    + WINDOW_SEL_W'(tap_use.mem_delay);
    assign index_pos = data_pos + WINDOW_SEL_W'(tap_use.lag);
    assign signal = i_window_signal[data_pos];

    // the register file refuses source 3, which would select u here
    always_comb begin
      case (tap_use.source)
        DPD_SOURCE_A: data = signal.a;
        DPD_SOURCE_B: data = signal.b;
        default: begin
          data.i = BAND_W'(signal.u.i);
          data.q = BAND_W'(signal.u.q);
        end
      endcase
    end

    always_ff @(posedge i_clk) begin
      select_data_r[l]  <= data;
      select_index_r[l] <= i_window_index[index_pos][tap_use.index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_select_valid;
    end
  end

  // table banks, two copies each
  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    for (genvar c = 0; c < COPIES; c++) begin : g_copy
      logic active;

      assign active = (bank_r == 1'(k));

      always_comb begin
        if (active) begin
          ram_en[k][c]   = read_r;
          ram_we[k][c]   = 1'b0;
          ram_addr[k][c] = select_index_r[c];
        end else begin
          ram_en[k][c]   = i_access.en && (i_access.write || (c == 0));
          ram_we[k][c]   = i_access.en && i_access.write;
          ram_addr[k][c] = i_access.addr;
        end
      end

      crb_ram_1rw #(
          .WORDS(LUT_ENTRIES),
          .WIDTH(MEM_DATA_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en[k][c]),
          .i_we   (ram_we[k][c]),
          .i_addr (ram_addr[k][c]),
          .i_wdata(i_access.wdata),
          .o_rdata(ram_rdata[k][c])
      );

      always_ff @(posedge i_clk) begin
        ram_q_r[k][c] <= ram_rdata[k][c];
      end
    end
  end

  // data and bank delays over the table read
  always_ff @(posedge i_clk) begin
    data_r[0] <= select_data_r;
    for (int d = 1; d < READ_DELAY; d++) begin
      data_r[d] <= data_r[d-1];
    end
    read_bank_r[0]   <= bank_r;
    access_bank_r[0] <= !bank_r;
    for (int d = 1; d < READ_DELAY; d++) begin
      read_bank_r[d]   <= read_bank_r[d-1];
      access_bank_r[d] <= access_bank_r[d-1];
    end
  end

  assign o_access_rdata = ram_q_r[access_bank_r[READ_DELAY-1]][0];

  // complex product
  for (genvar l = 0; l < LANES; l++) begin : g_product
    logic         [MEM_DATA_W-1:0] word;
    crb_iq_t                       gain;
    crb_band_iq_t                  data;

    assign word = ram_q_r[read_bank_r[READ_DELAY-1]][l];
    assign gain = crb_iq_t'(word);
    assign data = data_r[READ_DELAY-1][l];

    always_ff @(posedge i_clk) begin
      products_r[l].ii <= data.i * gain.i;
      products_r[l].qq <= data.q * gain.q;
      products_r[l].iq <= data.i * gain.q;
      products_r[l].qi <= data.q * gain.i;
    end

    always_ff @(posedge i_clk) begin
      term_r[l].i <= TERM_W'(products_r[l].ii) - TERM_W'(products_r[l].qq);
      term_r[l].q <= TERM_W'(products_r[l].iq) + TERM_W'(products_r[l].qi);
    end

    assign o_term[l] = term_r[l];
  end

`ifndef SYNTHESIS
  for (genvar k = 0; k < BANKS; k++) begin : g_check
    for (genvar c = 0; c < COPIES; c++) begin : g_copy
      a_no_datapath_shadow_read :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ram_en[k][c] && (bank_r != 1'(k))) |-> i_access.en)
      else $error("crb_dpd_branch: datapath read of the shadow bank");

      a_no_active_write :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we[k][c] |-> (bank_r != 1'(k)))
      else $error("crb_dpd_branch: write to the active bank");
    end
  end

  a_swap_flips_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_r |=> (bank_r != $past(bank_r)))
  else $error("crb_dpd_branch: swap without a bank flip");
`endif

endmodule
