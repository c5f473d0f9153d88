// Job sequencer. It walks the slots in order and their jobs in job order,
// issuing each job to preparation when both units and its buffer pair are free,
// or retiring it when its slot is aborted or past its deadline, and closes the
// slot with a summary token. Prepared tokens wait in a two-entry queue until
// both units are done and the slot's expansion has finished, and then start
// the core with the job's final RNTI mask. A UCI job is final when appended, so
// it does not wait for the end of expansion, and an out-of-range one only
// sends its close token.
module cmr_sched_seq
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
#(
    parameter int unsigned LIST_LEN = MAX_JOBS
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_open,
    input  logic                             i_open_ctx,
    input  job_entry_t [1:0][  LIST_LEN-1:0] i_jobs,
    input  uci_entry_t [1:0][   NUM_UCI-1:0] i_uci,
    input  job_cnt_t   [1:0]                 i_count,
    input  logic       [1:0]                 i_exp_done,
    input  logic       [1:0][SKIP_CNT_W-1:0] i_skipped,
    input  slot_cfg_t  [1:0]                 i_ctx_cfg,
    input  logic       [1:0]                 i_halt_abort,
    input  logic       [1:0]                 i_expired,
    input  logic       [1:0]                 i_prep_stop,
    input  logic       [1:0]                 i_sb_frozen,
    input  logic       [1:0]                 i_sb_short,
    output logic                             o_prep_start,
    output job_t                             o_prep_job,
    input  logic                             i_rr_ready,
    input  logic                             i_rr_done,
    input  logic                             i_cc_ready,
    input  logic                             i_cc_done,
    output logic                             o_core_start,
    output job_t                             o_core_job,
    input  logic                             i_core_ready,
    input  logic                             i_core_llr_release,
    input  logic                             i_res_cc_release,
    output logic                             o_close_push,
    output close_t                           o_close,
    input  logic                             i_close_room,
    output logic                             o_ev_deadline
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

  // Buffers
  logic buf_r;
  logic [1:0] llr_busy_r;
  logic [1:0] cc_busy_r;
  logic llr_rel_r;
  logic cc_rel_r;

  // Prepared tokens
  logic [PREP_DEPTH-1:0] q_valid_r;
  job_t [PREP_DEPTH-1:0] q_tok_r;
  logic [PREP_DEPTH-1:0] q_rr_r;
  logic [PREP_DEPTH-1:0] q_cc_r;
  logic [PREP_DEPTH-1:0] q_valid_nxt;
  job_t [PREP_DEPTH-1:0] q_tok_nxt;
  logic [PREP_DEPTH-1:0] q_rr_nxt;
  logic [PREP_DEPTH-1:0] q_cc_nxt;
  logic core_start;
  logic q_room;
  job_idx_t head_idx;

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
    q_room = !q_valid_r[PREP_DEPTH-1];
    prep = avail && !out_of_range && !i_halt_abort[cur_r] && !i_prep_stop[cur_r] && i_rr_ready &&
           i_cc_ready && !llr_busy_r[buf_r] && !cc_busy_r[buf_r] && i_close_room && q_room;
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

  // Buffer pairs, released in token order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_r <= 1'b0;
      llr_busy_r <= '0;
      cc_busy_r <= '0;
      llr_rel_r <= 1'b0;
      cc_rel_r <= 1'b0;
    end else begin
      if (i_core_llr_release) begin
        llr_busy_r[llr_rel_r] <= 1'b0;
        llr_rel_r <= !llr_rel_r;
      end
      if (i_res_cc_release) begin
        cc_busy_r[cc_rel_r] <= 1'b0;
        cc_rel_r <= !cc_rel_r;
      end
      if (prep) begin
        buf_r <= !buf_r;
        llr_busy_r[buf_r] <= 1'b1;
        cc_busy_r[buf_r] <= 1'b1;
      end
    end
  end

  // Prepared tokens: done pulses go to the oldest token still waiting
  assign core_start = q_valid_r[0] && q_rr_r[0] && q_cc_r[0] &&
                      (i_exp_done[q_tok_r[0].ctx] || q_tok_r[0].uci) && i_core_ready;

  always_comb begin
    logic rr_given;
    logic cc_given;
    int unsigned fill;
    q_valid_nxt = q_valid_r;
    q_tok_nxt = q_tok_r;
    q_rr_nxt = q_rr_r;
    q_cc_nxt = q_cc_r;
    rr_given = 1'b0;
    cc_given = 1'b0;
    for (int i = 0; i < PREP_DEPTH; i++) begin
      if (i_rr_done && !rr_given && q_valid_r[i] && !q_rr_r[i]) begin
        q_rr_nxt[i] = 1'b1;
        rr_given = 1'b1;
      end
      if (i_cc_done && !cc_given && q_valid_r[i] && !q_cc_r[i]) begin
        q_cc_nxt[i] = 1'b1;
        cc_given = 1'b1;
      end
    end
    if (core_start) begin
      for (int i = 0; i < PREP_DEPTH - 1; i++) begin
        q_valid_nxt[i] = q_valid_nxt[i+1];
        q_tok_nxt[i] = q_tok_nxt[i+1];
        q_rr_nxt[i] = q_rr_nxt[i+1];
        q_cc_nxt[i] = q_cc_nxt[i+1];
      end
      q_valid_nxt[PREP_DEPTH-1] = 1'b0;
      q_rr_nxt[PREP_DEPTH-1] = 1'b0;
      q_cc_nxt[PREP_DEPTH-1] = 1'b0;
    end
    fill = 0;
    for (int i = 0; i < PREP_DEPTH; i++) begin
      if (q_valid_nxt[i]) begin
        fill = i + 1;
      end
    end
    if (prep) begin
      for (int i = 0; i < PREP_DEPTH; i++) begin
        if (i == fill) begin
          q_valid_nxt[i] = 1'b1;
          q_tok_nxt[i] = token;
          q_rr_nxt[i] = 1'b0;
          q_cc_nxt[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= '0;
      q_rr_r <= '0;
      q_cc_r <= '0;
    end else begin
      q_valid_r <= q_valid_nxt;
      q_rr_r <= q_rr_nxt;
      q_cc_r <= q_cc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    q_tok_r <= q_tok_nxt;
  end

  // Core start with the merged RNTI mask
  always_comb begin
    o_core_job = q_tok_r[0];
    head_idx = (q_tok_r[0].job < job_idx_t'(LIST_LEN)) ? q_tok_r[0].job : job_idx_t'(0);
    o_core_job.rnti_mask = i_jobs[q_tok_r[0].ctx][head_idx].rnti_mask;
  end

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

  a_prep_buffers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prep |-> !llr_busy_r[buf_r] && !cc_busy_r[buf_r] && i_rr_ready && i_cc_ready)
  else $error("preparation into a busy buffer");

  a_core_after_expansion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    core_start |-> (i_exp_done[q_tok_r[0].ctx] || q_tok_r[0].uci) && q_rr_r[0] && q_cc_r[0])
  else $error("core started before its job is ready");

  a_range_not_prepared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prep |-> !token.out_of_range && (!token.uci || (token.k != '0)))
  else $error("out-of-range job prepared");

  a_done_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_rr_done || |(q_valid_r & ~q_rr_r)) && (!i_cc_done || |(q_valid_r & ~q_cc_r)))
  else $error("done pulse with no token waiting");

  a_release_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_core_llr_release || llr_busy_r[llr_rel_r]) &&
    (!i_res_cc_release || cc_busy_r[cc_rel_r]))
  else $error("release of a free buffer");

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
