module crb_ram_1r1w_grid #(
    parameter int WORDS  = 256,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask
);

  localparam int MACRO_WORDS = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int MACRO_PINS = 2 + 2 * MACRO_ADDR_W + 2 * MACRO_WIDTH;
  localparam int PINS_W = ROWS * COLUMNS * MACRO_PINS;

  logic [MACRO_ADDR_W+ROW_W-1:0] raddr_wide;
  logic [MACRO_ADDR_W+ROW_W-1:0] waddr_wide;
  logic [             ROW_W-1:0] read_row;
  logic [             ROW_W-1:0] read_row_r;
  logic [             ROW_W-1:0] write_row;
  logic [          PADDED_W-1:0] wdata_padded;
  logic [          PADDED_W-1:0] wmask_padded;
  logic [          PADDED_W-1:0] rdata_row    [ROWS];
  logic [          PADDED_W-1:0] rdata_padded;
  logic [            PINS_W-1:0] macro_pins;
  logic [            PINS_W-1:0] macro_pins_held;
  logic                          unused_bits;

  always_comb begin
    raddr_wide = '0;
    raddr_wide[ADDR_W-1:0] = i_raddr;
    waddr_wide = '0;
    waddr_wide[ADDR_W-1:0] = i_waddr;
    wdata_padded = '0;
    wdata_padded[WIDTH-1:0] = i_wdata;
    wmask_padded = '0;
    wmask_padded[WIDTH-1:0] = i_wmask;
  end

  if (ROWS > 1) begin : g_row
    assign read_row  = raddr_wide[MACRO_ADDR_W+:ROW_W];
    assign write_row = waddr_wide[MACRO_ADDR_W+:ROW_W];
  end else begin : g_single_row
    assign read_row  = '0;
    assign write_row = '0;
  end

  // the row select follows the read, so the latency stays one clock
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      read_row_r <= read_row;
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
    logic row_re;
    logic row_we;

    assign row_re = i_re && (32'(read_row) == r);
    assign row_we = i_we && (32'(write_row) == r);

    for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
      localparam int BASE = (r * COLUMNS + c) * MACRO_PINS;

      logic                    re_held;
      logic [MACRO_ADDR_W-1:0] raddr_held;
      logic                    we_held;
      logic [MACRO_ADDR_W-1:0] waddr_held;
      logic [ MACRO_WIDTH-1:0] wdata_held;
      logic [ MACRO_WIDTH-1:0] wmask_held;

      assign macro_pins[BASE+:MACRO_PINS] = {
        row_re,
        raddr_wide[MACRO_ADDR_W-1:0],
        row_we,
        waddr_wide[MACRO_ADDR_W-1:0],
        wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH],
        wmask_padded[c*MACRO_WIDTH+:MACRO_WIDTH]
      };
      assign {re_held, raddr_held, we_held, waddr_held, wdata_held, wmask_held} = macro_pins_held[BASE+:MACRO_PINS];

      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (re_held),
          .raddr_in (raddr_held),
          .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (i_clk),
          .wen_in   (we_held),
          .waddr_in (waddr_held),
          .wdata_in (wdata_held),
          .wmask_in (wmask_held)
      );
    end
  end

  assign rdata_padded = rdata_row[read_row_r];
  assign o_rdata      = rdata_padded[WIDTH-1:0];

  // padding columns and the row bit of a single row
  assign unused_bits  = ^{raddr_wide, waddr_wide, rdata_padded};

endmodule
