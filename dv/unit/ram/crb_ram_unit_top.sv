module crb_ram_unit_top #(
    parameter int SHAPES = 10
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic [SHAPES-1:0][31:0] o_checks,
    output logic [SHAPES-1:0][31:0] o_errors
);

  // capture buffers, 2048x39 grid of 4 rows and 2 columns
  crb_ram_1rw_check #(
      .WORDS(8192),
      .WIDTH(64)
  ) u_capture (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_checks(o_checks[0]),
      .o_errors(o_errors[0])
  );

  // accumulator problem memory, 256x32 grid of 2 rows and 3 columns
  crb_ram_1rw_check #(
      .WORDS(324),
      .WIDTH(96)
  ) u_problem (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_checks(o_checks[1]),
      .o_errors(o_errors[1])
  );

  // LUT and pulse copies, one 256x32 macro without a grid
  crb_ram_1rw_check #(
      .WORDS(256),
      .WIDTH(32)
  ) u_direct_1rw (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_checks(o_checks[2]),
      .o_errors(o_errors[2])
  );

  // 256x32 grid of 2 rows and 3 columns with 26 padding bits
  crb_ram_1rw_check #(
      .WORDS(300),
      .WIDTH(70)
  ) u_padded_1rw (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_checks(o_checks[3]),
      .o_errors(o_errors[3])
  );

  // one 2048x39 row with 24 padding words
  crb_ram_1rw_check #(
      .WORDS(2024),
      .WIDTH(39)
  ) u_single_row_1rw (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_checks(o_checks[4]),
      .o_errors(o_errors[4])
  );

  // one 128x64 macro as a grid of one
  crb_ram_1rw_check #(
      .WORDS(100),
      .WIDTH(64)
  ) u_grid_128x64 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_checks(o_checks[5]),
      .o_errors(o_errors[5])
  );

  // pulse generators, delay lines and solver banks, one 128x64 register file without a grid
  crb_ram_1r1w_check #(
      .WORDS(128),
      .WIDTH(64)
  ) u_direct_1r1w (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_checks(o_checks[6]),
      .o_errors(o_errors[6])
  );

  // register file grid of 2 rows and 1 column
  crb_ram_1r1w_check #(
      .WORDS(256),
      .WIDTH(64)
  ) u_rows_1r1w (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_checks(o_checks[7]),
      .o_errors(o_errors[7])
  );

  // register file grid of 2 rows and 2 columns with 28 padding bits
  crb_ram_1r1w_check #(
      .WORDS(200),
      .WIDTH(100)
  ) u_padded_1r1w (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_checks(o_checks[8]),
      .o_errors(o_errors[8])
  );

  // register file grid of 1 row and 2 columns
  crb_ram_1r1w_check #(
      .WORDS(64),
      .WIDTH(100)
  ) u_single_row_1r1w (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_checks(o_checks[9]),
      .o_errors(o_errors[9])
  );

endmodule
