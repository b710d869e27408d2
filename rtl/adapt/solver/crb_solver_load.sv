module crb_solver_load
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_solver_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_start,
    input  logic            [  BASIS_MAX-1:0] i_used,
    output logic                              o_prob_rd_en,
    output logic            [PROB_ADDR_W-1:0] o_prob_rd_addr,
    input  crb_prob_entry_t                   i_prob_rd_data,
    output logic                              o_write,
    output work_addr_t                        o_write_addr,
    output crb_scomplex_t                     o_write_data,
    output logic                              o_cross,
    output idx_t                              o_cross_index,
    output crb_scomplex_t                     o_cross_value,
    output crb_sfloat_t                       o_sum,
    output crb_sfloat_t                       o_rmax
);

  localparam int N = BASIS_MAX;
  localparam int SUM_DELAY = PROB_RD_LATENCY + 1;
  localparam int SUM_W = ACC_W + 5;
  localparam int SUM_LOW_W = 26;
  localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam int SUM_LAST_DELAY = 2;

  typedef work_addr_t prob_diag_table_t[N];

  function automatic prob_diag_table_t prob_diag_table();
    prob_diag_table_t table_out;
    for (int j = 0; j < N; j++) begin
      table_out[j] = work_addr_t'(N * j - j * (j - 1) / 2);
    end
    return table_out;
  endfunction

  localparam prob_diag_table_t PROB_DIAG = prob_diag_table();

  localparam int ENTRY_KIND_W = 2;

  typedef enum logic [ENTRY_KIND_W-1:0] {
    E_DIAG,
    E_OFF,
    E_CROSS
  } entry_t;

  typedef struct packed {
    logic       valid;
    entry_t     kind;
    idx_t       a;
    idx_t       b;
    work_addr_t addr;
  } load_desc_t;

  // diagonal first, then every other address in order
  logic                     read_r;
  entry_t                   read_kind_r;
  idx_t                     read_a_r;
  idx_t                     read_b_r;
  logic   [PROB_ADDR_W-1:0] read_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r      <= 1'b0;
      read_kind_r <= E_DIAG;
      read_a_r    <= '0;
      read_b_r    <= '0;
      read_addr_r <= '0;
    end else if (i_start) begin
      read_r      <= 1'b1;
      read_kind_r <= E_DIAG;
      read_a_r    <= '0;
      read_b_r    <= '0;
      read_addr_r <= '0;
    end else if (read_r) begin
      case (read_kind_r)
        E_DIAG: begin
          if (read_a_r == idx_t'(N - 1)) begin
            read_kind_r <= E_OFF;
            read_a_r    <= '0;
            read_b_r    <= idx_t'(1);
            read_addr_r <= PROB_ADDR_W'(1);
          end else begin
            read_a_r    <= read_a_r + idx_t'(1);
            read_b_r    <= read_b_r + idx_t'(1);
            read_addr_r <= PROB_DIAG[read_a_r+idx_t'(1)];
          end
        end
        E_OFF: begin
          if (read_b_r != idx_t'(N - 1)) begin
            read_b_r    <= read_b_r + idx_t'(1);
            read_addr_r <= read_addr_r + PROB_ADDR_W'(1);
          end else if (read_a_r == idx_t'(N - 2)) begin
            read_kind_r <= E_CROSS;
            read_a_r    <= '0;
            read_addr_r <= PROB_ADDR_W'(MATRIX_ENTRIES);
          end else begin
            read_a_r    <= read_a_r + idx_t'(1);
            read_b_r    <= read_a_r + idx_t'(2);
            read_addr_r <= read_addr_r + PROB_ADDR_W'(2);
          end
        end
        default: begin
          if (read_a_r == idx_t'(N - 1)) begin
            read_r <= 1'b0;
          end else begin
            read_a_r    <= read_a_r + idx_t'(1);
            read_addr_r <= read_addr_r + PROB_ADDR_W'(1);
          end
        end
      endcase
    end
  end

  assign o_prob_rd_en   = read_r;
  assign o_prob_rd_addr = read_addr_r;

  // entry identity beside the data
  load_desc_t      load_r      [LOAD_LATENCY];
  crb_prob_entry_t prob_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < LOAD_LATENCY; d++) begin
        load_r[d].valid <= 1'b0;
      end
    end else begin
      load_r[0].valid <= read_r;
      for (int d = 1; d < LOAD_LATENCY; d++) begin
        load_r[d].valid <= load_r[d-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    load_r[0].kind <= read_kind_r;
    load_r[0].a    <= read_a_r;
    load_r[0].b    <= read_b_r;
    case (read_kind_r)
      E_DIAG:  load_r[0].addr <= work_addr(read_a_r, read_a_r);
      E_OFF:   load_r[0].addr <= work_addr(read_b_r, read_a_r);
      default: load_r[0].addr <= work_addr(idx_t'(N), read_a_r);
    endcase
    for (int d = 1; d < LOAD_LATENCY; d++) begin
      load_r[d].kind <= load_r[d-1].kind;
      load_r[d].a    <= load_r[d-1].a;
      load_r[d].b    <= load_r[d-1].b;
      load_r[d].addr <= load_r[d-1].addr;
    end
  end

  always_ff @(posedge i_clk) begin
    prob_data_r <= i_prob_rd_data;
  end

  // conversion of both parts
  logic          load_in_valid;
  logic          load_in_diag;
  idx_t          load_in_a;
  load_desc_t    load_out;
  crb_sfloat_t   conv_re;
  crb_sfloat_t   conv_im;
  crb_scomplex_t conv_conjugate;
  logic          conv_valid;
  logic          conv_im_valid;
  logic          load_used;
  logic          load_pair_used;

  assign load_in_valid  = load_r[SUM_DELAY-1].valid;
  assign load_in_diag   = load_r[SUM_DELAY-1].kind == E_DIAG;
  assign load_in_a      = load_r[SUM_DELAY-1].a;
  assign load_out       = load_r[LOAD_LATENCY-1];
  assign load_used      = i_used[load_out.a];
  assign load_pair_used = load_used && i_used[load_out.b];

  crb_solver_fix2sf #(
      .IN_W(ACC_W)
  ) u_conv_re (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(load_in_valid),
      .i_value(prob_data_r.re),
      .o_valid(conv_valid),
      .o_value(conv_re)
  );

  crb_solver_fix2sf #(
      .IN_W(ACC_W)
  ) u_conv_im (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(load_in_valid),
      .i_value(prob_data_r.im),
      .o_valid(conv_im_valid),
      .o_value(conv_im)
  );

  // working matrix entries, unused rows and columns zero with a unit diagonal
  assign conv_conjugate.re = conv_re;
  assign conv_conjugate.im = negate(conv_im);

  always_comb begin
    o_write      = load_out.valid;
    o_write_addr = load_out.addr;
    o_write_data = '0;
    case (load_out.kind)
      E_DIAG: begin
        o_write_data = real_value(load_used ? conv_re : SF_ONE);
      end
      E_OFF: begin
        if (load_pair_used) begin
          o_write_data = conv_conjugate;
        end
      end
      default: begin
        if (load_used) begin
          o_write_data = conv_conjugate;
        end
      end
    endcase
  end

  assign o_cross          = load_out.valid && load_out.kind == E_CROSS;
  assign o_cross_index    = load_out.a;
  assign o_cross_value.re = load_used ? conv_re : '0;
  assign o_cross_value.im = load_used ? conv_im : '0;

  // exact diagonal sum, the carry between its halves is registered
  logic [     SUM_LOW_W-1:0] sum_low_r;
  logic                      sum_carry_r;
  logic [    SUM_HIGH_W-1:0] sum_high_r;
  logic [         ACC_W-1:0] sum_in;
  logic [       SUM_LOW_W:0] sum_low;
  logic [SUM_LAST_DELAY-1:0] sum_last_r;

  assign sum_in  = (load_in_valid && load_in_diag && i_used[load_in_a]) ? prob_data_r.re : '0;
  assign sum_low = {1'b0, sum_low_r} + {1'b0, sum_in[SUM_LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      sum_low_r   <= '0;
      sum_carry_r <= 1'b0;
      sum_high_r  <= '0;
    end else begin
      sum_low_r <= sum_low[SUM_LOW_W-1:0];
      sum_carry_r <= sum_low[SUM_LOW_W];
      sum_high_r  <= sum_high_r + SUM_HIGH_W'(signed'(sum_in[ACC_W-1:SUM_LOW_W])) +
          SUM_HIGH_W'(sum_carry_r);
    end
  end

  // the last carry lands one clock after the last diagonal
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_last_r <= '0;
    end else begin
      sum_last_r <= {
        sum_last_r[SUM_LAST_DELAY-2:0], load_in_valid && load_in_diag && load_in_a == idx_t'(N - 1)
      };
    end
  end

  crb_sfloat_t sum_float;
  logic        sum_float_valid;

  crb_solver_fix2sf #(
      .IN_W(SUM_W)
  ) u_conv_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sum_last_r[SUM_LAST_DELAY-1]),
      .i_value({sum_high_r, sum_low_r}),
      .o_valid(sum_float_valid),
      .o_value(sum_float)
  );

  always_ff @(posedge i_clk) begin
    if (sum_float_valid) begin
      o_sum <= sum_float;
    end
  end

  // largest undamped diagonal, zero while no entry is used
  logic rmax_valid_r;
  logic rmax_larger;
  logic rmax_take;

  assign rmax_larger = less(o_rmax, conv_re);
  assign rmax_take = load_out.valid && load_out.kind == E_DIAG && load_used &&
      (!rmax_valid_r || rmax_larger);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      o_rmax       <= '0;
      rmax_valid_r <= 1'b0;
    end else if (rmax_take) begin
      o_rmax       <= conv_re;
      rmax_valid_r <= 1'b1;
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_conv_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    conv_valid == load_out.valid && conv_im_valid == load_out.valid)
  else $error("crb_solver_load: conversion out of step");

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_prob_rd_en |-> 32'(o_prob_rd_addr) < PROB_ENTRIES)
  else $error("crb_solver_load: read outside the problem");

  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_write |-> 32'(o_write_addr) < WORK_ENTRIES)
  else $error("crb_solver_load: write outside the working matrix");

  a_no_restart_while_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !read_r && !load_out.valid)
  else $error("crb_solver_load: start while a load is in flight");
`endif
  // verilog_format: on

endmodule
