// Order, ownership and generation checks of the scheduler, bound into cmr_sched
module cmr_sched_sva
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
#(
    parameter int unsigned LIST_LEN = MAX_JOBS,
    parameter int unsigned DESC_LEN = NUM_DESC
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_slot_strobe,
    input glob_cfg_t                                 i_glob,
    input pbch_desc_t   [NUM_PBCH-1:0]               i_pbch_desc,
    input pbch_cfg_t                                 i_pbch,
    input uci_bank_t                                 i_active_uci,
    input logic                                      i_slot_accept,
    input logic                                      i_open_ctx,
    input slot_seq_t                                 i_strobe_seq,
    input gen_t                                      i_generation,
    input logic                                      i_abort_req,
    input slot_cfg_t    [         1:0]               i_ctx_cfg,
    input logic         [         1:0]               i_ctx_busy,
    input logic         [         1:0]               i_ctx_aborted,
    input logic                                      i_expanding,
    input job_cnt_t     [         1:0]               i_count,
    input logic         [         1:0]               i_exp_done,
    input job_entry_t   [         1:0][LIST_LEN-1:0] i_jobs,
    input uci_entry_t   [         1:0][ NUM_UCI-1:0] i_uci,
    input logic                                      i_prep_start,
    input job_t                                      i_prep_job,
    input logic                                      i_scr_start,
    input job_t                                      i_scr_job,
    input logic                                      i_verdict_valid,
    input verdict_rel_t                              i_verdict,
    input logic                                      i_core_start,
    input job_t                                      i_core_job,
    input logic                                      i_core_cancel,
    input logic                                      i_core_res_valid,
    input logic                                      i_llr_release,
    input logic                                      i_cc_release,
    input logic                                      i_close_push,
    input close_t                                    i_close_token,
    input logic                                      i_close_valid,
    input logic                                      i_close_ready,
    input close_t                                    i_close,
    input logic         [         1:0]               i_ctx_free
);

  // Slots in opening order, each until its context is released
  logic [1:0] open_valid_r;
  slot_seq_t [1:0] open_seq_r;
  gen_t [1:0] open_gen_r;
  list_code_e [1:0] open_list_r;
  logic [1:0] open_live_r;
  logic [1:0] open_closed_r;
  job_idx_t closed_r;
  logic close_take;
  logic close_job;
  logic close_summary;
  logic opened_r;
  logic opened_ctx_r;

  assign close_take = i_close_valid && i_close_ready;
  assign close_job = close_take && (i_close.kind != CLOSE_SUMMARY);
  assign close_summary = close_take && (i_close.kind == CLOSE_SUMMARY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= '0;
      open_live_r <= '0;
      open_closed_r <= '0;
      closed_r <= '0;
      opened_r <= 1'b0;
    end else begin
      opened_r <= i_slot_accept;
      opened_ctx_r <= i_open_ctx;
      for (int c = 0; c < 2; c++) begin
        if (open_valid_r[c]) open_live_r[c] <= 1'b1;
        if (i_ctx_free[c]) begin
          open_valid_r[c]  <= 1'b0;
          open_live_r[c]   <= 1'b0;
          open_closed_r[c] <= 1'b0;
        end
      end
      if (close_job) closed_r <= closed_r + job_idx_t'(1);
      if (close_summary) begin
        closed_r <= '0;
        open_closed_r[i_close.ctx] <= 1'b1;
      end
      if (i_slot_accept) begin
        open_valid_r[i_open_ctx] <= 1'b1;
        open_live_r[i_open_ctx] <= 1'b0;
        open_closed_r[i_open_ctx] <= 1'b0;
        open_seq_r[i_open_ctx] <= i_strobe_seq;
      end
      // The snapshot takes the generation of the cycle after the strobe
      if (opened_r) begin
        open_gen_r[opened_ctx_r]  <= i_generation;
        open_list_r[opened_ctx_r] <= i_glob.list_code;
      end
    end
  end

  // Slots close in the order they opened, A first after a reset
  logic head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head <= 1'b0;
    end else if (close_summary) begin
      head <= !head;
    end
  end

  s_close_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_take |-> open_valid_r[head] && !open_closed_r[head] && (i_close.ctx == head) && (i_close.slot_seq == open_seq_r[head]))
  else $error("close token of a slot that is not the oldest open one");

  s_close_job_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_job |-> (i_close.job.ctx == head) && (i_close.job.job == closed_r))
  else $error("close token out of job order");

  s_summary_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_summary |-> (i_close.jobs == closed_r) && (i_count[head] == closed_r) && i_exp_done[head])
  else $error("summary before every listed job has its close token");

  s_close_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_take && open_live_r[head] |-> i_close.generation == open_gen_r[head])
  else $error("close token with another generation than its slot");

  // PBCH jobs: behind every PDCCH job of their slot, in descriptor order, one
  // per valid descriptor of the slot's bank, with the PBCH code fields
  logic [1:0][2:0] pbch_want_r;
  pbch_desc_t [1:0][NUM_PBCH-1:0] pbch_desc_r;
  pbch_cfg_t [1:0] pbch_cfg_r;
  logic pbch_seen_r;
  desc_idx_t pbch_last_r;
  logic [2:0] pbch_closed_r;
  logic [2:0] pbch_valid_cnt;
  logic close_pbch;
  pbch_desc_t close_pdesc;
  logic [2:0] close_v;

  always_comb begin
    pbch_valid_cnt = '0;
    for (int i = 0; i < NUM_PBCH; i++) begin
      pbch_valid_cnt = pbch_valid_cnt + 3'(i_pbch_desc[i].valid);
    end
  end

  // The bank of the snapshot cycle is the one that expansion reads
  always_ff @(posedge i_clk) begin
    if (opened_r) begin
      pbch_want_r[opened_ctx_r] <= pbch_valid_cnt;
      pbch_desc_r[opened_ctx_r] <= i_pbch_desc;
      pbch_cfg_r[opened_ctx_r]  <= i_pbch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pbch_seen_r   <= 1'b0;
      pbch_last_r   <= '0;
      pbch_closed_r <= '0;
    end else if (close_summary) begin
      pbch_seen_r   <= 1'b0;
      pbch_closed_r <= '0;
    end else if (close_pbch) begin
      pbch_seen_r   <= 1'b1;
      pbch_last_r   <= i_close.job.desc;
      pbch_closed_r <= pbch_closed_r + 3'd1;
    end
  end

  assign close_pbch = close_job && i_close.job.pbch;
  assign close_pdesc = pbch_desc_r[head][i_close.job.desc[1:0]];
  assign close_v = close_pdesc.v & ((pbch_cfg_r[head].lmax == LMAX_4) ? 3'b011 : 3'b111);

  s_pbch_after_pdcch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_job && !i_close.job.pbch |-> !pbch_seen_r)
  else $error("PDCCH job after a PBCH job of its slot");

  s_pbch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_pbch && pbch_seen_r |-> i_close.job.desc > pbch_last_r)
  else $error("PBCH jobs out of descriptor order");

  s_pbch_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_summary && open_live_r[head] |-> pbch_closed_r == pbch_want_r[head])
  else $error("PBCH job missing or extra in its slot");

  s_pbch_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_summary && open_live_r[head] |->
      (i_close.jobs - job_idx_t'(pbch_closed_r)) <= job_idx_t'(MAX_JOBS) - job_idx_t'(pbch_want_r[head]))
  else $error("PDCCH jobs reach into the PBCH reservation");

  s_pbch_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_pbch && open_live_r[head] |->
      (i_close.job.desc < desc_idx_t'(NUM_PBCH)) && close_pdesc.valid &&
      (i_close.job.cce == close_pdesc.cce) && (i_close.job.v == close_v) &&
      !i_close.job.css && (i_close.job.size_idx == '0) &&
      (i_close.job.al == al_code_t'(PBCH_AL_CODE)) && (i_close.job.a == pay_len_t'(PBCH_A)) &&
      (i_close.job.k == k_len_t'(PBCH_K)) && (i_close.job.e == e_len_t'(PBCH_E)) &&
      (i_close.job.n_log == n_log_t'(PBCH_NLOG)) &&
      (i_close.job.cinit == CINIT_W'(pbch_cfg_r[head].n_id)) &&
      (i_close.job.rnti_mask == rnti_mask_t'(1)))
  else $error("PBCH token fields differ from its descriptor");

  s_pdcch_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_job && !i_close.job.pbch |-> i_close.job.v == '0)
  else $error("PDCCH token with a nonzero v");

  // Lists only grow during expansion and hold afterwards
  for (genvar c = 0; c < 2; c++) begin : g_list
    s_list_final :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_exp_done[c] && !(i_slot_accept && (i_open_ctx == 1'(c))) |=> $stable(
        i_count[c]
    ))
    else $error("job list changed after its expansion");

    s_snapshot_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_live_r[c] && open_valid_r[c] |-> i_ctx_cfg[c].generation == open_gen_r[c] &&
                                            i_ctx_cfg[c].slot_seq == open_seq_r[c] &&
                                            i_ctx_cfg[c].pbch == pbch_cfg_r[c] &&
                                            i_ctx_cfg[c].glob.list_code == open_list_r[c])
    else $error("snapshot of an open slot changed");
  end

  // Job tokens carry the list size of their slot's bank
  s_prep_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep_start |-> i_prep_job.list_code == open_list_r[i_prep_job.ctx])
  else $error("prepared token with another list size than its slot");

  s_core_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_start |-> i_core_job.list_code == open_list_r[i_core_job.ctx])
  else $error("core token with another list size than its slot");

  // One bank per expansion
  s_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_accept |-> !i_expanding)
  else $error("strobe accepted during expansion");

  s_expansion_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_expanding && $past(
      i_expanding
  ) |-> $stable(
      i_generation
  ))
  else $error("active generation changed during expansion");

  s_reopen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_accept |-> !open_valid_r[i_open_ctx])
  else $error("context reopened before its release");

  // Buffer pairs. Each holds one job, with a flag per reader: the screen until
  // the verdict (screened jobs only), the core until its LLR release or until
  // a reject drops the job before its start, and the result unit until its
  // table release, which comes once per job in preparation order.
  logic [7:0] seq_next_r;
  logic [1:0][7:0] buf_seq_r;
  logic [1:0][JOB_CNT_W:0] buf_tag_r;
  list_code_e [1:0] buf_list_r;
  logic [1:0] scr_owner_r;
  logic [1:0] core_owner_r;
  logic [1:0] core_started_r;
  logic [1:0] cc_owner_r;
  logic cc_next_r;
  logic [1:0] verdict_hit;
  logic [1:0] core_wait;
  logic [1:0] core_older;
  logic drop;
  logic verdict_buf;
  logic head_buf;
  logic run_buf;

  assign drop = i_verdict_valid && !i_verdict.core_res;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      verdict_hit[b] = scr_owner_r[b] && (buf_tag_r[b] == {i_verdict.verdict.ctx, i_verdict.verdict.job});
      core_wait[b] = core_owner_r[b] && !core_started_r[b];
      core_older[b] = $signed(buf_seq_r[1-b] - buf_seq_r[b]) > 0;
    end
    verdict_buf = verdict_hit[1];
    head_buf = (core_wait[0] && core_wait[1]) ? core_older[1] : core_wait[1];
    run_buf = core_started_r[1] && core_owner_r[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_next_r <= '0;
      buf_seq_r <= '0;
      buf_tag_r <= '0;
      scr_owner_r <= '0;
      core_owner_r <= '0;
      core_started_r <= '0;
      cc_owner_r <= '0;
      cc_next_r <= 1'b0;
    end else begin
      if (i_verdict_valid) scr_owner_r[verdict_buf] <= 1'b0;
      if (drop) core_owner_r[verdict_buf] <= 1'b0;
      if (i_core_start) core_started_r[head_buf] <= 1'b1;
      if (i_llr_release) core_owner_r[run_buf] <= 1'b0;
      if (i_cc_release) begin
        cc_owner_r[cc_next_r] <= 1'b0;
        cc_next_r <= !cc_next_r;
      end
      if (i_prep_start) begin
        seq_next_r <= seq_next_r + 8'd1;
        buf_seq_r[i_prep_job.buf_sel] <= seq_next_r;
        buf_tag_r[i_prep_job.buf_sel] <= {i_prep_job.ctx, i_prep_job.job};
        buf_list_r[i_prep_job.buf_sel] <= i_prep_job.list_code;
        scr_owner_r[i_prep_job.buf_sel] <= i_prep_job.screen;
        core_owner_r[i_prep_job.buf_sel] <= 1'b1;
        core_started_r[i_prep_job.buf_sel] <= 1'b0;
        cc_owner_r[i_prep_job.buf_sel] <= 1'b1;
      end
    end
  end

  s_llr_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep_start |-> !scr_owner_r[i_prep_job.buf_sel] && !core_owner_r[i_prep_job.buf_sel] &&
                     !cc_owner_r[i_prep_job.buf_sel])
  else $error("buffer pair refilled while a reader holds it");

  // One property per buffer kind: Verilator does not apply disable iff to an
  // and of two implications, and fired this in reset.
  s_release_llr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_llr_release |-> core_owner_r[run_buf] && core_started_r[run_buf])
  else $error("release of an LLR buffer that no started job holds");

  s_release_cc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cc_release |-> cc_owner_r[cc_next_r])
  else $error("release of a code-table buffer that no token holds");

  s_one_core_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(core_started_r[0] && core_owner_r[0] &&
                                                           core_started_r[1] && core_owner_r[1]))
  else $error("two started jobs hold LLR buffers");

  // Core starts in preparation order, skipping dropped jobs, after expansion,
  // never for a job rejected before or in its start cycle
  s_core_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_start |-> core_wait[head_buf] &&
                     (buf_tag_r[head_buf] == {i_core_job.ctx, i_core_job.job}) &&
                     (i_core_job.buf_sel == head_buf))
  else $error("core start out of preparation order");

  s_core_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_start |-> !(drop && (verdict_buf == head_buf)))
  else $error("core start of a job rejected in the same cycle");

  // The core token keeps the list code that its job was prepared with
  s_core_list_carried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_start |-> i_core_job.list_code == buf_list_r[head_buf])
  else $error("core token with another list code than at its preparation");

  s_core_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_start |-> (i_exp_done[i_core_job.ctx] || i_core_job.uci) &&
                     (i_core_job.job < i_count[i_core_job.ctx]))
  else $error("core start of a PDCCH or PBCH job before expansion ended");

  // Screen and verdicts: every screened job is started once in the screen and
  // gets one verdict, in job order, before its pair is refilled
  logic [1:0] scr_started_r;
  logic scr_buf;

  always_comb begin
    scr_buf = i_scr_job.buf_sel;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scr_started_r <= '0;
    end else begin
      if (i_scr_start) scr_started_r[scr_buf] <= 1'b1;
      if (i_prep_start) scr_started_r[i_prep_job.buf_sel] <= 1'b0;
    end
  end

  s_screen_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scr_start |-> scr_owner_r[scr_buf] && !scr_started_r[scr_buf] &&
                    (buf_tag_r[scr_buf] == {i_scr_job.ctx, i_scr_job.job}) && i_scr_job.screen)
  else $error("screen start of a job that is exempt, not held or screened already");

  s_screen_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scr_start |-> !(scr_owner_r[!scr_buf] && !scr_started_r[!scr_buf] && core_older[!scr_buf]))
  else $error("screen passed over an older job");

  s_verdict_relay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid |-> (verdict_hit != '0) && scr_started_r[verdict_buf])
  else $error("verdict relay of a job that is not in the screen");

  s_verdict_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid |-> !(scr_owner_r[!verdict_buf] && core_older[!verdict_buf]))
  else $error("verdict relay out of job order");

  s_verdict_core_res :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid |-> i_verdict.core_res == (!i_verdict.verdict.reject ||
                                               core_started_r[verdict_buf]))
  else $error("relay core_res differs from the core's start");

  s_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_cancel |-> i_verdict_valid && i_verdict.verdict.reject &&
                      core_started_r[verdict_buf] && !i_core_res_valid)
  else $error("cancel without a reject of the job in the core");

  s_prep_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_start |-> !(core_started_r[0] && core_owner_r[0]) &&
                     !(core_started_r[1] && core_owner_r[1]))
  else $error("core started while its previous job holds an LLR buffer");

  s_prep_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep_start |-> !i_ctx_aborted[i_prep_job.ctx] &&
                     !(i_abort_req && i_ctx_busy[i_prep_job.ctx]))
  else $error("job of an aborted slot prepared");

  // Deadline of each slot, for a job prepared in cycle t that reads its soft
  // bits from t + 1
  logic [1:0] dl_late;
  logic [1:0] dl_expired;

  cmr_sched_deadline_track u_deadline (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slot_strobe(i_slot_strobe),
      .i_slot_accept(i_slot_accept),
      .i_open_ctx   (i_open_ctx),
      .i_open       (open_valid_r),
      .i_ctx_free   (i_ctx_free),
      .i_glob       (i_glob),
      .o_late       (dl_late),
      .o_expired    (dl_expired)
  );

  s_prep_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep_start |-> !dl_late[i_prep_job.ctx])
  else $error("job prepared in the cycle before its deadline expiry or later");

  // Out-of-range UCI jobs: never prepared, closed with CLOSE_RANGE or ABORTED,
  // never retired by the deadline
  s_range_not_prepared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep_start |-> !i_prep_job.out_of_range)
  else $error("out-of-range job prepared");

  s_range_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_close_push && (i_close_token.kind == CLOSE_RANGE) |->
      i_close_token.job.uci && i_close_token.job.out_of_range)
  else $error("RANGE close of a job that is in range");

  s_range_no_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_close_push && (i_close_token.kind == CLOSE_RETIRE) && i_close_token.job.out_of_range |->
      (i_close_token.status == ST_ABORTED))
  else $error("out-of-range job retired by its deadline");

  // Checked where the sequencer pushes the token, as in the proof
  s_deadline_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_close_push && (i_close_token.kind == CLOSE_RETIRE) && (i_close_token.status == ST_DEADLINE)
      |-> dl_expired[i_close_token.job.ctx])
  else $error("DEADLINE retirement before its slot's deadline expiry");

  // UCI jobs: ahead of the other jobs of their slot, in descriptor order, one
  // per VALID descriptor of the table that the slot's expansion read
  localparam int unsigned UCI_LEN = (NUM_UCI < LIST_LEN) ? NUM_UCI : LIST_LEN;

  uci_bank_t [1:0] uci_table_r;
  logic [1:0][UCI_CNT_W-1:0] uci_want_r;
  logic [UCI_CNT_W-1:0] uci_valid_cnt;
  logic uci_seen_r;
  logic uci_other_r;
  desc_idx_t uci_last_r;
  logic [UCI_CNT_W-1:0] uci_closed_r;
  logic close_uci;

  always_comb begin
    uci_valid_cnt = '0;
    for (int i = 0; i < NUM_UCI; i++) begin
      uci_valid_cnt = uci_valid_cnt + UCI_CNT_W'(i_active_uci[i].valid);
    end
  end

  // Expansion takes its groups from the table of the snapshot cycle
  always_ff @(posedge i_clk) begin
    if (opened_r) begin
      uci_table_r[opened_ctx_r] <= i_active_uci;
      uci_want_r[opened_ctx_r]  <= uci_valid_cnt;
    end
  end

  assign close_uci = close_job && i_close.job.uci;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uci_seen_r   <= 1'b0;
      uci_other_r  <= 1'b0;
      uci_last_r   <= '0;
      uci_closed_r <= '0;
    end else if (close_summary) begin
      uci_seen_r   <= 1'b0;
      uci_other_r  <= 1'b0;
      uci_closed_r <= '0;
    end else if (close_uci) begin
      uci_seen_r   <= 1'b1;
      uci_last_r   <= i_close.job.desc;
      uci_closed_r <= uci_closed_r + UCI_CNT_W'(1);
    end else if (close_job) begin
      uci_other_r <= 1'b1;
    end
  end

  s_uci_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_uci |-> !uci_other_r)
  else $error("UCI job after a PDCCH or PBCH job of its slot");

  s_uci_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_uci && uci_seen_r |-> i_close.job.desc > uci_last_r)
  else $error("UCI jobs out of descriptor order");

  s_uci_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_uci && open_live_r[head] |->
      (i_close.job.desc < desc_idx_t'(NUM_UCI)) &&
      uci_table_r[head][i_close.job.desc[UCI_IDX_W-1:0]].valid)
  else $error("UCI job of a descriptor without VALID");

  s_uci_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_summary && open_live_r[head] |-> uci_closed_r == uci_want_r[head])
  else $error("UCI job missing or extra in its slot");

  // The list as expansion leaves it: the first entries are the UCI jobs in
  // descriptor order, a full list still holds every UCI and PBCH job, and a UCI
  // job does not change while its slot's list stands
  logic [1:0][UCI_LEN-1:0][UCI_IDX_W-1:0] uci_rank_idx;
  logic [1:0] uci_kind_ok;
  logic [1:0] uci_kept_ok;
  logic kept_valid_r;
  job_cnt_t [1:0] count_r;
  job_entry_t [1:0][UCI_LEN-1:0] jobs_r;
  uci_entry_t [1:0][UCI_LEN-1:0] uci_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_valid_r <= 1'b0;
    end else begin
      kept_valid_r <= 1'b1;
    end
    count_r <= i_count;
    for (int c = 0; c < 2; c++) begin
      jobs_r[c] <= i_jobs[c][UCI_LEN-1:0];
      uci_r[c]  <= i_uci[c][UCI_LEN-1:0];
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      int unsigned rank;
      rank = 0;
      uci_rank_idx[c] = '0;
      for (int i = 0; i < NUM_UCI; i++) begin
        if (uci_table_r[c][i].valid && (rank < UCI_LEN)) begin
          uci_rank_idx[c][rank] = UCI_IDX_W'(i);
          rank++;
        end
      end
      uci_kind_ok[c] = 1'b1;
      uci_kept_ok[c] = 1'b1;
      for (int j = 0; j < UCI_LEN; j++) begin
        if (JOB_CNT_W'(j) < i_count[c]) begin
          if (i_uci[c][j].uci != (j < int'(uci_want_r[c]))) uci_kind_ok[c] = 1'b0;
          if (i_uci[c][j].uci && ((i_jobs[c][j].desc != desc_idx_t'(uci_rank_idx[c][j])) ||
                                  i_jobs[c][j].pbch)) begin
            uci_kind_ok[c] = 1'b0;
          end
        end
        if ((JOB_CNT_W'(j) < count_r[c]) && uci_r[c][j].uci &&
            ((i_uci[c][j] != uci_r[c][j]) || (i_jobs[c][j] != jobs_r[c][j]))) begin
          uci_kept_ok[c] = 1'b0;
        end
      end
    end
  end

  // Cycles since each context opened, and the UCI groups of its table
  localparam int unsigned AGE_MAX = 1023;

  int unsigned age_r[2];
  logic [1:0][3:0] uci_groups;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      if (i_slot_accept && (i_open_ctx == 1'(c))) begin
        age_r[c] <= 1;
      end else if (age_r[c] < AGE_MAX) begin
        age_r[c] <= age_r[c] + 1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      uci_groups[c] = '0;
      for (int g = 0; g < UCI_GROUPS; g++) begin
        logic any;
        any = 1'b0;
        for (int i = 0; i < UCI_GROUP; i++) begin
          any = any | uci_table_r[c][UCI_GROUP*g+i].valid;
        end
        uci_groups[c] = uci_groups[c] + 4'(any);
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_uci_list
    s_uci_done_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_valid_r[c] && open_live_r[c] |->
        i_exp_done[c] == (age_r[c] >= 2 * DESC_LEN + 3 + int'(uci_groups[c])))
    else $error("job list final at another time than 2 x DESC_LEN + G + 3 cycles after the open");

    s_uci_count_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      opened_r && (opened_ctx_r == 1'(c)) |-> i_count[c] == '0)
    else $error("job list not emptied at the open");

    s_uci_count_grow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kept_valid_r && !(opened_r && (opened_ctx_r == 1'(c))) |->
        (i_count[c] >= count_r[c]) &&
        (7'(i_count[c]) <= 7'(count_r[c]) + 7'(4) + (i_exp_done[c] ? 7'(NUM_PBCH) : 7'(0))))
    else $error("job list shrank or grew by more than a stage-2 cycle appends");

    s_uci_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_valid_r[c] && open_live_r[c] |-> uci_kind_ok[c])
    else $error("list entry of the wrong kind or out of UCI descriptor order");

    s_uci_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_valid_r[c] && open_live_r[c] && i_exp_done[c] |->
        (7'(i_count[c]) >= 7'(uci_want_r[c]) + 7'(pbch_want_r[c])))
    else $error("full list lost a UCI or PBCH job");

    s_uci_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kept_valid_r && !(opened_r && (opened_ctx_r == 1'(c))) |-> uci_kept_ok[c])
    else $error("UCI job changed after it entered the list");
  end

  // A token is a UCI token exactly when its entry is a UCI job, and only a UCI
  // token starts the core before its expansion has ended
  s_uci_prep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_prep_start |-> i_prep_job.uci == ((i_prep_job.job < job_idx_t'(NUM_UCI)) &&
                                        i_uci[i_prep_job.ctx][i_prep_job.job[UCI_IDX_W-1:0]].uci))
  else $error("token kind differs from its list entry");

  s_uci_core_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_start && !i_exp_done[i_core_job.ctx] |-> i_core_job.uci)
  else $error("PDCCH or PBCH token started the core before expansion ended");

  s_uci_core_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_start && i_core_job.uci |->
      open_valid_r[i_core_job.ctx] && (i_core_job.job < job_idx_t'(NUM_UCI)) &&
      i_uci[i_core_job.ctx][i_core_job.job[UCI_IDX_W-1:0]].uci)
  else $error("UCI token started the core without its UCI job in an open slot");

  s_uci_range_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_close_push && (i_close_token.kind == CLOSE_RANGE) |->
      (i_close_token.job.job < job_idx_t'(NUM_UCI)) &&
      i_uci[i_close_token.job.ctx][i_close_token.job.job[UCI_IDX_W-1:0]].uci &&
      i_uci[i_close_token.job.ctx][i_close_token.job.job[UCI_IDX_W-1:0]].out_of_range &&
      (i_close_token.status == ST_NO_DCI))
  else $error("RANGE close of a job that is not an out-of-range UCI job");

endmodule

bind cmr_sched cmr_sched_sva #(
    .LIST_LEN(LIST_LEN),
    .DESC_LEN(DESC_LEN)
) u_sched_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_slot_strobe   (i_slot_strobe),
    .i_glob          (i_active.glob),
    .i_pbch_desc     (i_active.pbch_desc),
    .i_pbch          (i_active.pbch),
    .i_active_uci    (i_active_uci),
    .i_slot_accept   (o_slot_accept),
    .i_open_ctx      (o_open_ctx),
    .i_strobe_seq    (o_strobe_seq),
    .i_generation    (i_generation),
    .i_abort_req     (i_abort_req),
    .i_ctx_cfg       (o_ctx_cfg),
    .i_ctx_busy      (o_ctx_busy),
    .i_ctx_aborted   (o_ctx_aborted),
    .i_expanding     (expanding),
    .i_count         (job_count),
    .i_exp_done      (exp_done),
    .i_jobs          (jobs),
    .i_uci           (uci_jobs),
    .i_prep_start    (o_prep_start),
    .i_prep_job      (o_prep_job),
    .i_scr_start     (o_scr_start),
    .i_scr_job       (o_scr_job),
    .i_verdict_valid (o_verdict_valid),
    .i_verdict       (o_verdict),
    .i_core_start    (o_core_start),
    .i_core_cancel   (o_core_cancel),
    .i_core_res_valid(i_core_res_valid),
    .i_core_job      (o_core_job),
    .i_llr_release   (i_core_llr_release),
    .i_cc_release    (i_res_cc_release),
    .i_close_push    (close_push),
    .i_close_token   (close_token),
    .i_close_valid   (o_close_valid),
    .i_close_ready   (i_close_ready),
    .i_close         (o_close),
    .i_ctx_free      (i_ctx_free)
);
