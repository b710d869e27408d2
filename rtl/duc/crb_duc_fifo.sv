module crb_duc_fifo #(
    parameter int DEPTH = 8,
    parameter int WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_open,
    input  logic [WIDTH-1:0] i_tdata,
    input  logic             i_tvalid,
    output logic             o_tready,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam logic [PTR_W-1:0] PTR_ONE = PTR_W'(1);

  logic [  WIDTH-1:0] entry_r     [DEPTH];
  logic [  PTR_W-1:0] write_ptr_r;
  logic [  PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               tready_r;
  logic               push;
  logic               clear;

  assign o_tready = tready_r && !i_flush;
  assign push     = i_tvalid && o_tready;
  assign clear    = i_flush || !i_open;
  assign o_data   = entry_r[read_ptr_r];
  assign o_empty  = (count_r == '0);

  always_comb begin
    count_nxt = count_r + COUNT_W'(push) - COUNT_W'(i_pop);
    if (clear) begin
      count_nxt = '0;
    end
  end

  // pointers and occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
      tready_r    <= 1'b0;
    end else begin
      count_r  <= count_nxt;
      tready_r <= !i_flush && i_open && (count_nxt != FULL);
      if (clear) begin
        write_ptr_r <= '0;
        read_ptr_r  <= '0;
      end else begin
        if (push) begin
          write_ptr_r <= write_ptr_r + PTR_ONE;
        end
        if (i_pop) begin
          read_ptr_r <= read_ptr_r + PTR_ONE;
        end
      end
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[write_ptr_r] <= i_tdata;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r != FULL) || i_pop)
  else $error("crb_duc_fifo: push into a full FIFO");

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r == FULL) |-> !o_tready)
  else $error("crb_duc_fifo: tready high while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("crb_duc_fifo: pop from an empty FIFO");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL)
  else $error("crb_duc_fifo: occupancy %0d out of range", count_r);

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_ptr_r - read_ptr_r) == PTR_W'(count_r))
  else $error("crb_duc_fifo: pointers disagree with the occupancy");

  a_closed_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !o_tready)
  else $error("crb_duc_fifo: tready high during a flush");

  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tvalid && !o_tready |=> i_tvalid && $stable(
      i_tdata
  ))
  else $error("crb_duc_fifo: source dropped or changed a beat before it was accepted");
`endif

endmodule
