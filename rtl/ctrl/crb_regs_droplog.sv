module crb_regs_droplog
  import crb_pkg::*;
#(
    parameter int NUM_STAGES = 3,
    parameter int ENTRY_W = $clog2(DROP_LOG_DEPTH),
    parameter int COUNT_W = $clog2(DROP_LOG_DEPTH + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic                        i_valid   [NUM_STAGES],
    input  crb_drop_rec_t               i_rec     [NUM_STAGES],
    input  logic          [ENTRY_W-1:0] i_entry,
    output logic          [COUNT_W-1:0] o_count,
    output logic                        o_overflow,
    output crb_drop_rec_t               o_rec
);

  logic                        valid_r       [    NUM_STAGES];
  crb_drop_rec_t               rec_r         [    NUM_STAGES];
  crb_drop_rec_t               entry_r       [DROP_LOG_DEPTH];
  logic          [COUNT_W-1:0] count_r;
  logic          [COUNT_W-1:0] count_nxt;
  logic                        overflow_r;
  logic                        overflow_nxt;

  logic                        any_valid;
  logic                        extra_valid;
  crb_drop_rec_t               first_rec;
  logic          [COUNT_W-1:0] count_base;
  logic                        overflow_base;
  logic                        store;

  // stage records
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (!i_rst_n) begin
        valid_r[s] <= 1'b0;
      end else begin
        valid_r[s] <= i_valid[s];
      end
      rec_r[s] <= i_rec[s];
    end
  end

  // lowest stage wins, the rest overflow
  always_comb begin
    any_valid   = 1'b0;
    extra_valid = 1'b0;
    first_rec   = rec_r[0];
    for (int s = NUM_STAGES - 1; s >= 0; s--) begin
      if (valid_r[s]) begin
        extra_valid = extra_valid | any_valid;
        any_valid   = 1'b1;
        first_rec   = rec_r[s];
      end
    end
  end

  // fill and overflow
  always_comb begin
    count_base = i_clear ? '0 : count_r;
    overflow_base = i_clear ? 1'b0 : overflow_r;
    store = any_valid && (count_base < COUNT_W'(DROP_LOG_DEPTH));
    count_nxt = store ? count_base + 1'b1 : count_base;
    overflow_nxt = overflow_base | extra_valid | (any_valid && !store);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      overflow_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      overflow_r <= overflow_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (store) begin
      entry_r[count_base[ENTRY_W-1:0]] <= first_rec;
    end
  end

  // entries beyond the fill read zero
  assign o_count = count_r;
  assign o_overflow = overflow_r;
  assign o_rec = (COUNT_W'(i_entry) < count_r) ? entry_r[i_entry] : '0;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DROP_LOG_DEPTH))
  else $error("crb_regs_droplog: count %0d beyond depth", count_r);

  a_full_sets_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    any_valid && !i_clear && (count_r == COUNT_W'(DROP_LOG_DEPTH)) |=> overflow_r)
  else $error("crb_regs_droplog: record lost without overflow");

  // verilog_format: off
  c_drop_log_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) any_valid && !store);

  c_drops_same_clock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) extra_valid);

  c_clear_with_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear && any_valid);
  // verilog_format: on
`endif

endmodule
