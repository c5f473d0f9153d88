// Soft-bit stream framing. Each beat is checked against the slot tag and the packet state, then
// written into the open context's bank or discarded and counted. An early first beat waits in a
// one-beat hold, so tready comes from flops only. Writes, freezes and the bank write pointers go
// through one register stage, so a frozen length never runs ahead of the data it covers.
module cmr_softbit_input
  import cmr_pkg::*;
#(
    localparam int unsigned BEAT_W = SB_PER_BEAT * CH_W,
    localparam int unsigned WORD_ADDR_W = $clog2(MAX_BEATS),
    localparam int unsigned PTR_W = $clog2(MAX_BEATS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stream
    input  logic               i_sb_tvalid,
    output logic               o_sb_tready,
    input  logic [       63:0] i_sb_tdata,
    input  logic [TUSER_W-1:0] i_sb_tuser,
    input  logic               i_sb_tlast,

    // Slot control
    input logic i_slot_strobe,
    input logic i_slot_accept,
    input logic i_open_ctx,

    // Bank write port
    output logic                   o_wr_valid,
    output logic                   o_wr_ctx,
    output logic [WORD_ADDR_W-1:0] o_wr_addr,
    output logic [     BEAT_W-1:0] o_wr_data,

    // Bank state
    output logic [1:0][PTR_W-1:0] o_wptr,
    output logic [1:0]            o_frozen,
    output logic [1:0]            o_short,

    output logic o_disc_open,
    output logic o_disc_drop
);

  typedef enum logic [1:0] {
    MODE_EXPECT  = 2'd0,
    MODE_WRITE   = 2'd1,
    MODE_DISCARD = 2'd2
  } mode_e;

  localparam logic [TAG_W-1:0] EARLY_MAX = TAG_W'(7);

  // Framing state
  logic started_r;
  logic [TAG_W-1:0] slot_tag_r;
  logic can_take_r;
  logic drop_r;
  logic cur_ctx_r;
  logic ever_opened_r;
  mode_e mode_r;
  logic [PTR_W-1:0] beats_r;

  logic started_nxt;
  logic [TAG_W-1:0] slot_tag_nxt;
  logic can_take_nxt;
  logic drop_nxt;
  logic cur_ctx_nxt;
  mode_e mode_nxt;
  logic [PTR_W-1:0] beats_nxt;

  // Beat decode, of the held beat while there is one
  logic first;
  logic last;
  logic [TAG_W-1:0] tag_delta;
  logic early;
  logic xfer;
  logic take;
  logic [BEAT_W-1:0] packed_beat;

  // Events of this cycle
  logic write_nxt;
  logic [WORD_ADDR_W-1:0] write_addr_nxt;
  logic discard_nxt;
  logic freeze_nxt;
  logic freeze_short_nxt;
  logic open_now;

  // Event register
  logic wr_valid_r;
  logic wr_ctx_r;
  logic [WORD_ADDR_W-1:0] wr_addr_r;
  logic [BEAT_W-1:0] wr_data_r;
  logic frz_valid_r;
  logic frz_ctx_r;
  logic frz_short_r;
  logic disc_r;
  logic disc_drop_r;

  // Bank state
  logic [1:0][PTR_W-1:0] wptr_r;
  logic [1:0] frozen_r;
  logic [1:0] short_r;

  // Bits 7:6 of each lane are dropped
  logic [SB_PER_BEAT-1:0] unused_lane_bits;
  for (genvar lane = 0; lane < SB_PER_BEAT; lane++) begin : g_pack
    assign packed_beat[lane*CH_W+:CH_W] = i_sb_tdata[lane*8+:CH_W];
    assign unused_lane_bits[lane] = ^i_sb_tdata[lane*8+CH_W+:8-CH_W];
  end

  // Beat and strobe handling
  always_comb begin
    started_nxt = started_r;
    slot_tag_nxt = slot_tag_r;
    can_take_nxt = can_take_r;
    drop_nxt = drop_r;
    cur_ctx_nxt = cur_ctx_r;
    mode_nxt = mode_r;
    beats_nxt = beats_r;
    write_nxt = 1'b0;
    write_addr_nxt = WORD_ADDR_W'(beats_r);
    discard_nxt = 1'b0;
    freeze_nxt = 1'b0;
    freeze_short_nxt = 1'b0;
    open_now = 1'b0;

    if (take) begin
      if (first) begin
        // A first beat ends whatever was running
        if (mode_r == MODE_WRITE) begin
          freeze_nxt = 1'b1;
          freeze_short_nxt = 1'b1;
        end
        if ((tag_delta == '0) && can_take_r) begin
          write_nxt = 1'b1;
          write_addr_nxt = '0;
          can_take_nxt = 1'b0;
          beats_nxt = PTR_W'(1);
          if (last) begin
            freeze_nxt = 1'b1;
            mode_nxt   = MODE_EXPECT;
          end else begin
            mode_nxt = MODE_WRITE;
          end
        end else begin
          discard_nxt = 1'b1;
          mode_nxt = last ? MODE_EXPECT : MODE_DISCARD;
        end
      end else begin
        unique case (mode_r)
          MODE_WRITE: begin
            if (beats_r < PTR_W'(MAX_BEATS)) begin
              write_nxt = 1'b1;
              beats_nxt = beats_r + PTR_W'(1);
            end else begin
              discard_nxt = 1'b1;
            end
            if (last) begin
              freeze_nxt = 1'b1;
              mode_nxt   = MODE_EXPECT;
            end
          end
          MODE_DISCARD: begin
            discard_nxt = 1'b1;
            if (last) mode_nxt = MODE_EXPECT;
          end
          default: begin
            discard_nxt = 1'b1;
          end
        endcase
      end
    end

    // The strobe acts after this cycle's beat
    if (i_slot_strobe) begin
      started_nxt  = 1'b1;
      slot_tag_nxt = started_r ? slot_tag_r + TAG_W'(1) : '0;
      if (mode_nxt == MODE_WRITE) begin
        freeze_nxt = 1'b1;
        freeze_short_nxt = 1'b1;
        mode_nxt = MODE_DISCARD;
      end
      if (can_take_nxt) begin
        freeze_nxt = 1'b1;
        freeze_short_nxt = 1'b1;
      end
      if (i_slot_accept) begin
        open_now = 1'b1;
        can_take_nxt = 1'b1;
        drop_nxt = 1'b0;
        cur_ctx_nxt = i_open_ctx;
      end else begin
        can_take_nxt = 1'b0;
        drop_nxt = 1'b1;
      end
    end
  end

  // Early first beat on hold
  logic hold_valid_r;
  logic [TAG_W-1:0] hold_tag_r;
  logic hold_last_r;
  logic [BEAT_W-1:0] hold_data_r;
  logic hold_valid_nxt;
  logic hold_load;
  logic [TAG_W-1:0] beat_tag;
  logic [BEAT_W-1:0] beat_data;

  // Ready comes from flops, and the hold closes the port until its beat is replayed
  assign o_sb_tready = i_rst_n && started_r && !hold_valid_r;
  assign xfer = i_sb_tvalid && o_sb_tready;

  assign first = hold_valid_r || i_sb_tuser[0];
  assign beat_tag = hold_valid_r ? hold_tag_r : i_sb_tuser[TAG_W:1];
  assign last = hold_valid_r ? hold_last_r : i_sb_tlast;
  assign beat_data = hold_valid_r ? hold_data_r : packed_beat;
  assign tag_delta = beat_tag - slot_tag_r;
  assign early = first && (tag_delta != '0) && (tag_delta <= EARLY_MAX);

  // An early beat waits in the hold, every other beat is handled in its cycle
  assign hold_load = xfer && early;
  assign take = (xfer || hold_valid_r) && !early;
  assign hold_valid_nxt = hold_load || (hold_valid_r && early);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      slot_tag_r <= '0;
      can_take_r <= 1'b0;
      drop_r <= 1'b0;
      cur_ctx_r <= 1'b0;
      ever_opened_r <= 1'b0;
      mode_r <= MODE_EXPECT;
      beats_r <= '0;
      wr_valid_r <= 1'b0;
      wr_ctx_r <= 1'b0;
      wr_addr_r <= '0;
      frz_valid_r <= 1'b0;
      frz_ctx_r <= 1'b0;
      frz_short_r <= 1'b0;
      disc_r <= 1'b0;
      disc_drop_r <= 1'b0;
      hold_valid_r <= 1'b0;
      hold_tag_r <= '0;
      hold_last_r <= 1'b0;
    end else begin
      started_r <= started_nxt;
      slot_tag_r <= slot_tag_nxt;
      can_take_r <= can_take_nxt;
      drop_r <= drop_nxt;
      cur_ctx_r <= cur_ctx_nxt;
      ever_opened_r <= ever_opened_r || open_now;
      mode_r <= mode_nxt;
      beats_r <= beats_nxt;
      wr_valid_r <= write_nxt;
      wr_ctx_r <= cur_ctx_r;
      wr_addr_r <= write_addr_nxt;
      frz_valid_r <= freeze_nxt;
      frz_ctx_r <= cur_ctx_r;
      frz_short_r <= freeze_short_nxt;
      disc_r <= discard_nxt;
      disc_drop_r <= drop_r;
      hold_valid_r <= hold_valid_nxt;
      if (hold_load) begin
        hold_tag_r  <= i_sb_tuser[TAG_W:1];
        hold_last_r <= i_sb_tlast;
      end
    end
  end

  // The first beat of a packet always lands at word 0
  always_ff @(posedge i_clk) begin
    if (write_nxt) wr_data_r <= beat_data;
  end

  always_ff @(posedge i_clk) begin
    if (hold_load) hold_data_r <= packed_beat;
  end

  // Bank state, opened at the strobe edge and advanced by the event register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r   <= '0;
      frozen_r <= '0;
      short_r  <= '0;
    end else begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        if (open_now && (i_open_ctx == 1'(ctx))) begin
          wptr_r[ctx]   <= '0;
          frozen_r[ctx] <= 1'b0;
          short_r[ctx]  <= 1'b0;
        end else begin
          if (wr_valid_r && (wr_ctx_r == 1'(ctx))) wptr_r[ctx] <= PTR_W'(wr_addr_r) + PTR_W'(1);
          if (frz_valid_r && (frz_ctx_r == 1'(ctx))) begin
            frozen_r[ctx] <= 1'b1;
            short_r[ctx]  <= frz_short_r;
          end
        end
      end
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_ctx = wr_ctx_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;
  assign o_wptr = wptr_r;
  assign o_frozen = frozen_r;
  assign o_short = short_r;
  assign o_disc_open = disc_r && !disc_drop_r;
  assign o_disc_drop = disc_r && disc_drop_r;

  // Assertions
  a_source_holds_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb_tvalid && !o_sb_tready |=> i_sb_tvalid && $stable(
      i_sb_tdata
  ) && $stable(
      i_sb_tuser
  ) && $stable(
      i_sb_tlast
  ));
  a_open_other_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_strobe && i_slot_accept && ever_opened_r |-> (i_open_ctx != cur_ctx_r));
  a_open_idle_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_now |-> !(wr_valid_r && (wr_ctx_r == i_open_ctx))
      && !(frz_valid_r && (frz_ctx_r == i_open_ctx)));
  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r |-> (32'(wr_addr_r) < MAX_BEATS));
  a_write_follows_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r |-> (PTR_W'(wr_addr_r) == wptr_r[wr_ctx_r]) && !frozen_r[wr_ctx_r]);
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_nxt && discard_nxt));
  a_xfer_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xfer |-> (write_nxt || discard_nxt || hold_load));
  a_quiet_before_strobe :
  assert property (@(posedge i_clk) !started_r |-> !o_sb_tready);
  a_hold_closes_port :
  assert property (@(posedge i_clk) hold_valid_r |-> !o_sb_tready);
  a_hold_kept_while_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_valid_r && early |=> hold_valid_r && $stable(
      hold_tag_r
  ) && $stable(
      hold_last_r
  ));
  a_hold_replayed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_valid_r && !early |-> (write_nxt || discard_nxt) ##1 !hold_valid_r);
  a_hold_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_valid_r |-> started_r);

  // A bank's written length only grows until its context opens again, and stays
  // fixed once frozen, so a job's INCOMPLETE flag can be read at any time after
  // its soft bits were read
  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_written
    a_written_grows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(open_now && (i_open_ctx == 1'(ctx))) |=>
        (wptr_r[ctx] == $past(
        wptr_r[ctx]
    )) || (wptr_r[ctx] == $past(
        wptr_r[ctx]
    ) + PTR_W'(1)));
    a_frozen_length_fixed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        frozen_r[ctx] && !(open_now && (i_open_ctx == 1'(ctx))) |=> $stable(
        wptr_r[ctx]
    ));
    a_written_in_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wptr_r[ctx]) <= MAX_BEATS);
  end

endmodule
