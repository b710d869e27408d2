module crb_band_split_props_tb;
  import crb_pkg::*;

  localparam int NUM_LANES = 2;
  localparam int MARK_W = 3;
  localparam int CYCLES = 40000;

  logic                 clk;
  logic                 rst_n;
  logic                 flush;
  logic                 valid;
  logic    [MARK_W-1:0] mark;
  crb_iq_t              sample      [NUM_LANES];
  int                   valid_beats;
  int                   flushes;
  int                   largest;
  int                   step_left;
  logic                 step_high;

  crb_band_split_props #(
      .NUM_LANES(NUM_LANES),
      .MARK_W   (MARK_W)
  ) u_props (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_flush (flush),
      .i_valid (valid),
      .i_mark  (mark),
      .i_sample(sample)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // event counts, so that no property passes without its case
  always_ff @(posedge clk) begin
    if (rst_n && u_props.valid) begin
      valid_beats++;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (int'(u_props.band_b[l].i) > largest) largest = int'(u_props.band_b[l].i);
        if (-int'(u_props.band_b[l].i) > largest) largest = -int'(u_props.band_b[l].i);
      end
    end
    if (rst_n && flush) flushes++;
  end

  // random samples mixed with full-scale steps, which drive the sums to their bounds
  initial begin
    valid_beats = 0;
    flushes = 0;
    largest = 0;
    step_left = 0;
    step_high = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    valid = 1'b0;
    mark = '0;
    for (int l = 0; l < NUM_LANES; l++) sample[l] = '0;
    void'($urandom(23));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = (cycle % 9000) != 8999;
      flush = $urandom_range(299) == 0;
      valid = $urandom_range(9) != 0;
      mark  = MARK_W'($urandom());
      for (int l = 0; l < NUM_LANES; l++) begin
        if (step_left == 0) begin
          step_high = !step_high;
          step_left = $urandom_range(40, 1);
        end
        step_left--;
        if ((cycle / 2000) % 2 == 0) begin
          sample[l] = {$urandom()};
        end else begin
          sample[l].i = step_high ? 16'sh7fff : 16'sh8000;
          sample[l].q = step_high ? 16'sh8000 : 16'sh7fff;
        end
      end
    end

    if ((valid_beats == 0) || (flushes == 0) || (largest < 50000)) begin
      $display("FAIL: %0d valid beats, %0d flushes, largest u_B part %0d", valid_beats, flushes,
               largest);
      $fatal(1);
    end
    $display("PASS: %0d clocks, %0d valid beats, %0d flushes, largest u_B part %0d", CYCLES,
             valid_beats, flushes, largest);
    $finish;
  end

endmodule
