// Candidate scheduler. Slot control opens contexts A and B at strobes and keeps
// the snapshot, deadline, abort and overrun state, expansion turns the active
// descriptors into each slot's job list, and the sequencer issues the jobs in
// order to preparation, the screen and the core and sends close tokens and
// verdicts to the result unit.
// The base-station build (UCI_EN) adds the UCI pass at the head of expansion.
module cmr_sched
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
#(
    parameter int unsigned LIST_LEN = MAX_JOBS,
    parameter int unsigned DESC_LEN = NUM_DESC,
    parameter bit          UCI_EN   = 1'b0
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_slot_strobe,
    output logic               o_slot_accept,
    output logic               o_open_ctx,
    output slot_seq_t          o_strobe_seq,
    output slot_seq_t          o_slot_seq,
    input  bank_t              i_active,
    input  uci_bank_t          i_active_uci,
    input  gen_t               i_generation,
    input  logic               i_abort_req,
    output slot_cfg_t    [1:0] o_ctx_cfg,
    output logic         [1:0] o_ctx_aborted,
    output logic         [1:0] o_ctx_busy,
    output logic               o_abort_busy,
    input  logic         [1:0] i_sb_frozen,
    input  logic         [1:0] i_sb_short,
    input  logic               i_disc_open,
    input  logic               i_disc_drop,
    output logic               o_prep_start,
    output job_t               o_prep_job,
    input  logic               i_rr_ready,
    input  logic               i_rr_done,
    input  logic               i_cc_ready,
    input  logic               i_cc_done,
    output logic               o_scr_start,
    output job_t               o_scr_job,
    input  logic               i_scr_ready,
    input  logic               i_verdict_valid,
    input  verdict_t           i_verdict,
    output logic               o_verdict_valid,
    output verdict_rel_t       o_verdict,
    output logic               o_core_start,
    output job_t               o_core_job,
    input  logic               i_core_ready,
    output logic               o_core_cancel,
    input  logic               i_core_res_valid,
    input  logic               i_core_llr_release,
    output logic               o_close_valid,
    input  logic               i_close_ready,
    output close_t             o_close,
    output close_dec_t         o_close_dec,
    input  logic               i_res_cc_release,
    input  logic         [1:0] i_ctx_free,
    output overrun_t     [1:0] o_overrun,
    output event_t             o_events
);

  // Slot control
  logic slot_accept;
  logic open_ctx;
  logic expanding;
  logic [1:0] expired;
  logic [1:0] prep_stop;
  logic summary_show;
  logic summary_take;
  logic [BEAT_CNT_W-1:0] summary_beats;
  slot_cfg_t [1:0] ctx_cfg;
  logic [1:0] ctx_aborted;
  logic [1:0] halt_abort;
  logic ev_slot_open;
  logic ev_slot_drop;
  logic ev_beats;
  logic ev_abort_done;

  // Job lists
  job_entry_t [1:0][LIST_LEN-1:0] jobs;
  job_cnt_t [1:0] job_count;
  logic [1:0] exp_done;
  logic [1:0][SKIP_CNT_W-1:0] skipped;
  logic ev_skip;
  uci_entry_t [1:0][NUM_UCI-1:0] uci_jobs;

  // Close tokens
  logic close_push;
  close_t close_token;
  logic close_room;
  logic close_valid;
  close_t close_head;
  close_dec_t close_dec;
  logic post_r;
  logic post_ctx_r;
  logic ev_deadline;

  cmr_sched_slots u_slots (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot_strobe  (i_slot_strobe),
      .o_slot_accept  (slot_accept),
      .o_open_ctx     (open_ctx),
      .o_strobe_seq   (o_strobe_seq),
      .o_slot_seq     (o_slot_seq),
      .i_glob         (i_active.glob),
      .i_rnti         (i_active.rnti),
      .i_pbch         (i_active.pbch),
      .i_generation   (i_generation),
      .i_expanding    (expanding),
      .i_abort_req    (i_abort_req),
      .o_ctx_cfg      (ctx_cfg),
      .o_ctx_aborted  (ctx_aborted),
      .o_halt_abort   (halt_abort),
      .o_ctx_busy     (o_ctx_busy),
      .o_abort_busy   (o_abort_busy),
      .o_expired      (expired),
      .o_prep_stop    (prep_stop),
      .i_disc_open    (i_disc_open),
      .i_disc_drop    (i_disc_drop),
      .i_summary_show (summary_show),
      .i_summary_take (summary_take),
      .o_summary_beats(summary_beats),
      .i_ctx_free     (i_ctx_free),
      .o_overrun      (o_overrun),
      .o_ev_slot_open (ev_slot_open),
      .o_ev_slot_drop (ev_slot_drop),
      .o_ev_beats     (ev_beats),
      .o_ev_abort_done(ev_abort_done)
  );

  cmr_sched_expand #(
      .LIST_LEN(LIST_LEN),
      .DESC_LEN(DESC_LEN),
      .UCI_EN  (UCI_EN)
  ) u_expand (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_open      (slot_accept),
      .i_open_ctx  (open_ctx),
      .i_desc      (i_active.desc),
      .i_size      (i_active.size),
      .i_cinit     (i_active.cinit),
      .i_pbch_desc (i_active.pbch_desc),
      .i_pbch_nid  (i_active.pbch.n_id),
      .i_pbch_lmax (i_active.pbch.lmax),
      .i_uci       (i_active_uci),
      .o_running   (expanding),
      .o_jobs      (jobs),
      .o_count     (job_count),
      .o_done      (exp_done),
      .o_skipped   (skipped),
      .o_uci       (uci_jobs),
      .o_skip_event(ev_skip)
  );

  cmr_sched_seq #(
      .LIST_LEN(LIST_LEN)
  ) u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_open            (slot_accept),
      .i_open_ctx        (open_ctx),
      .i_jobs            (jobs),
      .i_uci             (uci_jobs),
      .i_count           (job_count),
      .i_exp_done        (exp_done),
      .i_skipped         (skipped),
      .i_ctx_cfg         (ctx_cfg),
      .i_halt_abort      (halt_abort),
      .i_expired         (expired),
      .i_prep_stop       (prep_stop),
      .i_sb_frozen       (i_sb_frozen),
      .i_sb_short        (i_sb_short),
      .o_prep_start      (o_prep_start),
      .o_prep_job        (o_prep_job),
      .i_rr_ready        (i_rr_ready),
      .i_rr_done         (i_rr_done),
      .i_cc_ready        (i_cc_ready),
      .i_cc_done         (i_cc_done),
      .o_scr_start       (o_scr_start),
      .o_scr_job         (o_scr_job),
      .i_scr_ready       (i_scr_ready),
      .i_verdict_valid   (i_verdict_valid),
      .i_verdict         (i_verdict),
      .o_verdict_valid   (o_verdict_valid),
      .o_verdict         (o_verdict),
      .o_core_start      (o_core_start),
      .o_core_job        (o_core_job),
      .i_core_ready      (i_core_ready),
      .o_core_cancel     (o_core_cancel),
      .i_core_res_valid  (i_core_res_valid),
      .i_core_llr_release(i_core_llr_release),
      .i_res_cc_release  (i_res_cc_release),
      .o_close_push      (close_push),
      .o_close           (close_token),
      .i_close_room      (close_room),
      .o_ev_deadline     (ev_deadline)
  );

  cmr_sched_close_queue u_close_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (close_push),
      .i_token(close_token),
      .o_room (close_room),
      .o_valid(close_valid),
      .i_ready(i_close_ready && !post_r),
      .o_token(close_head),
      .o_dec  (close_dec)
  );

  // Tokens wait while the result unit posts an overrun entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_r <= 1'b0;
      post_ctx_r <= 1'b0;
    end else if (post_r) begin
      if (i_ctx_free[post_ctx_r]) post_r <= 1'b0;
    end else if (summary_take) begin
      post_r <= o_overrun[close_head.ctx].pending;
      post_ctx_r <= close_head.ctx;
    end
  end

  // Summary beats, counted up to the cycle before it is shown
  assign summary_show  = close_valid && !post_r && close_dec.summary;
  assign summary_take  = summary_show && i_close_ready;
  assign o_close_valid = close_valid && !post_r;

  always_comb begin
    o_close = close_head;
    if (close_dec.summary) o_close.beats = summary_beats;
  end

  assign o_close_dec = close_dec;

  // Events; summary, record and DCI come from the result unit
  always_comb begin
    o_events = '0;
    o_events.slot_open = ev_slot_open;
    o_events.slot_drop = ev_slot_drop;
    o_events.err_overrun = ev_slot_drop;
    o_events.err_beats = ev_beats;
    o_events.err_skip = ev_skip;
    o_events.err_deadline = ev_deadline;
    o_events.abort_done = ev_abort_done;
  end

  assign o_slot_accept = slot_accept;
  assign o_open_ctx = open_ctx;
  assign o_ctx_cfg = ctx_cfg;
  assign o_ctx_aborted = ctx_aborted;

`ifndef SYNTHESIS
  a_accept_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_accept |-> i_slot_strobe)
  else $error("slot accepted without a strobe");

  a_post_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) post_r |-> o_overrun[post_ctx_r].pending)
  else $error("waiting for an overrun entry that is not pending");

  a_close_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_close_valid && !i_close_ready |=> o_close_valid)
  else $error("close valid dropped without ready");
`endif

endmodule
