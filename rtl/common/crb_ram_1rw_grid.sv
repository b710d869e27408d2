module crb_ram_1rw_grid #(
    parameter int WORDS  = 8192,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  typedef enum int {
    MACRO_2048X39,
    MACRO_256X32,
    MACRO_128X64,
    MACRO_256X256,
    MACRO_64X256
  } macro_t;

  localparam int CANDIDATES = 5;
  localparam int CANDIDATE_WORDS[CANDIDATES] = '{2048, 256, 128, 256, 64};
  localparam int CANDIDATE_WIDTH[CANDIDATES] = '{39, 32, 64, 256, 256};
  // liberty areas in um^2, times 1000
  localparam int CANDIDATE_AREA[CANDIDATES] = '{3353857, 343985, 343985, 2751883, 1517411};

  // deep memories take the 2048 x 39 macro, the others the grid of least area
  function automatic macro_t pick_macro();
    macro_t best;
    longint best_area;
    longint area;
    int rows;
    int columns;
    best = MACRO_2048X39;
    best_area = 0;
    if (WORDS <= 1024) begin
      for (int m = 1; m < CANDIDATES; m++) begin
        rows = (WORDS + CANDIDATE_WORDS[m] - 1) / CANDIDATE_WORDS[m];
        columns = (WIDTH + CANDIDATE_WIDTH[m] - 1) / CANDIDATE_WIDTH[m];
        area = longint'(rows) * longint'(columns) * longint'(CANDIDATE_AREA[m]);
        if (m == 1 || area < best_area) begin
          best = macro_t'(m);
          best_area = area;
        end
      end
    end
    return best;
  endfunction

  localparam macro_t MACRO = pick_macro();
  localparam int MACRO_WORDS = CANDIDATE_WORDS[MACRO];
  localparam int MACRO_WIDTH = CANDIDATE_WIDTH[MACRO];
  localparam int MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int MACRO_PINS = 2 + MACRO_ADDR_W + MACRO_WIDTH;
  localparam int PINS_W = ROWS * COLUMNS * MACRO_PINS;

  logic [MACRO_ADDR_W+ROW_W-1:0] addr_wide;
  logic [      MACRO_ADDR_W-1:0] macro_addr;
  logic [             ROW_W-1:0] row;
  logic [             ROW_W-1:0] row_r;
  logic [          PADDED_W-1:0] wdata_padded;
  logic [          PADDED_W-1:0] rdata_row    [ROWS];
  logic [          PADDED_W-1:0] rdata_padded;
  logic [            PINS_W-1:0] macro_pins;
  logic [            PINS_W-1:0] macro_pins_held;
  logic                          unused_bits;

  always_comb begin
    addr_wide = '0;
    addr_wide[ADDR_W-1:0] = i_addr;
    wdata_padded = '0;
    wdata_padded[WIDTH-1:0] = i_wdata;
  end

  assign macro_addr = addr_wide[MACRO_ADDR_W-1:0];

  if (ROWS > 1) begin : g_row
    assign row = addr_wide[MACRO_ADDR_W+:ROW_W];
  end else begin : g_single_row
    assign row = '0;
  end

  // the row select follows the read, so the latency stays one clock
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      row_r <= row;
    end
  end

  // Every input pin but the clocks gets a hold buffer of its own, because the macros' hold time is
  // longer than the clock-to-output delay of a flip-flop at the fast corner. One instance serves every
  // macro, so that the synthesis split does not make the buffers a unit of their own.
  crb_ram_hold_buf #(
      .WIDTH(PINS_W)
  ) u_hold (
      .i_data(macro_pins),
      .o_data(macro_pins_held)
  );

  for (genvar r = 0; r < ROWS; r++) begin : g_rows
    logic row_en;

    assign row_en = i_en && (32'(row) == r);

    for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
      localparam int BASE = (r * COLUMNS + c) * MACRO_PINS;

      logic                    en_held;
      logic                    we_held;
      logic [MACRO_ADDR_W-1:0] addr_held;
      logic [ MACRO_WIDTH-1:0] wd_held;
      logic [ MACRO_WIDTH-1:0] rd;

      assign macro_pins[BASE+:MACRO_PINS] = {row_en, i_we, macro_addr, wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]};
      assign {en_held, we_held, addr_held, wd_held} = macro_pins_held[BASE+:MACRO_PINS];
      assign rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

      if (MACRO == MACRO_2048X39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (en_held),
            .we_in  (we_held),
            .addr_in(addr_held),
            .wd_in  (wd_held),
            .rd_out (rd)
        );
      end else if (MACRO == MACRO_256X256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (en_held),
            .we_in  (we_held),
            .addr_in(addr_held),
            .wd_in  (wd_held),
            .rd_out (rd)
        );
      end else if (MACRO == MACRO_256X32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (en_held),
            .we_in  (we_held),
            .addr_in(addr_held),
            .wd_in  (wd_held),
            .rd_out (rd)
        );
      end else if (MACRO == MACRO_128X64) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (en_held),
            .we_in  (we_held),
            .addr_in(addr_held),
            .wd_in  (wd_held),
            .rd_out (rd)
        );
      end else begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (en_held),
            .we_in  (we_held),
            .addr_in(addr_held),
            .wd_in  (wd_held),
            .rd_out (rd)
        );
      end
    end
  end

  assign rdata_padded = rdata_row[row_r];
  assign o_rdata      = rdata_padded[WIDTH-1:0];

  // padding columns and the row bit of a single row
  assign unused_bits  = ^{addr_wide, rdata_padded};

endmodule
