module crb_dac_port
  import crb_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input crb_stream_t i_stream,

    // AXI4-Stream toward the transport layer
    output logic [2*IQ_W-1:0] o_tdata,
    output logic              o_tvalid,
    input  logic              i_tready,

    output crb_event_t o_drop
);

  localparam int LATENCY = 1;

  logic       [2*IQ_W-1:0] tdata_r;
  logic                    tvalid_r;
  crb_event_t              drop_r;
  logic                    hold;
  logic                    unused_markers;

  assign hold = tvalid_r && !i_tready;
  assign unused_markers = ^{i_stream.sym, i_stream.flip, i_stream.dl};

  // beat register, held while the sink stalls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tdata_r  <= '0;
      tvalid_r <= 1'b0;
      drop_r   <= '0;
    end else begin
      tvalid_r <= 1'b1;
      drop_r   <= '0;
      if (!hold) begin
        tdata_r <= i_stream.valid ? i_stream.sample : '0;
      end else if (i_stream.valid) begin
        drop_r <= crb_event_t'(LANES);
      end
    end
  end

  assign o_tdata  = tdata_r;
  assign o_tvalid = tvalid_r;
  assign o_drop   = drop_r;

  // verilog_format: off
`ifndef SYNTHESIS
  logic [2*IQ_W-1:0] beat_in;

  assign beat_in = i_stream.valid ? i_stream.sample : '0;

  a_tvalid_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_tvalid)
  else $error("crb_dac_port: tvalid high after a reset clock");

  a_tvalid_steady :
  assert property (@(posedge i_clk) i_rst_n |=> o_tvalid)
  else $error("crb_dac_port: tvalid dropped outside reset");

  a_beat_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !hold |-> ##LATENCY (o_tdata == $past(beat_in, LATENCY)))
  else $error("crb_dac_port: beat not loaded");

  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tvalid && !i_tready) |=> $stable(o_tdata))
  else $error("crb_dac_port: tdata changed while stalled");

  a_drop_only_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tvalid && !i_tready && i_stream.valid) |=> (o_drop == crb_event_t'(LANES)))
  else $error("crb_dac_port: discarded beat not counted");

  a_no_drop_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_tvalid && !i_tready && i_stream.valid) |=> (o_drop == '0))
  else $error("crb_dac_port: drop counted without a discard");
`endif
// verilog_format: on

endmodule
