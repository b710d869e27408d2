module crb_regs_basis
  import crb_pkg::*;
  import crb_adapt_pkg::*;
  import crb_ctrl_pkg::*;
#(
    parameter int NUM_BRANCHES = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    // register access
    input  crb_reg_cmd_t i_cmd,
    output crb_reg_rsp_t o_rsp,

    // basis table and branch delays
    output crb_basis_t   [BASIS_MAX-1:0] o_basis,
    output crb_dpd_tap_t                 o_tap  [NUM_BRANCHES],

    // solved coefficients
    input crb_scomplex_t i_coef[BASIS_MAX]
);

  localparam int INDEX_W = 5;
  localparam int GMP_BRANCHES = 4;

  typedef enum logic [1:0] {
    BREG_NONE,
    BREG_BASIS,
    BREG_TAP,
    BREG_COEF
  } crb_basis_reg_t;

  // memory polynomial over branches 0 to 3, powers 0 to 2 on branch 0
  function automatic crb_basis_t basis_reset(input int j);
    crb_basis_t entry;
    entry = '0;
    case (j)
      0, 1, 2: entry = '{used: 1'b1, branch: 4'd0, power: BASIS_POWER_W'(j)};
      3, 4: entry = '{used: 1'b1, branch: 4'd1, power: BASIS_POWER_W'(j - 3)};
      5, 6: entry = '{used: 1'b1, branch: 4'd2, power: BASIS_POWER_W'(j - 5)};
      7: entry = '{used: 1'b1, branch: 4'd3, power: '0};
      default: entry = '0;
    endcase
    if (32'(entry.branch) >= NUM_BRANCHES) entry = '0;
    return entry;
  endfunction

  crb_basis_t     [   BASIS_MAX-1:0] basis_r;
  crb_dpd_tap_t                      tap_r      [NUM_BRANCHES];
  crb_reg_rsp_t                      rsp_r;

  crb_basis_reg_t                    kind;
  logic           [     INDEX_W-1:0] index;
  logic                              imag;
  logic           [  APB_DATA_W-1:0] current;
  logic           [    BRANCH_W-1:0] branch_new;
  logic           [   DPD_LAG_W-1:0] lag_new;
  logic           [DPD_SOURCE_W-1:0] source_new;
  logic                              refused;
  logic                              access_err;
  logic                              write_en;

  // address decode
  always_comb begin
    kind  = BREG_NONE;
    index = '0;
    imag  = 1'b0;
    if (i_cmd.offset[11:7] == 5'h00) begin
      index = i_cmd.offset[6:2];
      if (32'(index) < BASIS_MAX) kind = BREG_BASIS;
    end else if (i_cmd.offset[11:7] == 5'h01) begin
      index = i_cmd.offset[6:2];
      if (32'(index) < NUM_BRANCHES) kind = BREG_TAP;
    end else if (i_cmd.offset[11:8] == 4'h1) begin
      index = i_cmd.offset[7:3];
      imag  = i_cmd.offset[2];
      if (32'(index) < BASIS_MAX) kind = BREG_COEF;
    end
  end

  // read image
  always_comb begin
    current = '0;
    case (kind)
      BREG_BASIS: begin
        for (int j = 0; j < BASIS_MAX; j++) begin
          if (32'(index) == j) begin
            current = {23'd0, basis_r[j].used, 1'b0, basis_r[j].power, basis_r[j].branch};
          end
        end
      end
      BREG_TAP: begin
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          if (32'(index) == b) begin
            current = tap_image(tap_r[b]);
          end
        end
      end
      BREG_COEF: begin
        for (int j = 0; j < BASIS_MAX; j++) begin
          if (32'(index) == j) current = sfloat_to_bits(imag ? i_coef[j].im : i_coef[j].re);
        end
      end
      default: current = '0;
    endcase
  end

  // write merge and refusals
  always_comb begin
    // range checks on the merged fields, the branch source in byte lane 1 and the others in lane 0
    branch_new = current[BRANCH_W-1:0];
    lag_new = current[TAP_LAG_LSB+:DPD_LAG_W];
    source_new = current[TAP_SOURCE_LSB+:DPD_SOURCE_W];
    if (i_cmd.strb[0]) begin
      branch_new = i_cmd.wdata[BRANCH_W-1:0];
      lag_new = i_cmd.wdata[TAP_LAG_LSB+:DPD_LAG_W];
    end
    if (i_cmd.strb[1]) source_new = i_cmd.wdata[TAP_SOURCE_LSB+:DPD_SOURCE_W];
    case (kind)
      BREG_BASIS: refused = 32'(branch_new) >= NUM_BRANCHES;
      BREG_TAP: refused = !dpd_lag_in_range(lag_new) || !dpd_source_valid(source_new);
      default: refused = 1'b0;
    endcase
    access_err = (kind == BREG_NONE) || (i_cmd.write && refused);
    write_en   = i_cmd.valid && i_cmd.write && !access_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.valid <= i_cmd.valid;
      rsp_r.err   <= i_cmd.valid && access_err;
      rsp_r.rdata <= (i_cmd.valid && !i_cmd.write && !access_err) ? current : '0;
    end
  end

  assign o_rsp = rsp_r;

  // basis table and branch delays
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < BASIS_MAX; j++) basis_r[j] <= basis_reset(j);
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        tap_r[b].mem_delay <= (b < GMP_BRANCHES) ? DPD_MEM_DELAY_W'(b) : '0;
        tap_r[b].lag       <= '0;
        tap_r[b].source    <= DPD_SOURCE_U;
        tap_r[b].index     <= DPD_INDEX_U;
      end
    end else if (write_en) begin
      for (int j = 0; j < BASIS_MAX; j++) begin
        if ((kind == BREG_BASIS) && (32'(index) == j)) begin
          if (i_cmd.strb[0]) begin
            basis_r[j].branch <= branch_new;
            basis_r[j].power  <= i_cmd.wdata[4+:BASIS_POWER_W];
          end
          if (i_cmd.strb[1]) basis_r[j].used <= i_cmd.wdata[8];
        end
      end
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        if ((kind == BREG_TAP) && (32'(index) == b)) begin
          tap_r[b] <= tap_from_image(apply_write(tap_image(tap_r[b]), i_cmd.wdata, i_cmd.strb));
        end
      end
    end
  end

  assign o_basis = basis_r;
  assign o_tap   = tap_r;

`ifndef SYNTHESIS
  // verilog_format: off
  for (genvar j = 0; j < BASIS_MAX; j++) begin : g_basis_check
    a_basis_branch_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(basis_r[j].branch) < NUM_BRANCHES)
    else $error("crb_regs_basis: basis entry %0d names a branch beyond the build", j);
  end

  a_lag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_en && (kind == BREG_TAP)
    |-> ($signed(lag_new) >= DPD_LAG_W'(DPD_LAG_MIN)) && ($signed(lag_new) <= DPD_LAG_W'(DPD_LAG_MAX)))
  else $error("crb_regs_basis: branch lag out of range written");

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_tap_check
    a_tap_source_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dpd_source_valid(tap_r[b].source))
    else $error("crb_regs_basis: branch %0d holds signal source 3", b);
  end
  // verilog_format: on
`endif

endmodule
