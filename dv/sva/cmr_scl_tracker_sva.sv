// Event spacing of the SCL core towards its CRC tracker, bound into every cmr_scl_core
module cmr_scl_tracker_sva (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_ev_out_valid,
    input logic [5:0] i_ev_out_nbits,
    input logic       i_ev_valid,
    input logic       i_ev_ready
);

  localparam int unsigned EVENT_GAP_MIN = 6;
  localparam int unsigned EVENT_BITS_MAX = 32;

  // Node events at least six cycles apart
  a_event_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ev_out_valid |=> !i_ev_out_valid [* (EVENT_GAP_MIN - 1)]);

  // The tracker's chunk counter takes at most 32 bits
  a_event_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ev_out_valid |-> i_ev_out_nbits <= EVENT_BITS_MAX);

  // Every event taken in the cycle it is offered
  a_event_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_valid |-> i_ev_ready);

endmodule

bind cmr_scl_core cmr_scl_tracker_sva u_tracker_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_ev_out_valid(ev_out_valid),
    .i_ev_out_nbits(ev_out_nbits),
    .i_ev_valid    (ev_valid_r),
    .i_ev_ready    (ev_ready)
);
