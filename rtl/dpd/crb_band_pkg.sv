package crb_band_pkg;

  import crb_pkg::*;
  import crb_band_coef_pkg::*;

  // farthest filter offset, in samples
  localparam int BAND_REACH = 2 * BAND_PAIRS - 1;

  // rail pipeline: pre-add, multiply, two tree stages, combine, split
  localparam int BAND_RAIL_STAGES = 6;

  // clocks from the sample window to the combine and split stages, which read the centre sample
  localparam int BAND_COMBINE_DELAY = BAND_RAIL_STAGES - 2;
  localparam int BAND_SPLIT_DELAY = BAND_RAIL_STAGES - 1;

  // arithmetic widths and shifts
  localparam int BAND_DIFF_W = SAMPLE_W + 1;
  localparam int BAND_PRODUCT_W = BAND_DIFF_W + BAND_COEF_W;
  localparam int BAND_CENTER_SHIFT = 15;
  localparam int BAND_ROUND_SHIFT = 16;

  // adder tree: the products and the rounding term in groups of four, then the group sums
  localparam int BAND_GROUP = 4;
  localparam int BAND_LEAVES = BAND_PAIRS + 1;
  localparam int BAND_GROUPS = (BAND_LEAVES + BAND_GROUP - 1) / BAND_GROUP;

  // beats of history on either side of the centre beat
  function automatic int band_split_reach(int lanes);
    return (BAND_REACH + lanes - 1) / lanes;
  endfunction

  // padding beats that make the latency an even number of samples
  function automatic int band_split_pad(int lanes);
    return ((band_split_reach(lanes) + 1 + BAND_RAIL_STAGES) * lanes) % 2;
  endfunction

  // clocks from an input beat to its output beat
  function automatic int band_split_latency(int lanes);
    return band_split_reach(lanes) + 1 + BAND_RAIL_STAGES + band_split_pad(lanes);
  endfunction

endpackage
