// Cover points of the soft-bit stream framing
module cmr_softbit_cover
  import cmr_pkg::*;
#(
    localparam int unsigned PTR_W = $clog2(MAX_BEATS + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_sb_tvalid,
    input logic               i_sb_tready,
    input logic [TUSER_W-1:0] i_sb_tuser,
    input logic               i_sb_tlast,
    input logic               i_slot_strobe,
    input logic [  TAG_W-1:0] i_tag_delta,
    input logic [        1:0] i_mode,
    input logic               i_can_take,
    input logic               i_drop,
    input logic [  PTR_W-1:0] i_beats
);

  // Packet modes of the framing logic
  localparam logic [1:0] MODE_EXPECT = 2'd0;
  localparam logic [1:0] MODE_WRITE = 2'd1;
  localparam logic [1:0] MODE_DISCARD = 2'd2;
  localparam logic [TAG_W-1:0] EARLY_MAX = TAG_W'(7);

  logic xfer;
  logic first;
  logic current;
  logic new_packet;
  logic writing;

  assign xfer = i_sb_tvalid && i_sb_tready;
  assign first = i_sb_tuser[0];
  assign current = (i_tag_delta == '0);

  // A packet is open after this cycle's beat, which comes before the strobe
  assign new_packet = xfer && first && current && i_can_take && !i_sb_tlast;
  assign writing = new_packet || ((i_mode == MODE_WRITE) && !(xfer && (first || i_sb_tlast)));

  cp_sb_first_dropped_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) xfer && first && current && i_drop);

  cp_sb_first_second_packet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    xfer && first && current && !i_drop && !i_can_take);

  cp_sb_first_early :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sb_tvalid && first && !current && (i_tag_delta <= EARLY_MAX));

  cp_sb_first_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    xfer && first && (i_tag_delta > EARLY_MAX));

  cp_sb_no_tuser :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    xfer && !first && (i_mode == MODE_EXPECT));

  cp_sb_past_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    xfer && !first && (i_mode == MODE_WRITE) && (i_beats >= PTR_W'(MAX_BEATS)));

  cp_sb_strobe_in_packet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_strobe && writing);

  cp_sb_first_in_packet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) xfer && first && (i_mode == MODE_WRITE));

  cp_sb_first_in_discard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    xfer && first && (i_mode == MODE_DISCARD));

  cp_sb_no_packet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_strobe && i_can_take && !(xfer && first && current));

  cp_sb_beat_with_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) xfer && i_slot_strobe);

endmodule

bind cmr_softbit_buf cmr_softbit_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_sb_tvalid  (i_sb_tvalid),
    .i_sb_tready  (o_sb_tready),
    .i_sb_tuser   (i_sb_tuser),
    .i_sb_tlast   (i_sb_tlast),
    .i_slot_strobe(i_slot_strobe),
    .i_tag_delta  (u_input.tag_delta),
    .i_mode       (u_input.mode_r),
    .i_can_take   (u_input.can_take_r),
    .i_drop       (u_input.drop_r),
    .i_beats      (u_input.beats_r)
);
