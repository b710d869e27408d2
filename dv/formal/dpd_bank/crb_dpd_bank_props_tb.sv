module crb_dpd_bank_props_tb;
  import crb_pkg::*;
  import crb_adapt_pkg::*;

  localparam int NUM_BRANCHES = 2;
  localparam int CYCLES = 40000;

  logic              clk;
  logic              rst_n;
  logic              flush;
  crb_split_stream_t stream;
  logic              bypass;
  crb_dpd_tap_t      tap              [NUM_BRANCHES];
  logic              swap_req;
  logic              swap_withdraw;
  crb_mem_req_t      mem_req;
  logic              lut_own;
  crb_lut_wr_t       lut_wr;
  int                own_clocks;
  int                flips;
  int                late_withdrawals;
  int                bus_writes;
  int                engine_writes;

  crb_dpd_bank_props #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_props (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (flush),
      .i_stream       (stream),
      .i_bypass       (bypass),
      .i_tap          (tap),
      .i_swap_req     (swap_req),
      .i_swap_withdraw(swap_withdraw),
      .i_mem_req      (mem_req),
      .i_lut_own      (lut_own),
      .i_lut_wr       (lut_wr)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // event counts, so that no property passes without its case
  always_ff @(posedge clk) begin
    if (rst_n && u_props.past_rst_n) begin
      if (u_props.flip) flips++;
      if (u_props.past_withdraw && u_props.swap_done) late_withdrawals++;
      if (u_props.any_write && !u_props.past_engine) bus_writes++;
      if (u_props.any_write && u_props.past_engine) engine_writes++;
    end
  end

  // random stimulus inside the assumptions of the proof, dense swaps and a sym every few beats
  initial begin
    flips = 0;
    late_withdrawals = 0;
    bus_writes = 0;
    engine_writes = 0;
    own_clocks = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    stream = '0;
    bypass = 1'b0;
    swap_req = 1'b0;
    swap_withdraw = 1'b0;
    mem_req = '0;
    lut_own = 1'b0;
    lut_wr = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) tap[b] = '0;
    void'($urandom(11));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = (cycle % 9000) != 8999;
      flush = $urandom_range(299) == 0;
      stream.valid = $urandom_range(7) != 0;
      stream.sym = $urandom_range(5) == 0;
      stream.sample = {$urandom(), $urandom()};
      stream.band_a = {2{17'($urandom()), 17'($urandom())}};
      stream.band_b = {2{17'($urandom()), 17'($urandom())}};
      bypass = $urandom_range(15) == 0;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        tap[b].mem_delay = 2'($urandom_range(3));
        tap[b].lag = 3'($signed($urandom_range(4)) - 2);
        tap[b].source = crb_dpd_source_e'($urandom_range(2));
        tap[b].index = crb_dpd_index_e'($urandom_range(3));
      end

      if (own_clocks == 0) begin
        lut_own = !lut_own;
        own_clocks = $urandom_range(200, 20);
      end else begin
        own_clocks--;
      end

      swap_req = $urandom_range(15) == 0;
      swap_withdraw = $urandom_range(23) == 0;

      mem_req.valid = $urandom_range(1) == 0;
      mem_req.write = $urandom_range(1) == 0;
      mem_req.addr = {4'($urandom_range(NUM_BRANCHES)), 8'($urandom())};
      mem_req.wdata = $urandom();

      lut_wr.valid = lut_own && !u_props.swap_pending && ($urandom_range(2) == 0);
      lut_wr.entry = 8'($urandom());
      lut_wr.chain = '0;
      for (int b = 0; b < NUM_BRANCHES_MAX; b++) lut_wr.data[b] = $urandom();
    end

    if ((flips == 0) || (late_withdrawals == 0) || (bus_writes == 0) || (engine_writes == 0)) begin
      $display("FAIL: %0d flips, %0d late withdrawals, %0d bus writes, %0d engine writes", flips,
               late_withdrawals, bus_writes, engine_writes);
      $fatal(1);
    end
    $display("PASS: %0d clocks, %0d flips, %0d late withdrawals, %0d bus writes, %0d engine writes",
             CYCLES, flips, late_withdrawals, bus_writes, engine_writes);
    $finish;
  end

endmodule
