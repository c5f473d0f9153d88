// Cover points of the instance that span the scheduler, soft-bit buffer and result unit
module cmr_top_cover
  import cmr_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_slot_strobe,
    input logic           i_abort_req,
    input logic     [1:0] i_ctx_busy,
    input logic           i_disc_open,
    input logic           i_disc_drop,
    input logic           i_close_valid,
    input logic           i_close_ready,
    input close_t         i_close,
    input logic     [1:0] i_ctx_free,
    input overrun_t [1:0] i_overrun,
    input logic           i_last_ctx
);

  logic summary_waits;

  assign summary_waits = i_close_valid && (i_close.kind == CLOSE_SUMMARY) && !i_close_ready;

  cp_sb_discard_summary_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_disc_open || i_disc_drop) && summary_waits);

  cp_sb_discard_at_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_disc_drop && i_ctx_free[i_last_ctx] && i_overrun[i_last_ctx].pending);

  cp_abort_at_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort_req && i_slot_strobe && (i_ctx_busy != '0));

endmodule

bind cmr_top cmr_top_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_slot_strobe(i_slot_strobe),
    .i_abort_req  (abort_req),
    .i_ctx_busy   (ctx_busy),
    .i_disc_open  (disc_open),
    .i_disc_drop  (disc_drop),
    .i_close_valid(close_valid),
    .i_close_ready(close_ready),
    .i_close      (close_token),
    .i_ctx_free   (ctx_free),
    .i_overrun    (overrun),
    .i_last_ctx   (u_sched.u_slots.last_ctx_r)
);
