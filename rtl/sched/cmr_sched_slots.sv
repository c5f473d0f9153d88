// Slot control: strobes, contexts A and B, the configuration snapshot, the
// deadline, abort and the dropped-slot entries. A strobe opens the context
// after the latest opened one when that context is free and no expansion is
// running, and otherwise joins the overrun entry of the latest opened context.
module cmr_sched_slots
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_slot_strobe,
    output logic                       o_slot_accept,
    output logic                       o_open_ctx,
    output slot_seq_t                  o_strobe_seq,
    output slot_seq_t                  o_slot_seq,
    input  glob_cfg_t                  i_glob,
    input  rnti_t     [  NUM_RNTI-1:0] i_rnti,
    input  pbch_cfg_t                  i_pbch,
    input  gen_t                       i_generation,
    input  logic                       i_expanding,
    input  logic                       i_abort_req,
    output slot_cfg_t [           1:0] o_ctx_cfg,
    output logic      [           1:0] o_ctx_aborted,
    output logic      [           1:0] o_halt_abort,
    output logic      [           1:0] o_ctx_busy,
    output logic                       o_abort_busy,
    output logic      [           1:0] o_expired,
    output logic      [           1:0] o_prep_stop,
    input  logic                       i_disc_open,
    input  logic                       i_disc_drop,
    input  logic                       i_summary_show,
    input  logic                       i_summary_take,
    output logic      [BEAT_CNT_W-1:0] o_summary_beats,
    input  logic      [           1:0] i_ctx_free,
    output overrun_t  [           1:0] o_overrun,
    output logic                       o_ev_slot_open,
    output logic                       o_ev_slot_drop,
    output logic                       o_ev_beats,
    output logic                       o_ev_abort_done
);

  localparam logic [BEAT_CNT_W-1:0] BEATS_SAT = '1;
  localparam logic [SEQ_W-1:0] COUNT_SAT = '1;

  // Strobes and contexts
  slot_seq_t strobe_cnt_r;
  slot_seq_t slot_seq_r;
  logic need_r;
  logic last_ctx_r;
  logic prev_open_r;
  logic [1:0] busy_r;
  logic accept;
  logic drop;

  // Snapshot
  logic snap_pend_r;
  logic snap_ctx_r;
  slot_seq_t snap_seq_r;
  slot_cfg_t [1:0] cfg_r;

  // Deadline
  logic dl_load_r;
  logic dl_ctx_r;
  logic [GUARD_W-1:0] dl_guard;
  logic signed [DEADLINE_W-1:0] dl_value;
  logic dl_value_low;
  logic dl_value_near;
  logic [1:0] dl_armed_r;
  logic [1:0][CPMS_W-1:0] dl_cnt_r;
  logic [1:0] dl_stop_r;

  // Abort
  logic [1:0] aborted_r;
  logic [1:0] abort_wait_r;
  logic [1:0] abort_wait_nxt;
  logic abort_busy_r;
  logic abort_done;

  // Overrun entries and summary beats
  overrun_t [1:0] overrun_r;
  overrun_t [1:0] overrun_nxt;
  logic drop_to_entry;
  overrun_t entry_now;
  overrun_t entry_nxt;
  logic entry_new;
  logic [SEQ_W-1:0] count_inc;
  logic [BEAT_CNT_W-1:0] beats_inc;
  logic [1:0] beats_add;
  logic [BEAT_CNT_W-1:0] count_base;
  logic [BEAT_CNT_W:0] count_plus1;
  logic [BEAT_CNT_W:0] count_plus2;
  logic [BEAT_CNT_W-1:0] count_sum;
  logic [BEAT_CNT_W-1:0] beats_r;
  logic [BEAT_CNT_W-1:0] beats_nxt;
  logic [BEAT_CNT_W-1:0] spill_r;
  logic [BEAT_CNT_W-1:0] spill_nxt;
  logic taken_r;
  logic [BEAT_CNT_W-1:0] beats_now;
  logic [BEAT_CNT_W-1:0] spill_now;

  // A strobe in the first cycle of a reset sees stale flags, so it is ignored
  assign accept = i_rst_n && i_slot_strobe && !busy_r[need_r] && !i_expanding;
  assign drop   = i_rst_n && i_slot_strobe && !accept;

  // Strobe bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strobe_cnt_r <= '0;
      slot_seq_r <= '0;
      need_r <= 1'b0;
      last_ctx_r <= 1'b0;
      prev_open_r <= 1'b0;
      dl_load_r <= 1'b0;
      dl_ctx_r <= 1'b0;
      snap_pend_r <= 1'b0;
      snap_ctx_r <= 1'b0;
      snap_seq_r <= '0;
    end else begin
      dl_load_r   <= 1'b0;
      snap_pend_r <= 1'b0;
      if (i_slot_strobe) begin
        strobe_cnt_r <= strobe_cnt_r + slot_seq_t'(1);
        slot_seq_r <= strobe_cnt_r;
        prev_open_r <= accept;
        dl_load_r <= prev_open_r;
        dl_ctx_r <= last_ctx_r;
      end
      if (accept) begin
        need_r <= !need_r;
        last_ctx_r <= need_r;
        snap_pend_r <= 1'b1;
        snap_ctx_r <= need_r;
        snap_seq_r <= strobe_cnt_r;
      end
    end
  end

  // Busy flags: a release in cycle t frees the context from t+1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (i_ctx_free[c]) begin
          busy_r[c] <= 1'b0;
        end
      end
      if (accept) begin
        busy_r[need_r] <= 1'b1;
      end
    end
  end

  // Snapshot, taken after the commit of the strobe cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (snap_pend_r) begin
      cfg_r[snap_ctx_r].generation <= i_generation;
      cfg_r[snap_ctx_r].slot_seq <= snap_seq_r;
      cfg_r[snap_ctx_r].glob <= i_glob;
      cfg_r[snap_ctx_r].rnti <= i_rnti;
      cfg_r[snap_ctx_r].pbch <= i_pbch;
    end
  end

  // Deadline of the previous slot: the slot time of the bank after this
  // strobe's commit, minus the guard of that slot's own snapshot, because the
  // guard covers the slot's own jobs. A slot opened by the same strobe writes
  // the other context's snapshot.
  assign dl_guard = cfg_r[dl_ctx_r].glob.deadline_guard;

  assign dl_value = $signed(
      {1'b0, i_glob.cycles_per_ms >> i_glob.mu}
  ) - $signed(
      {{(DEADLINE_W - GUARD_W) {1'b0}}, dl_guard}
  );

  assign dl_value_low = dl_value < 1;
  assign dl_value_near = dl_value < 2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_armed_r <= '0;
      dl_cnt_r   <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (i_ctx_free[c]) begin
          dl_armed_r[c] <= 1'b0;
        end else if (dl_load_r && (dl_ctx_r == 1'(c))) begin
          dl_armed_r[c] <= busy_r[c];
          dl_cnt_r[c]   <= dl_value_low ? '0 : dl_value[CPMS_W-1:0];
        end else if (dl_armed_r[c] && (dl_cnt_r[c] != '0)) begin
          dl_cnt_r[c] <= dl_cnt_r[c] - CPMS_W'(1);
        end
      end
    end
  end

  // A job whose preparation starts in cycle t reads its first soft bits in
  // t + 1, so preparation stops one cycle ahead of the expiry. The stop flag
  // is a register to keep the issue decision short. In the load cycle itself
  // the new value is not known early enough, so that context is held for
  // the cycle whatever its value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_stop_r <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (i_ctx_free[c]) begin
          dl_stop_r[c] <= 1'b0;
        end else if (dl_load_r && (dl_ctx_r == 1'(c))) begin
          dl_stop_r[c] <= busy_r[c] && dl_value_near;
        end else if (dl_armed_r[c] && (dl_cnt_r[c] != '0)) begin
          dl_stop_r[c] <= dl_cnt_r[c] <= CPMS_W'(2);
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      o_expired[c]   = dl_armed_r[c] && (dl_cnt_r[c] == '0);
      o_prep_stop[c] = dl_stop_r[c] || (dl_load_r && (dl_ctx_r == 1'(c)));
    end
  end

  // Abort marks the contexts busy before a same-cycle strobe
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      abort_wait_nxt[c] = (abort_wait_r[c] || (i_abort_req && busy_r[c])) && !i_ctx_free[c];
    end
    abort_done = abort_busy_r && (abort_wait_r == '0) && !i_abort_req;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborted_r <= '0;
      abort_wait_r <= '0;
      abort_busy_r <= 1'b0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        aborted_r[c] <= (aborted_r[c] || (i_abort_req && busy_r[c])) && !i_ctx_free[c];
      end
      abort_wait_r <= abort_wait_nxt;
      abort_busy_r <= i_abort_req || (abort_busy_r && (abort_wait_r != '0));
    end
  end

  // Overrun entries. A beat of a dropped slot that arrives after its entry was
  // posted with the release goes to the next summary, so it is never lost.
  // Both increments are taken from the registers and only selected by the
  // drop, because the drop depends on the reset and strobe inputs late in the
  // cycle.
  always_comb begin
    entry_now = overrun_r[last_ctx_r];
    entry_new = drop && !entry_now.pending;
    count_inc = (entry_now.count != COUNT_SAT) ? entry_now.count + SEQ_W'(1) : entry_now.count;
    beats_inc = (entry_now.beats != BEATS_SAT) ? entry_now.beats + BEAT_CNT_W'(1) : entry_now.beats;
    drop_to_entry = i_disc_drop && (entry_now.pending || drop) && !i_ctx_free[last_ctx_r];

    entry_nxt = entry_now;
    if (drop) begin
      entry_nxt.pending = 1'b1;
      entry_nxt.count   = entry_new ? SEQ_W'(1) : count_inc;
    end
    if (entry_new) begin
      entry_nxt.first_seq = strobe_cnt_r;
      entry_nxt.beats = drop_to_entry ? BEAT_CNT_W'(1) : '0;
    end else if (drop_to_entry) begin
      entry_nxt.beats = beats_inc;
    end

    overrun_nxt = overrun_r;
    overrun_nxt[last_ctx_r] = entry_nxt;
    for (int c = 0; c < 2; c++) begin
      if (i_ctx_free[c]) begin
        overrun_nxt[c] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_r <= '0;
    end else begin
      overrun_r <= overrun_nxt;
    end
  end

  // Beats for the next summary; while a shown summary waits, new beats spill
  // into the count of the one after it. The take arrives late in the cycle, so
  // the spill count moves into the beat count one cycle later, and until then
  // beats_now and spill_now give the counts as if it had moved. A context
  // release from the result unit also arrives late and decides whether a
  // dropped beat is counted here, so both sums are formed from the registers
  // and the beats to add only select one of them.
  always_comb begin
    beats_now   = taken_r ? spill_r : beats_r;
    spill_now   = taken_r ? '0 : spill_r;
    count_base  = i_summary_show ? spill_now : beats_now;
    count_plus1 = {1'b0, count_base} + (BEAT_CNT_W + 1)'(1);
    count_plus2 = {1'b0, count_base} + (BEAT_CNT_W + 1)'(2);

    beats_add   = 2'(i_disc_open) + 2'(i_disc_drop && !drop_to_entry);
    case (beats_add)
      2'd0: count_sum = count_base;
      2'd1: count_sum = count_plus1[BEAT_CNT_W] ? BEATS_SAT : count_plus1[BEAT_CNT_W-1:0];
      default: count_sum = count_plus2[BEAT_CNT_W] ? BEATS_SAT : count_plus2[BEAT_CNT_W-1:0];
    endcase

    beats_nxt = count_sum;
    spill_nxt = spill_now;
    if (i_summary_show) begin
      beats_nxt = beats_now;
      spill_nxt = count_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_r <= '0;
      spill_r <= '0;
      taken_r <= 1'b0;
    end else begin
      beats_r <= beats_nxt;
      spill_r <= spill_nxt;
      taken_r <= i_summary_take;
    end
  end

  assign o_summary_beats = beats_now;

  assign o_slot_accept = accept;
  assign o_open_ctx = need_r;
  assign o_strobe_seq = strobe_cnt_r;
  assign o_slot_seq = slot_seq_r;
  assign o_ctx_cfg = cfg_r;
  assign o_ctx_aborted = aborted_r;
  assign o_halt_abort = aborted_r | (busy_r & {2{i_abort_req}});
  assign o_ctx_busy = busy_r;
  assign o_abort_busy = abort_busy_r;
  assign o_overrun = overrun_r;
  assign o_ev_slot_open = accept;
  assign o_ev_slot_drop = drop;
  assign o_ev_beats = i_disc_open || i_disc_drop;
  assign o_ev_abort_done = abort_done;

`ifndef SYNTHESIS
  a_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !busy_r[need_r])
  else $error("context opened while busy");

  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_ctx_free[0] || busy_r[0]) && (!i_ctx_free[1] || busy_r[1]))
  else $error("release of a free context");

  a_drop_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop |-> busy_r[last_ctx_r] && !i_ctx_free[last_ctx_r])
  else $error("dropped slot without a busy latest context");

  a_disc_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_disc_open && i_disc_drop))
  else $error("two discarded beats in one cycle");

  a_aborted_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!aborted_r[0] || busy_r[0]) && (!aborted_r[1] || busy_r[1]))
  else $error("aborted flag on a free context");

  a_take_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_summary_take |-> i_summary_show)
  else $error("summary taken without being shown");

  a_spill_while_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_summary_show |-> (spill_now == '0))
  else $error("spilled beats without a waiting summary");

  // Each discarded beat is in exactly one count, posted or pending
  int unsigned chk_disc_r;
  int unsigned chk_posted_r;
  logic chk_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_disc_r <= 0;
      chk_posted_r <= 0;
      chk_sat_r <= 1'b0;
    end else begin
      chk_disc_r <= chk_disc_r + 32'(i_disc_open) + 32'(i_disc_drop);
      chk_posted_r <= chk_posted_r + (i_summary_take ? 32'(beats_now) : 0) +
          ((i_ctx_free[0] && overrun_r[0].pending) ? 32'(overrun_r[0].beats) : 0) +
          ((i_ctx_free[1] && overrun_r[1].pending) ? 32'(overrun_r[1].beats) : 0);
      chk_sat_r <= chk_sat_r || (beats_nxt == BEATS_SAT) || (spill_nxt == BEATS_SAT) ||
          (overrun_nxt[0].beats == BEATS_SAT) || (overrun_nxt[1].beats == BEATS_SAT);
    end
  end

  a_beats_counted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !chk_sat_r |-> (chk_disc_r == chk_posted_r + 32'(beats_now) + 32'(spill_now) +
      32'(overrun_r[0].beats) + 32'(overrun_r[1].beats)))
  else $error("discarded beat lost or counted twice");

  a_stop_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dl_stop_r[0] == (dl_armed_r[0] && (dl_cnt_r[0] <= CPMS_W'(1)))) &&
    (dl_stop_r[1] == (dl_armed_r[1] && (dl_cnt_r[1] <= CPMS_W'(1)))))
  else $error("preparation stop flag out of step with the deadline counter");

  // One property per context, because Verilator does not apply disable iff to
  // an and of two implications
  a_stop_before_expiry_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_prep_stop[0] |=> !o_expired[0])
  else $error("deadline expired without a stop in the cycle before");

  a_stop_before_expiry_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_prep_stop[1] |=> !o_expired[1])
  else $error("deadline expired without a stop in the cycle before");

  a_guard_of_own_snapshot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dl_load_r |-> !(snap_pend_r && (snap_ctx_r == dl_ctx_r)))
  else $error("deadline guard read from a snapshot being written");

  a_abort_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_done |=> !abort_busy_r)
  else $error("abort busy after abort done");
`endif

endmodule
