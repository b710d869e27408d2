module crb_ram_1r1w_check #(
    parameter int WORDS = 128,
    parameter int WIDTH = 64
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic [31:0] o_checks,
    output logic [31:0] o_errors
);

  localparam int ADDR_W = $clog2(WORDS);
  localparam int CHUNKS = (WIDTH + 31) / 32;

  logic              re_r;
  logic [ADDR_W-1:0] raddr_r;
  logic              we_r;
  logic [ADDR_W-1:0] waddr_r;
  logic [ WIDTH-1:0] wdata_r;
  logic [ WIDTH-1:0] wmask_r;
  logic              write_next;
  logic [ADDR_W-1:0] waddr_next;
  logic [ADDR_W-1:0] raddr_next;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] expected     [WORDS];
  logic              filling_r;
  logic [ADDR_W-1:0] fill_addr_r;
  logic              check_r;
  logic [ WIDTH-1:0] check_data_r;
  logic [      31:0] checks_r;
  logic [      31:0] errors_r;

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] bits;
    for (int c = 0; c < CHUNKS; c++) begin
      bits[c*32+:32] = $urandom;
    end
    return bits[WIDTH-1:0];
  endfunction

  crb_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_re   (re_r),
      .i_raddr(raddr_r),
      .o_rdata(rdata),
      .i_we   (we_r),
      .i_waddr(waddr_r),
      .i_wdata(wdata_r),
      .i_wmask(wmask_r)
  );

  // every word written whole once, then random masked writes and reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filling_r <= 1'b1;
      fill_addr_r <= '0;
      re_r <= 1'b0;
      we_r <= 1'b0;
      check_r <= 1'b0;
    end else begin
      check_r <= re_r;
      if (we_r) begin
        expected[waddr_r] <= (expected[waddr_r] & ~wmask_r) | (wdata_r & wmask_r);
      end
      if (re_r) begin
        check_data_r <= expected[raddr_r];
      end

      wdata_r <= random_word();
      if (filling_r) begin
        re_r <= 1'b0;
        we_r <= 1'b1;
        waddr_r <= fill_addr_r;
        wmask_r <= '1;
        fill_addr_r <= fill_addr_r + 1'b1;
        filling_r <= (32'(fill_addr_r) != WORDS - 1);
      end else begin
        write_next = ($urandom_range(1) != 0);
        waddr_next = ADDR_W'($urandom_range(WORDS - 1));
        raddr_next = ADDR_W'($urandom_range(WORDS - 1));
        we_r <= write_next;
        waddr_r <= waddr_next;
        raddr_r <= raddr_next;
        wmask_r <= random_word();
        // the macro leaves a read of the word being written undefined
        re_r <= ($urandom_range(3) != 0) && !(write_next && raddr_next == waddr_next);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_r <= '0;
      errors_r <= '0;
    end else if (check_r) begin
      checks_r <= checks_r + 1;
      if (rdata != check_data_r) begin
        errors_r <= errors_r + 1;
        if (errors_r == 0) begin
          $display("%m: read data %h, expected %h", rdata, check_data_r);
        end
      end
    end
  end

  assign o_checks = checks_r;
  assign o_errors = errors_r;

endmodule
