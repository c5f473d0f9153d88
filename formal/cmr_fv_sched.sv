// Proof harness of the scheduler at small sizes: close tokens, core starts and buffers
module cmr_fv_sched
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
#(
    parameter int unsigned LIST_LEN = 4,
    parameter int unsigned DESC_LEN = 2,
    parameter bit          UCI_EN   = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register file: strobe, commit and abort
    input logic i_slot_strobe,
    input logic i_apply,
    input logic i_abort_req,
    input logic [DESC_LEN-1:0] i_desc_valid,
    input logic [DESC_LEN-1:0] i_desc_css,
    input logic [DESC_LEN-1:0] i_desc_seed,
    input logic [DESC_LEN-1:0][1:0] i_desc_cce,
    input al_code_t [DESC_LEN-1:0] i_desc_al,
    input logic [DESC_LEN-1:0][NUM_SIZE-1:0] i_desc_sizes,
    input logic [DESC_LEN-1:0] i_desc_rnti,
    input logic [NUM_SIZE-1:0][1:0] i_size_pick,
    input logic [NUM_SEED-1:0] i_cinit,
    input logic [3:0] i_cycles_per_ms,
    input logic [1:0] i_guard,
    input logic [2:0] i_list_code,
    input logic [NUM_PBCH-1:0] i_pbch_valid,
    input logic [1:0] i_pbch_nid,

    // Expansion model
    input logic [3:0] i_list_grow,
    input job_entry_t [1:0][LIST_LEN-1:0] i_list_entries,
    input logic i_uci_pass,
    input logic [1:0][LIST_LEN-1:0] i_list_uci,
    input logic [1:0][LIST_LEN-1:0] i_list_range,

    // Soft-bit buffer
    input logic [1:0] i_sb_frozen,
    input logic [1:0] i_sb_short,
    input logic       i_disc_open,
    input logic       i_disc_drop,

    // Rate recovery, code constructor and core
    input logic i_rr_ready,
    input logic i_rr_done,
    input logic i_cc_ready,
    input logic i_cc_done,
    input logic i_core_ready,
    input logic i_llr_release,
    input logic i_cc_release,

    // Result unit
    input logic i_close_ready,
    input logic i_post
);

  localparam int unsigned HOLD_DEPTH = 4;

  // Reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  a_init_reset :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Register file model: the bank changes only with an applying strobe
  bank_t bank_r;
  logic [1:0] gen_count_r;
  gen_t gen_r;
  bank_t bank_any;
  logic apply;

  always_comb begin
    bank_any = '0;
    for (int d = 0; d < DESC_LEN; d++) begin
      bank_any.desc[d].valid = i_desc_valid[d];
      bank_any.desc[d].css = i_desc_css[d];
      bank_any.desc[d].seed_sel = i_desc_seed[d];
      bank_any.desc[d].cce = cce_t'(i_desc_cce[d]);
      bank_any.desc[d].al = i_desc_al[d];
      bank_any.desc[d].size_mask = i_desc_sizes[d];
      bank_any.desc[d].rnti_mask = rnti_mask_t'(i_desc_rnti[d]);
    end
    for (int s = 0; s < NUM_SIZE; s++) begin
      case (i_size_pick[s])
        2'd0: bank_any.size[s] = pay_len_t'(0);
        2'd1: bank_any.size[s] = pay_len_t'(20);
        2'd2: bank_any.size[s] = pay_len_t'(72);
        default: bank_any.size[s] = pay_len_t'(140);
      endcase
    end
    for (int s = 0; s < NUM_SEED; s++) begin
      bank_any.cinit[s] = CINIT_W'(i_cinit[s]);
    end
    bank_any.glob.list_code = list_code_e'(i_list_code);
    bank_any.glob.cycles_per_ms = CPMS_W'(i_cycles_per_ms);
    bank_any.glob.deadline_guard = GUARD_W'(i_guard);
    for (int i = 0; i < NUM_PBCH; i++) begin
      bank_any.pbch_desc[i].valid = i_pbch_valid[i];
    end
    bank_any.pbch.n_id = NID_W'(i_pbch_nid);
  end

  // Scheduler
  logic slot_accept;
  logic open_ctx;
  slot_seq_t strobe_seq;
  slot_seq_t slot_seq;
  slot_cfg_t [1:0] ctx_cfg;
  logic [1:0] ctx_aborted;
  logic [1:0] ctx_busy;
  logic abort_busy;
  logic prep_start;
  job_t prep_job;
  logic core_start;
  job_t core_job;
  logic close_valid;
  logic close_ready;
  close_t close_token;
  logic [1:0] ctx_free;
  overrun_t [1:0] overrun;
  event_t sched_events;

  assign apply = i_rst_n && slot_accept && i_apply;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= bank_any;
      gen_count_r <= '0;
    end else if (apply) begin
      bank_r <= bank_any;
      gen_count_r <= gen_count_r + 2'd1;
    end
  end

  // Generations wrap at four, which still tells apart every slot in flight
  assign gen_r = gen_t'(gen_count_r);

  // SCREEN_EN stays 0 in every bank here, so no token is screened and the
  // screen and verdict inputs are tied off
  cmr_sched #(
      .LIST_LEN(LIST_LEN),
      .DESC_LEN(DESC_LEN),
      .UCI_EN  (UCI_EN)
  ) u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot_strobe     (i_slot_strobe),
      .o_slot_accept     (slot_accept),
      .o_open_ctx        (open_ctx),
      .o_strobe_seq      (strobe_seq),
      .o_slot_seq        (slot_seq),
      .i_active          (bank_r),
      .i_active_uci      ('0),
      .i_generation      (gen_r),
      .i_abort_req       (i_abort_req),
      .o_ctx_cfg         (ctx_cfg),
      .o_ctx_aborted     (ctx_aborted),
      .o_ctx_busy        (ctx_busy),
      .o_abort_busy      (abort_busy),
      .i_sb_frozen       (i_sb_frozen),
      .i_sb_short        (i_sb_short),
      .i_disc_open       (i_disc_open),
      .i_disc_drop       (i_disc_drop),
      .o_prep_start      (prep_start),
      .o_prep_job        (prep_job),
      .i_rr_ready        (i_rr_ready),
      .i_rr_done         (i_rr_done),
      .i_cc_ready        (i_cc_ready),
      .i_cc_done         (i_cc_done),
      .o_scr_start       (),
      .o_scr_job         (),
      .i_scr_ready       (1'b0),
      .i_verdict_valid   (1'b0),
      .i_verdict         ('0),
      .o_verdict_valid   (),
      .o_verdict         (),
      .o_core_start      (core_start),
      .o_core_job        (core_job),
      .i_core_ready      (i_core_ready),
      .o_core_cancel     (),
      .i_core_res_valid  (1'b0),
      .i_core_llr_release(i_llr_release),
      .o_close_valid     (close_valid),
      .i_close_ready     (i_close_ready),
      .o_close           (close_token),
      .o_close_dec       (),
      .i_res_cc_release  (i_cc_release),
      .i_ctx_free        (ctx_free),
      .o_overrun         (overrun),
      .o_events          (sched_events)
  );

  // Unit models: done and release pulses only for tokens that are owed one
  logic [2:0] rr_owed_r;
  logic [2:0] built_owed_r;
  logic [2:0] llr_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_owed_r <= '0;
      built_owed_r <= '0;
      llr_owed_r <= '0;
    end else begin
      rr_owed_r <= rr_owed_r + 3'(prep_start) - 3'(i_rr_done);
      built_owed_r <= built_owed_r + 3'(prep_start) - 3'(i_cc_done);
      llr_owed_r <= llr_owed_r + 3'(core_start) - 3'(i_llr_release);
    end
  end

  a_rr_done_owed :
  assume property (@(posedge i_clk) !i_rr_done || (rr_owed_r != '0));
  a_cc_done_owed :
  assume property (@(posedge i_clk) !i_cc_done || (built_owed_r != '0));
  a_llr_release_owed :
  assume property (@(posedge i_clk) !i_llr_release || (llr_owed_r != '0));
  a_disc_single :
  assume property (@(posedge i_clk) !(i_disc_open && i_disc_drop));

  // Open slots per context, each until its context is released
  logic [1:0] open_r;
  logic [1:0] live_r;
  logic [1:0][1:0] gen_of_r;
  list_code_e [1:0] list_of_r;
  logic [1:0] aborted_r;
  logic [1:0] dropped_r;
  logic [1:0] closed_r;
  logic [1:0] summed_r;
  logic latest_r;
  logic push_ctx_r;
  logic take_ctx_r;
  job_idx_t posted_r;

  // Close tokens as the result unit takes them, and its release of each context
  logic take;
  logic take_job;
  logic take_summary;
  logic [1:0] waiting_r;
  logic [1:0] free;
  logic drop;

  assign take = i_rst_n && close_valid && i_close_ready;
  assign take_job = take && (close_token.kind != CLOSE_SUMMARY);
  assign take_summary = take && (close_token.kind == CLOSE_SUMMARY);

  // Close tokens as the sequencer pushes them into the close queue, whose order
  // is proved by close_queue.sby
  logic   push;
  logic   push_job;
  logic   push_summary;
  close_t pushed;

  assign push = i_rst_n && u_sched.close_push;
  assign pushed = u_sched.close_token;
  assign push_job = push && (pushed.kind != CLOSE_SUMMARY);
  assign push_summary = push && (pushed.kind == CLOSE_SUMMARY);
  assign drop = i_rst_n && i_slot_strobe && !slot_accept;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      free[c] = (take_summary && (close_token.ctx == 1'(c)) && !overrun[c].pending) ||
                (waiting_r[c] && i_post);
    end
  end

  assign ctx_free = free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (free[c]) begin
          waiting_r[c] <= 1'b0;
        end else if (take_summary && (close_token.ctx == 1'(c))) begin
          waiting_r[c] <= 1'b1;
        end
      end
    end
  end

  // The result unit takes a decode token only once the core has given its result
  logic [2:0] result_owed_r;
  logic [2:0] cc_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_owed_r <= '0;
      cc_owed_r <= '0;
    end else begin
      result_owed_r <= result_owed_r + 3'(core_start) -
                       3'(take_job && (close_token.kind == CLOSE_DECODE));
      cc_owed_r <= cc_owed_r + 3'(core_start) - 3'(i_cc_release);
    end
  end

  a_decode_after_core :
  assume property (@(posedge i_clk)
    !take_job || (close_token.kind != CLOSE_DECODE) || (result_owed_r != '0));
  a_cc_release_owed :
  assume property (@(posedge i_clk) !i_cc_release || (cc_owed_r != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      live_r <= '0;
      aborted_r <= '0;
      dropped_r <= '0;
      closed_r <= '0;
      summed_r <= '0;
      latest_r <= 1'b0;
      push_ctx_r <= 1'b0;
      take_ctx_r <= 1'b0;
      posted_r <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        live_r[c] <= open_r[c];
        if (i_abort_req && open_r[c]) aborted_r[c] <= 1'b1;
        if (free[c]) begin
          open_r[c] <= 1'b0;
          live_r[c] <= 1'b0;
          aborted_r[c] <= 1'b0;
          dropped_r[c] <= 1'b0;
          closed_r[c] <= 1'b0;
          summed_r[c] <= 1'b0;
        end
      end
      if (drop) dropped_r[latest_r] <= 1'b1;
      if (push_summary) begin
        closed_r[push_ctx_r] <= 1'b1;
        push_ctx_r <= !push_ctx_r;
      end
      if (take_summary) begin
        summed_r[take_ctx_r] <= 1'b1;
        take_ctx_r <= !take_ctx_r;
      end
      if (push_job) posted_r <= posted_r + job_idx_t'(1);
      if (push_summary) posted_r <= '0;
      if (slot_accept) begin
        open_r[open_ctx] <= 1'b1;
        live_r[open_ctx] <= 1'b0;
        gen_of_r[open_ctx] <= gen_count_r + 2'(apply);
        list_of_r[open_ctx] <= apply ? bank_any.glob.list_code : bank_r.glob.list_code;
        aborted_r[open_ctx] <= 1'b0;
        dropped_r[open_ctx] <= 1'b0;
        closed_r[open_ctx] <= 1'b0;
        summed_r[open_ctx] <= 1'b0;
        latest_r <= open_ctx;
      end
    end
  end

  // Buffer holders, released in preparation order
  logic [2:0] llr_held_r;
  logic [2:0] cc_held_r;
  logic [1:0] llr_owner_r;
  logic [1:0] cc_owner_r;
  logic [HOLD_DEPTH-1:0] llr_order_r;
  logic [HOLD_DEPTH-1:0] cc_order_r;

  // Preparation order as a shift register of buffer numbers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_held_r  <= '0;
      cc_held_r   <= '0;
      llr_owner_r <= '0;
      cc_owner_r  <= '0;
    end else begin
      llr_held_r <= llr_held_r + 3'(prep_start) - 3'(i_llr_release);
      cc_held_r  <= cc_held_r + 3'(prep_start) - 3'(i_cc_release);
      if (i_llr_release) begin
        llr_owner_r[llr_order_r[0]] <= 1'b0;
      end
      if (i_cc_release) begin
        cc_owner_r[cc_order_r[0]] <= 1'b0;
      end
      if (prep_start) begin
        llr_owner_r[prep_job.buf_sel] <= 1'b1;
        cc_owner_r[prep_job.buf_sel]  <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_order_r <= '0;
      cc_order_r  <= '0;
    end else begin
      llr_order_r <= i_llr_release ? (llr_order_r >> 1) : llr_order_r;
      cc_order_r  <= i_cc_release ? (cc_order_r >> 1) : cc_order_r;
      if (prep_start) begin
        llr_order_r[llr_held_r-3'(i_llr_release)] <= prep_job.buf_sel;
        cc_order_r[cc_held_r-3'(i_cc_release)] <= prep_job.buf_sel;
      end
    end
  end

  // Deadline of each slot. The bank keeps mu at 0, so V is at most 15 and
  // five bits of count are enough.
  logic [1:0] dl_late;
  logic [1:0] dl_expired;

  cmr_sched_deadline_track #(
      .LEFT_W(5)
  ) u_deadline (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slot_strobe(i_slot_strobe),
      .i_slot_accept(slot_accept),
      .i_open_ctx   (open_ctx),
      .i_open       (open_r),
      .i_ctx_free   (free),
      .i_glob       (bank_r.glob),
      .o_late       (dl_late),
      .o_expired    (dl_expired)
  );

  // A PBCH entry has the fixed PBCH fields, as expand.sby proves
  for (genvar c = 0; c < 2; c++) begin : g_pbch_shape
    for (genvar j = 0; j < LIST_LEN; j++) begin : g_entry
      a_pbch_entry :
      assume property (@(posedge i_clk)
        !i_list_entries[c][j].pbch ||
        ((i_list_entries[c][j].a == pay_len_t'(PBCH_A)) &&
         (i_list_entries[c][j].al == al_code_t'(PBCH_AL_CODE)) &&
         (i_list_entries[c][j].n_log == n_log_t'(PBCH_NLOG)) &&
         (i_list_entries[c][j].rnti_mask == rnti_mask_t'(1))));
    end
  end

  // Properties

  // PBCH tokens: the PBCH code and the entry's v, to preparation and the core
  f_pbch_prep :
  assert property (@(posedge i_clk)
    !i_rst_n || !prep_start || !prep_job.pbch ||
    ((prep_job.k == k_len_t'(PBCH_K)) && (prep_job.e == e_len_t'(PBCH_E)) &&
     (prep_job.n_log == n_log_t'(PBCH_NLOG)) && (prep_job.rnti_mask == rnti_mask_t'(1)) &&
     (prep_job.v == i_list_entries[prep_job.ctx][prep_job.job].v)));

  f_pbch_core :
  assert property (@(posedge i_clk)
    !i_rst_n || !core_start || !core_job.pbch ||
    ((core_job.k == k_len_t'(PBCH_K)) && (core_job.e == e_len_t'(PBCH_E))));

  f_pbch_close :
  assert property (@(posedge i_clk)
    !push_job || (pushed.job.pbch == i_list_entries[pushed.job.ctx][pushed.job.job].pbch));

  // Close tokens: each slot's jobs in job order, then its summary, slots in order
  f_close_slot :
  assert property (@(posedge i_clk)
    !push || (open_r[push_ctx_r] && !closed_r[push_ctx_r] && (pushed.ctx == push_ctx_r) &&
              (pushed.generation == gen_t'(gen_of_r[push_ctx_r]))));

  f_close_job_order :
  assert property (@(posedge i_clk)
    !push_job || ((pushed.job.ctx == push_ctx_r) && (pushed.job.job == posted_r)));

  f_summary_count :
  assert property (@(posedge i_clk)
    !push_summary || ((pushed.jobs == posted_r) && u_sched.u_expand.o_done[push_ctx_r] &&
                      (u_sched.u_expand.o_count[push_ctx_r] == posted_r)));

  f_summary_taken :
  assert property (@(posedge i_clk)
    !take_summary || ((close_token.ctx == take_ctx_r) && open_r[take_ctx_r] &&
                      closed_r[take_ctx_r] && !summed_r[take_ctx_r]));

  // Tokens wait while an overrun entry is posted, and the entry matches the drops
  f_overrun_first :
  assert property (@(posedge i_clk) !take || (waiting_r == '0));

  f_overrun_entry :
  assert property (@(posedge i_clk)
    !i_rst_n || ((overrun[0].pending == dropped_r[0]) && (overrun[1].pending == dropped_r[1])));

  f_drop_owner :
  assert property (@(posedge i_clk) !drop || open_r[latest_r]);

  // Abort: the flag holds until release, and later job tokens are ABORTED retirements
  f_abort_flag :
  assert property (@(posedge i_clk) !i_rst_n || (ctx_aborted == aborted_r));

  f_abort_token :
  assert property (@(posedge i_clk)
    !push_job || !(aborted_r[pushed.job.ctx] || i_abort_req) ||
    ((pushed.kind == CLOSE_RETIRE) && (pushed.status == ST_ABORTED)));

  f_prep_not_aborted :
  assert property (@(posedge i_clk)
    !i_rst_n || !prep_start ||
    (!aborted_r[prep_job.ctx] && !(i_abort_req && ctx_busy[prep_job.ctx])));

  // A context reopens only after its release
  f_reopen :
  assert property (@(posedge i_clk) !i_rst_n || !slot_accept || !open_r[open_ctx]);

  f_busy :
  assert property (@(posedge i_clk) !i_rst_n || (ctx_busy == open_r));

  // One bank per slot: no strobe accepted during expansion, which reads its slot's bank
  f_accept_idle :
  assert property (@(posedge i_clk) !i_rst_n || !slot_accept || !u_sched.u_expand.o_running);

  f_expand_bank :
  assert property (@(posedge i_clk)
    !i_rst_n || !u_sched.u_expand.o_running ||
    (open_r[u_sched.u_expand.ctx_r] && (latest_r == u_sched.u_expand.ctx_r) &&
     (gen_of_r[u_sched.u_expand.ctx_r] == gen_count_r)));

  f_snapshot_0 :
  assert property (@(posedge i_clk)
    !i_rst_n || !live_r[0] || (ctx_cfg[0].generation == gen_t'(gen_of_r[0])));

  f_snapshot_1 :
  assert property (@(posedge i_clk)
    !i_rst_n || !live_r[1] || (ctx_cfg[1].generation == gen_t'(gen_of_r[1])));

  // Core starts in preparation order, in an open slot, after its expansion
  logic [2:0] prep_fill;
  logic [JOB_CNT_W:0] prep_head;

  cmr_sched_prep_track #(
      .TAG_W (JOB_CNT_W + 1),
      .FILL_W(3),
      .DEPTH (3)
  ) u_prep (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_prep_start(prep_start),
      .i_prep_tag  ({prep_job.ctx, prep_job.job}),
      .i_core_start(core_start),
      .o_fill      (prep_fill),
      .o_head      (prep_head)
  );

  f_core_order :
  assert property (@(posedge i_clk)
    !i_rst_n || !core_start || ((prep_fill != '0) && (prep_head == {core_job.ctx, core_job.job})));

  f_prep_fill :
  assert property (@(posedge i_clk) !i_rst_n || (prep_fill <= 3'd2));

  f_core_start :
  assert property (@(posedge i_clk)
    !i_rst_n || !core_start ||
    (open_r[core_job.ctx] && u_sched.u_expand.o_done[core_job.ctx] &&
     (core_job.job < u_sched.u_expand.o_count[core_job.ctx])));

  // A buffer is given to one token at a time
  f_llr_owner :
  assert property (@(posedge i_clk) !i_rst_n || !prep_start || !llr_owner_r[prep_job.buf_sel]);

  f_cc_owner :
  assert property (@(posedge i_clk) !i_rst_n || !prep_start || !cc_owner_r[prep_job.buf_sel]);

  f_llr_held :
  assert property (@(posedge i_clk) !i_rst_n || (llr_held_r <= 3'd2));

  f_cc_held :
  assert property (@(posedge i_clk) !i_rst_n || (cc_held_r <= 3'd2));

  // Every token of a slot carries the list size of the bank that the slot
  // opened with. The prove task did not end within 20 minutes with the two
  // token properties, so each has a task of its own that assumes the
  // properties of the prove task. The core token is proved there against the
  // code of its preparation. Against the slot's code at the core start, which
  // also needs the slot to stay open until then, it is checked by the bounded
  // task only.
  f_snapshot_list_0 :
  assert property (@(posedge i_clk)
    !i_rst_n || !live_r[0] || (ctx_cfg[0].glob.list_code == list_of_r[0]));

  f_snapshot_list_1 :
  assert property (@(posedge i_clk)
    !i_rst_n || !live_r[1] || (ctx_cfg[1].glob.list_code == list_of_r[1]));

  f_prep_list :
  assert property (@(posedge i_clk)
    !i_rst_n || !prep_start || (prep_job.list_code == list_of_r[prep_job.ctx]));

  f_core_list :
  assert property (@(posedge i_clk)
    !i_rst_n || !core_start || (core_job.list_code == list_of_r[core_job.ctx]));

  // The core token carries the list code that its job was prepared with
  logic [2:0] prep_list_fill;
  logic [2:0] prep_list_head;

  cmr_sched_prep_track #(
      .TAG_W (3),
      .FILL_W(3),
      .DEPTH (3)
  ) u_prep_list (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_prep_start(prep_start),
      .i_prep_tag  (prep_job.list_code),
      .i_core_start(core_start),
      .o_fill      (prep_list_fill),
      .o_head      (prep_list_head)
  );

  f_core_list_carried :
  assert property (@(posedge i_clk)
    !i_rst_n || !core_start || (core_job.list_code == prep_list_head));

  // Deadline: a job prepared in cycle t reads its soft bits from t + 1, which
  // must be before the expiry, and DEADLINE retirements come only after it
  f_prep_deadline :
  assert property (@(posedge i_clk) !i_rst_n || !prep_start || !dl_late[prep_job.ctx]);

  f_deadline_retire :
  assert property (@(posedge i_clk)
    !push_job || (pushed.kind != CLOSE_RETIRE) || (pushed.status != ST_DEADLINE) ||
    dl_expired[pushed.job.ctx]);

  // The slot is past its deadline exactly from the cycle that the rule gives,
  // with the guard of its own snapshot and the slot time after the next strobe
  f_deadline_exact :
  assert property (@(posedge i_clk) !i_rst_n || (u_sched.u_slots.o_expired == dl_expired));

  // Lemmas for the induction: the counters of both contexts agree
  for (genvar c = 0; c < 2; c++) begin : g_deadline
    f_deadline_armed :
    assert property (@(posedge i_clk)
      !i_rst_n || (u_sched.u_slots.dl_armed_r[c] == u_deadline.armed_r[c]));

    f_deadline_count :
    assert property (@(posedge i_clk)
      !i_rst_n || (u_sched.u_slots.dl_cnt_r[c] == CPMS_W'(u_deadline.left_r[c])));
  end

  // Base-station build: UCI jobs
  if (UCI_EN) begin : g_uci
    logic valid_r = 1'b0;
    logic rst_n_r;
    job_cnt_t [1:0] count_r;
    logic [1:0][LIST_LEN-1:0] list_uci_r;
    logic [1:0][LIST_LEN-1:0] list_range_r;
    job_cnt_t [1:0] count;
    logic [1:0] done;

    assign count = u_sched.u_expand.o_count;
    assign done  = u_sched.u_expand.o_done;

    always_ff @(posedge i_clk) begin
      valid_r <= 1'b1;
      rst_n_r <= i_rst_n;
      count_r <= count;
      list_uci_r <= i_list_uci;
      list_range_r <= i_list_range;
    end

    // An entry keeps its kind while it stays in the list, as expand_uci.sby
    // proves, and a UCI entry is no PBCH entry
    for (genvar c = 0; c < 2; c++) begin : g_ctx
      for (genvar j = 0; j < LIST_LEN; j++) begin : g_entry
        a_uci_kept :
        assume property (@(posedge i_clk)
          !valid_r || !rst_n_r || !i_rst_n ||
          !((JOB_CNT_W'(j) < count_r[c]) && (JOB_CNT_W'(j) < count[c])) ||
          ((i_list_uci[c][j] == list_uci_r[c][j]) && (i_list_range[c][j] == list_range_r[c][j])));

        a_uci_not_pbch :
        assume property (@(posedge i_clk) !i_list_uci[c][j] || !i_list_entries[c][j].pbch);
      end
    end

    // A token is a UCI token exactly when its entry is a UCI job, and an
    // out-of-range job is never prepared
    f_uci_prep :
    assert property (@(posedge i_clk)
      !i_rst_n || !prep_start ||
      ((prep_job.uci == i_list_uci[prep_job.ctx][prep_job.job]) && !prep_job.out_of_range &&
       !(i_list_uci[prep_job.ctx][prep_job.job] && i_list_range[prep_job.ctx][prep_job.job])));

    // Only a UCI token starts the core before its expansion has ended, and
    // then its entry is still the UCI job of an open slot
    f_uci_core_early :
    assert property (@(posedge i_clk)
      !i_rst_n || !core_start || done[core_job.ctx] || core_job.uci);

    f_uci_core_start :
    assert property (@(posedge i_clk)
      !i_rst_n || !core_start ||
      (open_r[core_job.ctx] && (core_job.job < count[core_job.ctx]) &&
       (done[core_job.ctx] || (core_job.uci && i_list_uci[core_job.ctx][core_job.job]))));

    // A RANGE token closes an out-of-range UCI job in place of its preparation
    f_uci_range_close :
    assert property (@(posedge i_clk)
      !push_job || (pushed.kind != CLOSE_RANGE) ||
      (i_list_uci[pushed.job.ctx][pushed.job.job] && i_list_range[pushed.job.ctx][pushed.job.job] &&
       (pushed.status == ST_NO_DCI)));
  end

endmodule
