module crb_cfr_pulse_gen
  import crb_pkg::*;
  import crb_cfr_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_alloc,
    input  logic               i_bank,
    input  logic               i_lane,
    input  crb_iq_t            i_excess,
    input  crb_cfr_gen_write_t i_write,
    output logic               o_free,
    output logic               o_busy,
    output logic               o_bank,
    output crb_cfr_term_pair_t o_term
);

  localparam int READ_DEPTH = 2;

  typedef logic [CFR_PLAY_W-1:0] step_t;
  typedef logic signed [2*SAMPLE_W-1:0] product_t;

  typedef struct packed {
    logic active;
    logic read;
    logic odd;
    logic first;
  } play_t;

  // playback sequencer
  logic    busy_r;
  step_t   step_r;
  logic    odd_r;
  logic    bank_r;
  crb_iq_t excess_r;
  logic    last;
  logic    read;

  assign read   = busy_r && (step_r < step_t'(CFR_PAIRS));
  assign last   = busy_r && (step_r == (odd_r ? step_t'(CFR_PAIRS) : step_t'(CFR_PAIRS - 1)));
  assign o_free = !busy_r || last;
  assign o_busy = busy_r;
  assign o_bank = bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= 1'b0;
      step_r <= '0;
      odd_r  <= 1'b0;
      bank_r <= 1'b0;
    end else if (i_alloc) begin
      busy_r <= 1'b1;
      step_r <= '0;
      odd_r  <= i_lane;
      bank_r <= i_bank;
    end else if (busy_r) begin
      busy_r <= !last;
      step_r <= step_r + step_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      excess_r <= i_excess;
    end
  end

  // Each generator registers the software write again so that every macro has its own driver.
  // The load enable also refuses the bank being played, which keeps the copies distinct in
  // synthesis and protects a live pulse.
  crb_cfr_gen_write_t write_r;
  logic               write_take;

  assign write_take = i_write.en && !(busy_r && (i_write.addr[CFR_GEN_ADDR_W-1] == bank_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r.en <= 1'b0;
    end else begin
      write_r.en <= write_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_take) begin
      write_r.addr <= i_write.addr;
      write_r.data <= i_write.data;
      write_r.mask <= i_write.mask;
    end
  end

  // pulse copy of both banks, read port owned here
  logic [CFR_GEN_DATA_W-1:0] rdata;
  logic [CFR_GEN_DATA_W-1:0] rdata_r;

  crb_ram_1r1w #(
      .WORDS(CFR_GEN_WORDS),
      .WIDTH(CFR_GEN_DATA_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read),
      .i_raddr({bank_r, step_r[CFR_PAIR_W-1:0]}),
      .o_rdata(rdata),
      .i_we   (write_r.en),
      .i_waddr(write_r.addr),
      .i_wdata(write_r.data),
      .i_wmask(write_r.mask)
  );

  always_ff @(posedge i_clk) begin
    rdata_r <= rdata;
  end

  // step flags beside the read data
  play_t play_r[READ_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int d = 0; d < READ_DEPTH; d++) begin
        play_r[d] <= '0;
      end
    end else begin
      play_r[0].active <= busy_r;
      play_r[0].read   <= read;
      play_r[0].odd    <= odd_r;
      play_r[0].first  <= busy_r && (step_r == '0);
      play_r[1]        <= play_r[0];
    end
  end

  // an odd centre puts the even taps on lane 1, so lane 0 takes the odd tap of the previous word
  play_t     play;
  crb_pair_t word;
  crb_pair_t tap_nxt;
  crb_pair_t tap_r;
  crb_iq_t   held_r;
  crb_iq_t   excess_play_r;

  assign play = play_r[READ_DEPTH-1];
  assign word = play.read ? crb_pair_t'(rdata_r) : '0;

  always_comb begin
    if (!play.active) begin
      tap_nxt = '0;
    end else if (play.odd) begin
      tap_nxt[0] = play.first ? '0 : held_r;
      tap_nxt[1] = word[0];
    end else begin
      tap_nxt = word;
    end
  end

  always_ff @(posedge i_clk) begin
    tap_r  <= tap_nxt;
    held_r <= word[1];
    if (play.active && play.first) begin
      excess_play_r <= excess_r;
    end
  end

  // complex product a * p
  product_t product_ii_r[LANES];
  product_t product_qq_r[LANES];
  product_t product_iq_r[LANES];
  product_t product_qi_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      product_ii_r[lane] <= excess_play_r.i * tap_r[lane].i;
      product_qq_r[lane] <= excess_play_r.q * tap_r[lane].q;
      product_iq_r[lane] <= excess_play_r.i * tap_r[lane].q;
      product_qi_r[lane] <= excess_play_r.q * tap_r[lane].i;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_term[lane].i <= CFR_TERM_W'(product_ii_r[lane]) - CFR_TERM_W'(product_qq_r[lane]);
      o_term[lane].q <= CFR_TERM_W'(product_iq_r[lane]) + CFR_TERM_W'(product_qi_r[lane]);
    end
  end

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free)
  else $error("crb_cfr_pulse_gen: peak given to a busy generator");

  a_bank_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (busy_r && !last && !i_flush) |=> (bank_r == $past(
      bank_r
  )))
  else $error("crb_cfr_pulse_gen: bank changed during a pulse");

  a_write_not_playing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_write.en && busy_r) |-> (i_write.addr[CFR_GEN_ADDR_W-1] != bank_r))
  else $error("crb_cfr_pulse_gen: write to the bank being played");

  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r |-> (step_r <= step_t'(CFR_PAIRS)));
`endif

endmodule
