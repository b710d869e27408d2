module crb_cfr_cancel
  import crb_pkg::*;
  import crb_cfr_pkg::*;
#(
    parameter int STAGE = 0,
    parameter int NUM_GENERATORS = 8
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  crb_pair_t          i_pair,
    input  logic               i_alloc_valid,
    input  logic               i_alloc_marker,
    input  logic               i_sub_bypass,
    input  logic               i_out_valid,
    input  crb_cfr_peak_t      i_peak,
    input  logic               i_plan_inflight,
    input  crb_cfr_gen_write_t i_write,
    output crb_pair_t          o_sample,
    output crb_event_t         o_sat,
    output logic               o_bank,
    output logic               o_draining,
    output logic               o_plan_done,
    output crb_event_t         o_peak_det,
    output crb_event_t         o_peak_drop,
    output logic               o_drop_valid,
    output crb_drop_rec_t      o_drop_rec
);

  localparam int READ_LAG = CFR_SUB_OFFSET - 2;
  localparam int COUNT_W = SAMPLE_INDEX_W - 1;
  localparam int PARTS = 2;
  localparam int LEVEL1_SUMS = CFR_TREE_LEAVES / 2;
  localparam int LEVEL2_SUMS = CFR_TREE_LEAVES / 4;
  localparam logic [CFR_FRAC_W-1:0] HALF = CFR_FRAC_W'(1) << (CFR_FRAC_W - 1);

  typedef logic signed [CFR_SUM_W-1:0] sum_t;
  typedef logic signed [CFR_DIFF_W-1:0] diff_t;
  typedef logic [CFR_DELAY_ADDR_W-1:0] delay_addr_t;

  // bank select, flipped by the plan marker at the allocation point
  logic bank_r;
  logic flipped_r;
  logic marker;
  logic flush_flip;
  logic bank_use;

  assign marker     = i_alloc_marker && !i_flush;
  assign flush_flip = i_flush && i_plan_inflight && !flipped_r;
  assign bank_use   = bank_r ^ marker;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r    <= 1'b0;
      flipped_r <= 1'b0;
    end else begin
      bank_r    <= bank_r ^ (marker || flush_flip);
      flipped_r <= i_plan_inflight && (flipped_r || marker || flush_flip);
    end
  end

  assign o_bank = bank_r;

  // lowest free generator
  logic [NUM_GENERATORS-1:0] free;
  logic [NUM_GENERATORS-1:0] busy;
  logic [NUM_GENERATORS-1:0] gen_bank;
  logic [NUM_GENERATORS-1:0] alloc;
  logic                      peak_valid;
  logic                      drop;

  assign peak_valid = i_peak.valid && !i_flush;

  always_comb begin
    alloc = '0;
    for (int g = NUM_GENERATORS - 1; g >= 0; g--) begin
      if (free[g]) begin
        alloc = '0;
        alloc[g] = peak_valid;
      end
    end
  end

  assign drop = peak_valid && !(|free);

  always_comb begin
    o_draining = 1'b0;
    for (int g = 0; g < NUM_GENERATORS; g++) begin
      o_draining = o_draining || (busy[g] && (gen_bank[g] != bank_r));
    end
  end

  // pulse generators
  crb_cfr_term_pair_t term[CFR_TREE_LEAVES];

  for (genvar g = 0; g < CFR_TREE_LEAVES; g++) begin : g_gen
    if (g < NUM_GENERATORS) begin : g_used
      crb_cfr_pulse_gen u_gen (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_flush (i_flush),
          .i_alloc (alloc[g]),
          .i_bank  (bank_use),
          .i_lane  (i_peak.lane),
          .i_excess(i_peak.excess),
          .i_write (i_write),
          .o_free  (free[g]),
          .o_busy  (busy[g]),
          .o_bank  (gen_bank[g]),
          .o_term  (term[g])
      );
    end else begin : g_unused
      assign term[g] = '0;
    end
  end

  // sample index and events
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      count_r <= '0;
    end else if (i_alloc_valid) begin
      count_r <= count_r + COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_peak_det   <= '0;
      o_peak_drop  <= '0;
      o_drop_valid <= 1'b0;
      o_plan_done  <= 1'b0;
    end else begin
      o_peak_det   <= crb_event_t'(peak_valid);
      o_peak_drop  <= crb_event_t'(drop);
      o_drop_valid <= drop;
      o_plan_done  <= marker;
    end
  end

  always_ff @(posedge i_clk) begin
    o_drop_rec.index     <= {count_r, i_peak.lane};
    o_drop_rec.stage     <= STAGE_W'(STAGE);
    o_drop_rec.magnitude <= i_peak.magnitude;
  end

  // sum of the generators, one adder level per clock
  sum_t level1_r[LANES][PARTS] [LEVEL1_SUMS];
  sum_t level2_r[LANES][PARTS] [LEVEL2_SUMS];
  sum_t level3_r[LANES][PARTS];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int n = 0; n < LEVEL1_SUMS; n++) begin
        level1_r[lane][0][n] <= sum_t'(term[2*n][lane].i) + sum_t'(term[2*n+1][lane].i);
        level1_r[lane][1][n] <= sum_t'(term[2*n][lane].q) + sum_t'(term[2*n+1][lane].q);
      end
      for (int part = 0; part < PARTS; part++) begin
        for (int n = 0; n < LEVEL2_SUMS; n++) begin
          level2_r[lane][part][n] <= level1_r[lane][part][2*n] + level1_r[lane][part][2*n+1];
        end
        level3_r[lane][part] <= level2_r[lane][part][0] + level2_r[lane][part][1];
      end
    end
  end

  // delay line of the input
  delay_addr_t                      write_addr_r;
  logic        [CFR_GEN_DATA_W-1:0] delayed;
  crb_pair_t                        main_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_addr_r <= '0;
    end else begin
      write_addr_r <= write_addr_r + delay_addr_t'(1);
    end
  end

  crb_ram_1r1w #(
      .WORDS(CFR_DELAY_WORDS),
      .WIDTH(CFR_GEN_DATA_W)
  ) u_delay (
      .i_clk  (i_clk),
      .i_re   (1'b1),
      .i_raddr(write_addr_r - delay_addr_t'(READ_LAG)),
      .o_rdata(delayed),
      .i_we   (1'b1),
      .i_waddr(write_addr_r),
      .i_wdata(i_pair),
      .i_wmask('1)
  );

  always_ff @(posedge i_clk) begin
    main_r <= crb_pair_t'(delayed);
  end

  // subtract with rounding folded in, then saturate
  diff_t diff_r[LANES][PARTS];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      diff_r[lane][0] <= diff_t'($signed(
          {main_r[lane].i, HALF}
      )) - (i_sub_bypass ? diff_t'(0) : diff_t'(level3_r[lane][0]));
      diff_r[lane][1] <= diff_t'($signed(
          {main_r[lane].q, HALF}
      )) - (i_sub_bypass ? diff_t'(0) : diff_t'(level3_r[lane][1]));
    end
  end

  crb_pair_t             result;
  logic      [LANES-1:0] clipped;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      clipped[lane] = 1'b0;
      for (int part = 0; part < 2; part++) begin
        diff_t     scaled;
        crb_real_t value;
        scaled = diff_r[lane][part] >>> CFR_FRAC_W;
        if (scaled > diff_t'(2 ** (SAMPLE_W - 1) - 1)) begin
          value = crb_real_t'(2 ** (SAMPLE_W - 1) - 1);
          clipped[lane] = 1'b1;
        end else if (scaled < -diff_t'(2 ** (SAMPLE_W - 1))) begin
          value = crb_real_t'(-(2 ** (SAMPLE_W - 1)));
          clipped[lane] = 1'b1;
        end else begin
          value = crb_real_t'(scaled);
        end
        if (part == 0) begin
          result[lane].i = value;
        end else begin
          result[lane].q = value;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sat <= '0;
    end else begin
      o_sat <= i_out_valid ? crb_event_t'(clipped[0]) + crb_event_t'(clipped[1]) : '0;
    end
    o_sample <= i_out_valid ? result : '0;
  end

`ifndef SYNTHESIS
  logic write_conflict;

  always_comb begin
    write_conflict = i_write.addr[CFR_GEN_ADDR_W-1] == bank_r;
    for (int g = 0; g < NUM_GENERATORS; g++) begin
      if (busy[g] && (gen_bank[g] == i_write.addr[CFR_GEN_ADDR_W-1])) begin
        write_conflict = 1'b1;
      end
    end
  end

  a_one_generator_per_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(alloc))
  else $error("crb_cfr_cancel: one peak given to several generators");

  a_alloc_to_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((alloc & ~free) == '0))
  else $error("crb_cfr_cancel: peak given to a busy generator");

  a_drop_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> (free == '0));

  a_peak_handled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peak_valid |-> ((alloc != '0) != drop));

  a_write_idle_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write.en |-> !write_conflict)
  else $error("crb_cfr_cancel: pulse write to a bank that is active or still played");

  // verilog_format: off
  // generators exhausted
  c_cluster_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop);

  // plan changes
  c_alloc_while_draining :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (alloc != '0) && o_draining);

  c_flush_completes_flip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flush_flip);
  // verilog_format: on
`endif

endmodule
