// Cover points of the same-cycle cases at the soft-bit input
module cmr_softbit_ports_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_slot_strobe,
    input logic i_hold_valid,
    input logic i_hold_load,
    input logic i_early,
    input logic i_drop
);

  logic replay;

  assign replay = i_hold_valid && !i_early;

  cp_sb_early_at_strobe :
  cover property (@(posedge i_clk) i_rst_n && i_hold_load && i_slot_strobe);
  cp_sb_replay_at_strobe :
  cover property (@(posedge i_clk) i_rst_n && replay && i_slot_strobe);
  cp_sb_replay_dropped :
  cover property (@(posedge i_clk) i_rst_n && replay && i_drop);
  cp_sb_reset_while_held :
  cover property (@(posedge i_clk) !i_rst_n && i_hold_valid);

endmodule

bind cmr_softbit_buf cmr_softbit_ports_cover u_ports_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_slot_strobe(i_slot_strobe),
    .i_hold_valid (u_input.hold_valid_r),
    .i_hold_load  (u_input.hold_load),
    .i_early      (u_input.early),
    .i_drop       (u_input.drop_r)
);
