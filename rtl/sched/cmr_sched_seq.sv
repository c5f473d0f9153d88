// Job sequencer. It walks the slots in order and their jobs in job order,
// issuing each job to preparation when both units and its buffer pair are free,
// or retiring it when its slot is aborted or past its deadline, and closes the
// slot with a summary token. Each of the two buffer pairs holds one prepared
// job with a busy flag per reader (screen, core, result unit), and the pair is
// filled again only when every reader is done. The screen takes the oldest
// filled job that needs screening, and the core the oldest filled job that has
// not been rejected, once its slot's expansion has ended (a UCI job does not
// wait for it), without waiting for a pending verdict. A reject drops a job
// that the core has not started, or cancels the core's decode of it.
module cmr_sched_seq
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
#(
    parameter int unsigned LIST_LEN = MAX_JOBS
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_open,
    input  logic                               i_open_ctx,
    input  job_entry_t   [1:0][  LIST_LEN-1:0] i_jobs,
    input  uci_entry_t   [1:0][   NUM_UCI-1:0] i_uci,
    input  job_cnt_t     [1:0]                 i_count,
    input  logic         [1:0]                 i_exp_done,
    input  logic         [1:0][SKIP_CNT_W-1:0] i_skipped,
    input  slot_cfg_t    [1:0]                 i_ctx_cfg,
    input  logic         [1:0]                 i_halt_abort,
    input  logic         [1:0]                 i_expired,
    input  logic         [1:0]                 i_prep_stop,
    input  logic         [1:0]                 i_sb_frozen,
    input  logic         [1:0]                 i_sb_short,
    output logic                               o_prep_start,
    output job_t                               o_prep_job,
    input  logic                               i_rr_ready,
    input  logic                               i_rr_done,
    input  logic                               i_cc_ready,
    input  logic                               i_cc_done,
    output logic                               o_scr_start,
    output job_t                               o_scr_job,
    input  logic                               i_scr_ready,
    input  logic                               i_verdict_valid,
    input  verdict_t                           i_verdict,
    output logic                               o_verdict_valid,
    output verdict_rel_t                       o_verdict,
    output logic                               o_core_start,
    output job_t                               o_core_job,
    input  logic                               i_core_ready,
    output logic                               o_core_cancel,
    input  logic                               i_core_res_valid,
    input  logic                               i_core_llr_release,
    input  logic                               i_res_cc_release,
    output logic                               o_close_push,
    output close_t                             o_close,
    input  logic                               i_close_room,
    output logic                               o_ev_deadline
);

  // Slot walk
  logic cur_r;
  job_idx_t next_r;
  job_idx_t read_idx;
  logic [1:0] pend_r;
  job_entry_t entry;
  uci_entry_t uci_entry;
  logic avail;
  logic out_of_range;
  logic prep;
  logic retire;
  logic range_close;
  logic summary;
  job_t token;

  // Buffer pairs, each with its job and one busy flag per reader
  logic buf_r;
  job_t [1:0] tok_r;
  logic [1:0] rr_r;
  logic [1:0] cc_r;
  logic [1:0] scr_wait_r;
  logic [1:0] scr_run_r;
  logic [1:0] core_wait_r;
  logic [1:0] core_run_r;
  logic [1:0] core_dec_r;
  logic [1:0] res_busy_r;
  logic [1:0] rr_nxt;
  logic [1:0] cc_nxt;
  logic [1:0] scr_wait_nxt;
  logic [1:0] scr_run_nxt;
  logic [1:0] core_wait_nxt;
  logic [1:0] core_run_nxt;
  logic [1:0] core_dec_nxt;
  logic [1:0] res_busy_nxt;
  logic [1:0] live;

  // Reader selection, each the oldest pair in its state
  logic rr_sel;
  logic cc_sel;
  logic scr_sel;
  logic verdict_sel;
  logic head;
  logic release_sel;
  logic cc_release_sel;
  logic head_ready;
  logic scr_start;
  logic reject;
  logic drop;
  logic core_start;
  job_idx_t head_idx;

  // Of two pairs in the same state the older is buf_r, because buf_r is the
  // next pair to fill and the other one was filled after it
  function automatic logic oldest(logic [1:0] set, logic older);
    return (set[0] && set[1]) ? older : set[1];
  endfunction

  // Issue decision
  always_comb begin
    read_idx = (next_r < job_idx_t'(LIST_LEN)) ? next_r : job_idx_t'(0);
    entry = i_jobs[cur_r][read_idx];
    // Other appends clear only the flag, so the UCI fields count only with it set
    uci_entry = '0;
    if ((read_idx < job_idx_t'(NUM_UCI)) && i_uci[cur_r][read_idx[UCI_IDX_W-1:0]].uci) begin
      uci_entry = i_uci[cur_r][read_idx[UCI_IDX_W-1:0]];
    end
    avail = pend_r[cur_r] && (next_r < i_count[cur_r]);
    out_of_range = uci_entry.uci && uci_entry.out_of_range;
    prep = avail && !out_of_range && !i_halt_abort[cur_r] && !i_prep_stop[cur_r] && i_rr_ready &&
           i_cc_ready && !live[buf_r] && i_close_room;
    // The deadline never retires an out-of-range job, an abort may
    retire = avail && (i_halt_abort[cur_r] || (i_expired[cur_r] && !out_of_range)) && i_close_room;
    range_close = avail && out_of_range && !i_halt_abort[cur_r] && i_close_room;
    summary = pend_r[cur_r] && !avail && i_exp_done[cur_r] && i_sb_frozen[cur_r] && i_close_room;
  end

  // Token fields
  always_comb begin
    token.ctx = cur_r;
    token.job = next_r;
    token.desc = entry.desc;
    token.css = entry.css;
    token.cce = entry.cce;
    token.al = entry.al;
    token.size_idx = entry.size_idx;
    token.a = entry.a;
    token.k = uci_entry.uci ? uci_entry.k : entry.a + k_len_t'(CRC_W);
    token.e = uci_entry.uci ? uci_entry.e : e_len_t'(SB_PER_CCE) << entry.al;
    token.n_log = entry.n_log;
    token.cinit = entry.cinit;
    token.rnti_mask = entry.rnti_mask;
    token.list_code = i_ctx_cfg[cur_r].glob.list_code;
    token.et_en = i_ctx_cfg[cur_r].glob.et_en;
    token.pbch = entry.pbch;
    token.v = entry.v;
    token.uci = uci_entry.uci;
    token.first_sb = uci_entry.first_sb;
    token.crc_kind = uci_entry.uci ? uci_entry.crc_kind : CRC_24;
    token.n_pc = uci_entry.n_pc;
    token.n_pc_wm = uci_entry.n_pc_wm;
    token.out_of_range = out_of_range;
    token.uci_a = uci_entry.uci_a;
    token.buf_sel = buf_r;
    token.screen = i_ctx_cfg[cur_r].glob.screen_en && !entry.pbch && !uci_entry.uci;
  end

  // Close token
  always_comb begin
    o_close = '0;
    o_close.ctx = cur_r;
    o_close.slot_seq = i_ctx_cfg[cur_r].slot_seq;
    o_close.generation = i_ctx_cfg[cur_r].generation;
    if (summary) begin
      o_close.kind = CLOSE_SUMMARY;
      o_close.status = ST_DCI;
      o_close.job.ctx = cur_r;
      o_close.jobs = i_count[cur_r];
      o_close.skipped = i_skipped[cur_r];
      o_close.short_slot = i_sb_short[cur_r];
    end else if (retire) begin
      o_close.kind = CLOSE_RETIRE;
      o_close.status = i_halt_abort[cur_r] ? ST_ABORTED : ST_DEADLINE;
      o_close.job = token;
      o_close.job.buf_sel = 1'b0;
    end else if (range_close) begin
      o_close.kind = CLOSE_RANGE;
      o_close.status = ST_NO_DCI;
      o_close.job = token;
      o_close.job.buf_sel = 1'b0;
    end else begin
      o_close.kind = CLOSE_DECODE;
      o_close.status = ST_DCI;
      o_close.job = token;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r  <= 1'b0;
      next_r <= '0;
      pend_r <= '0;
    end else begin
      if (prep || retire || range_close) begin
        next_r <= next_r + job_idx_t'(1);
      end
      if (summary) begin
        cur_r <= !cur_r;
        next_r <= '0;
        pend_r[cur_r] <= 1'b0;
      end
      if (i_open) begin
        pend_r[i_open_ctx] <= 1'b1;
      end
    end
  end

  // Reader selection
  always_comb begin
    live = scr_wait_r | scr_run_r | core_wait_r | core_run_r | res_busy_r;
    rr_sel = oldest(live & ~rr_r, buf_r);
    cc_sel = oldest(live & ~cc_r, buf_r);
    scr_sel = oldest(scr_wait_r, buf_r);
    verdict_sel = oldest(scr_run_r, buf_r);
    head = oldest(core_wait_r, buf_r);
    release_sel = oldest(core_run_r, buf_r);
    cc_release_sel = oldest(res_busy_r, buf_r);
  end

  // Screen start on the oldest job still to screen, once both fills are done
  assign scr_start = scr_wait_r[scr_sel] && rr_r[scr_sel] && cc_r[scr_sel] && i_scr_ready;

  // A reject drops a job that the core has not started, and wins over a core
  // start of that job in the same cycle
  assign reject = i_verdict_valid && i_verdict.reject;
  assign drop = reject && core_wait_r[verdict_sel];

  assign head_ready = core_wait_r[head] && rr_r[head] && cc_r[head] &&
                      (i_exp_done[tok_r[head].ctx] || tok_r[head].uci);
  assign core_start = head_ready && i_core_ready && !(drop && (verdict_sel == head));

  // Reader flags
  always_comb begin
    rr_nxt = rr_r;
    cc_nxt = cc_r;
    scr_wait_nxt = scr_wait_r;
    scr_run_nxt = scr_run_r;
    core_wait_nxt = core_wait_r;
    core_run_nxt = core_run_r;
    core_dec_nxt = core_dec_r;
    res_busy_nxt = res_busy_r;

    // Fills
    if (i_rr_done) rr_nxt[rr_sel] = 1'b1;
    if (i_cc_done) cc_nxt[cc_sel] = 1'b1;

    // Screen
    if (scr_start) begin
      scr_wait_nxt[scr_sel] = 1'b0;
      scr_run_nxt[scr_sel]  = 1'b1;
    end
    if (i_verdict_valid) scr_run_nxt[verdict_sel] = 1'b0;

    // Core
    if (drop) core_wait_nxt[verdict_sel] = 1'b0;
    if (core_start) begin
      core_wait_nxt[head] = 1'b0;
      core_run_nxt[head]  = 1'b1;
    end
    if (i_core_llr_release) core_run_nxt[release_sel] = 1'b0;
    if (i_core_res_valid) core_dec_nxt = '0;
    if (core_start) begin
      core_dec_nxt = '0;
      core_dec_nxt[head] = 1'b1;
    end

    // Result unit
    if (i_res_cc_release) res_busy_nxt[cc_release_sel] = 1'b0;

    // New job
    if (prep) begin
      rr_nxt[buf_r] = 1'b0;
      cc_nxt[buf_r] = 1'b0;
      scr_wait_nxt[buf_r] = token.screen;
      core_wait_nxt[buf_r] = 1'b1;
      res_busy_nxt[buf_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_r <= 1'b0;
      rr_r <= '0;
      cc_r <= '0;
      scr_wait_r <= '0;
      scr_run_r <= '0;
      core_wait_r <= '0;
      core_run_r <= '0;
      core_dec_r <= '0;
      res_busy_r <= '0;
    end else begin
      if (prep) buf_r <= !buf_r;
      rr_r <= rr_nxt;
      cc_r <= cc_nxt;
      scr_wait_r <= scr_wait_nxt;
      scr_run_r <= scr_run_nxt;
      core_wait_r <= core_wait_nxt;
      core_run_r <= core_run_nxt;
      core_dec_r <= core_dec_nxt;
      res_busy_r <= res_busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep) tok_r[buf_r] <= token;
  end

  // Core start with the merged RNTI mask
  always_comb begin
    o_core_job = tok_r[head];
    head_idx = (tok_r[head].job < job_idx_t'(LIST_LEN)) ? tok_r[head].job : job_idx_t'(0);
    o_core_job.rnti_mask = i_jobs[tok_r[head].ctx][head_idx].rnti_mask;
  end

  // Cancel only while the core still decodes the job. Once its result is out
  // the record depends on the verdict alone, so nothing is cancelled.
  assign o_core_cancel = reject && core_dec_r[verdict_sel] && !i_core_res_valid;

  // Verdict to the result unit, in the cycle it arrives
  always_comb begin
    o_verdict_valid = i_verdict_valid;
    o_verdict.verdict = i_verdict;
    o_verdict.core_res = !drop;
  end

  assign o_scr_start = scr_start;
  assign o_scr_job = tok_r[scr_sel];
  assign o_core_start = core_start;
  assign o_prep_start = prep;
  assign o_prep_job = token;
  assign o_close_push = prep || retire || range_close || summary;
  assign o_ev_deadline = retire && !i_halt_abort[cur_r];

`ifndef SYNTHESIS
  // Order and accounting checks
  job_idx_t chk_closed_r;
  logic chk_prep_seen_r;
  logic chk_prep_ctx_r;
  job_idx_t chk_prep_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_closed_r <= '0;
      chk_prep_seen_r <= 1'b0;
      chk_prep_ctx_r <= 1'b0;
      chk_prep_job_r <= '0;
    end else begin
      if (summary) begin
        chk_closed_r <= '0;
      end else if (prep || retire || range_close) begin
        chk_closed_r <= chk_closed_r + job_idx_t'(1);
      end
      // An out-of-range job takes its place in the order without preparation
      if (prep || range_close) begin
        chk_prep_seen_r <= 1'b1;
        chk_prep_ctx_r  <= token.ctx;
        chk_prep_job_r  <= token.job;
      end
    end
  end

  a_one_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {prep, retire, range_close, summary}
  ))
  else $error("two close tokens in one cycle");

  a_close_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (prep || retire || range_close) |-> next_r == chk_closed_r)
  else $error("job closed out of order");

  a_summary_after_jobs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    summary |-> chk_closed_r == i_count[cur_r] && i_exp_done[cur_r])
  else $error("summary before every job is closed");

  a_prep_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prep && chk_prep_seen_r |->
      (token.ctx == chk_prep_ctx_r && token.job == chk_prep_job_r + job_idx_t'(1)) ||
      (token.ctx != chk_prep_ctx_r) || (token.job == '0))
  else $error("prepared token out of order");

  a_prep_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prep |-> i_rr_ready && i_cc_ready)
  else $error("preparation without ready units");

  a_core_after_expansion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    core_start |-> (i_exp_done[tok_r[head].ctx] || tok_r[head].uci) && rr_r[head] && cc_r[head])
  else $error("core started before its job is ready");

  a_range_not_prepared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prep |-> !token.out_of_range && (!token.uci || (token.k != '0)))
  else $error("out-of-range job prepared");

  a_rr_done_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rr_done |-> |(live & ~rr_r))
  else $error("rate recovery done with no job waiting");

  a_cc_done_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cc_done |-> |(live & ~cc_r))
  else $error("code constructor done with no job waiting");

  a_llr_release_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_core_llr_release |-> |core_run_r)
  else $error("LLR release with no started job holding a buffer");

  a_cc_release_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_cc_release |-> |res_busy_r)
  else $error("table release with no job holding a table set");

  // Reader flags. Every prepared job has a sequence tag, so that order can be
  // checked across the two pairs.
  logic [15:0] chk_tag_next_r;
  logic [1:0][15:0] chk_tag_r;
  logic [1:0] chk_rejected_r;
  logic chk_scr_seen_r;
  logic [15:0] chk_scr_last_r;
  logic chk_core_seen_r;
  logic [15:0] chk_core_last_r;
  logic [1:0] chk_younger;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      chk_younger[b] = $signed(chk_tag_r[b] - chk_tag_r[1-b]) > 0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_tag_next_r <= '0;
      chk_tag_r <= '0;
      chk_rejected_r <= '0;
      chk_scr_seen_r <= 1'b0;
      chk_scr_last_r <= '0;
      chk_core_seen_r <= 1'b0;
      chk_core_last_r <= '0;
    end else begin
      if (prep) begin
        chk_tag_next_r <= chk_tag_next_r + 16'd1;
        chk_tag_r[buf_r] <= chk_tag_next_r;
        chk_rejected_r[buf_r] <= 1'b0;
      end
      if (reject) chk_rejected_r[verdict_sel] <= 1'b1;
      if (scr_start) begin
        chk_scr_seen_r <= 1'b1;
        chk_scr_last_r <= chk_tag_r[scr_sel];
      end
      if (core_start) begin
        chk_core_seen_r <= 1'b1;
        chk_core_last_r <= chk_tag_r[head];
      end
    end
  end

  a_refill_screen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prep |-> !scr_wait_r[buf_r] && !scr_run_r[buf_r])
  else $error("buffer pair refilled while the screen holds it");

  a_refill_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prep |-> !core_wait_r[buf_r] && !core_run_r[buf_r])
  else $error("buffer pair refilled while the core holds it");

  a_refill_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prep |-> !res_busy_r[buf_r])
  else $error("buffer pair refilled while the result unit holds it");

  a_screen_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scr_start |-> tok_r[scr_sel].screen && rr_r[scr_sel] && cc_r[scr_sel])
  else $error("screen started on a job that is exempt or not filled");

  a_screen_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scr_start |-> (!scr_wait_r[!scr_sel] || chk_younger[!scr_sel]) &&
                  (!chk_scr_seen_r || ($signed(
      chk_tag_r[scr_sel] - chk_scr_last_r
  ) > 0)))
  else $error("screen started out of job order");

  a_verdict_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid |-> scr_run_r[verdict_sel] &&
                        (i_verdict.ctx == tok_r[verdict_sel].ctx) &&
                        (i_verdict.job == tok_r[verdict_sel].job))
  else $error("verdict for a job that is not in the screen, or out of order");

  a_verdict_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid |-> !scr_run_r[!verdict_sel] || chk_younger[!verdict_sel])
  else $error("verdict of a younger job first");

  a_relay_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_verdict_valid |-> i_verdict_valid && (o_verdict.verdict == i_verdict))
  else $error("verdict relay without its verdict");

  a_relay_core_res :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_verdict_valid |-> o_verdict.core_res == (!i_verdict.reject || !core_wait_r[verdict_sel]))
  else $error("relay says the core takes a job that it never starts, or the reverse");

  a_rejected_not_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_start |-> !chk_rejected_r[head])
  else $error("rejected job started in the core");

  a_reject_wins_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    core_start |-> !(reject && (verdict_sel == head)))
  else $error("core started a job rejected in the same cycle");

  a_core_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    core_start |-> (!core_wait_r[!head] || chk_younger[!head]) &&
                   (!chk_core_seen_r || ($signed(
      chk_tag_r[head] - chk_core_last_r
  ) > 0)))
  else $error("core started out of job order");

  a_core_one_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      core_run_r
  ) && $onehot0(
      core_dec_r
  ))
  else $error("two jobs in the core");

  a_core_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_start |-> core_run_r == '0)
  else $error("core started while its previous job still holds its LLR buffer");

  a_cancel_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_core_cancel |-> reject && core_dec_r[verdict_sel])
  else $error("cancel of a job that the core is not decoding");

  a_screen_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (scr_wait_r & scr_run_r) == '0 && (core_wait_r & (core_run_r | core_dec_r)) == '0)
  else $error("reader in two states");

  // A job reads its soft bits from the cycle after its preparation starts, and
  // that read must begin before the slot's deadline expires
  a_prep_before_expiry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prep |-> !i_expired[cur_r] ##1 !i_expired[chk_prep_ctx_r])
  else $error("preparation in the cycle before the deadline expiry or later");

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_r <= job_idx_t'(LIST_LEN))
  else $error("job index past the list");
`endif

endmodule
