// Cover points of the scheduler
module cmr_sched_cover
  import cmr_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_slot_strobe,
    input logic                           i_slot_accept,
    input logic                           i_open_ctx,
    input logic                           i_expanding,
    input logic                           i_abort_req,
    input logic       [         1:0]      i_expired,
    input logic       [         1:0]      i_ctx_busy,
    input logic       [         1:0]      i_ctx_free,
    input overrun_t   [         1:0]      i_overrun,
    input slot_cfg_t  [         1:0]      i_ctx_cfg,
    input glob_cfg_t                      i_glob,
    input pbch_desc_t [NUM_PBCH-1:0]      i_pbch_desc,
    input logic       [         1:0][5:0] i_job_count,
    input logic                           i_close_push,
    input close_t                         i_close_token,
    input logic                           i_close_valid,
    input logic                           i_close_ready,
    input close_t                         i_close,
    input logic                           i_deadline_load,
    input logic                           i_deadline_ctx
);

  // Slot opened in the previous cycle, whose snapshot is taken now
  logic opened_r;
  logic opened_ctx_r;
  logic other_ctx;
  logic [1:0][5:0] posted_r;
  logic other_has_jobs;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_r <= 1'b0;
      opened_ctx_r <= 1'b0;
    end else begin
      opened_r <= i_slot_accept;
      opened_ctx_r <= i_open_ctx;
    end
  end

  // Job records of each context that the result unit has taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      posted_r <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (i_slot_accept && (i_open_ctx == 1'(c))) begin
          posted_r[c] <= '0;
        end else if (i_close_valid && i_close_ready && (i_close.kind != CLOSE_SUMMARY) &&
                     (i_close.ctx == 1'(c))) begin
          posted_r[c] <= posted_r[c] + 6'd1;
        end
      end
    end
  end

  assign other_ctx = !opened_ctx_r;
  assign other_has_jobs = i_ctx_busy[other_ctx] && (posted_r[other_ctx] < i_job_count[other_ctx]);

  // Deadline retirements and the numerology their deadline was loaded with
  logic deadline_retire;
  logic [1:0][1:0] deadline_mu_r;
  logic [1:0] retired_r;
  logic [1:0] expired_r;

  assign deadline_retire = i_close_push && (i_close_token.kind == CLOSE_RETIRE) &&
                           (i_close_token.status == ST_DEADLINE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deadline_mu_r <= '0;
      retired_r <= '0;
      expired_r <= '0;
    end else begin
      expired_r <= i_expired;
      if (i_deadline_load) begin
        deadline_mu_r[i_deadline_ctx] <= i_glob.mu;
      end
      for (int c = 0; c < 2; c++) begin
        if (i_ctx_free[c]) begin
          retired_r[c] <= 1'b0;
        end else if (deadline_retire && (i_close_token.ctx == 1'(c))) begin
          retired_r[c] <= 1'b1;
        end
      end
    end
  end

  cp_strobe_during_expansion :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_strobe && i_expanding);

  cp_abort_with_deadline :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort_req && ((i_expired & ~expired_r & i_ctx_busy) != '0));

  cp_abort_after_deadline :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort_req && ((retired_r & i_ctx_busy) != '0));

  cp_list_change_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    opened_r && other_has_jobs && (i_glob.list_code != i_ctx_cfg[other_ctx].glob.list_code));

  cp_mu_change_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    opened_r && other_has_jobs && (i_glob.mu != i_ctx_cfg[other_ctx].glob.mu));

  // A deadline loaded after a commit that changed the guard, with the guard of
  // the slot's own snapshot above or below the new one, and in the cycle in
  // which the next slot's snapshot is taken
  logic [GUARD_W-1:0] own_guard;

  assign own_guard = i_ctx_cfg[i_deadline_ctx].glob.deadline_guard;

  cp_deadline_own_guard_above :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_deadline_load && (own_guard > i_glob.deadline_guard));

  cp_deadline_own_guard_below :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_deadline_load && (own_guard < i_glob.deadline_guard));

  cp_deadline_guard_at_snapshot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_deadline_load && opened_r && (opened_ctx_r != i_deadline_ctx) &&
    (own_guard != i_glob.deadline_guard));

  cp_deadline_mu0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    deadline_retire && (deadline_mu_r[i_close_token.ctx] == 2'd0));

  cp_deadline_mu1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    deadline_retire && (deadline_mu_r[i_close_token.ctx] == 2'd1));

  cp_deadline_mu2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    deadline_retire && (deadline_mu_r[i_close_token.ctx] == 2'd2));

  cp_deadline_mu3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    deadline_retire && (deadline_mu_r[i_close_token.ctx] == 2'd3));

  // PBCH jobs: a full list with four of them, and bit 2 of v dropped at L_max 4
  logic [1:0][2:0] pbch_count_r;
  pbch_desc_t [1:0][NUM_PBCH-1:0] pbch_desc_r;
  logic [2:0] pbch_count;
  logic close_take;
  pbch_desc_t close_pdesc;

  always_comb begin
    pbch_count = '0;
    for (int i = 0; i < NUM_PBCH; i++) begin
      pbch_count = pbch_count + 3'(i_pbch_desc[i].valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (opened_r) begin
      pbch_count_r[opened_ctx_r] <= pbch_count;
      pbch_desc_r[opened_ctx_r]  <= i_pbch_desc;
    end
  end

  assign close_take  = i_close_valid && i_close_ready;
  assign close_pdesc = pbch_desc_r[i_close.ctx][i_close.job.desc[1:0]];

  cp_pbch_full_list :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    close_take && (i_close.kind == CLOSE_SUMMARY) && (i_close.jobs == job_idx_t'(MAX_JOBS)) &&
    (pbch_count_r[i_close.ctx] == 3'(NUM_PBCH)));

  cp_pbch_skip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    close_take && (i_close.kind == CLOSE_SUMMARY) && (i_close.skipped != '0) &&
    (pbch_count_r[i_close.ctx] != '0));

  cp_pbch_lmax4_v2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    close_take && (i_close.kind != CLOSE_SUMMARY) && i_close.job.pbch &&
    (i_ctx_cfg[i_close.ctx].pbch.lmax == LMAX_4) && close_pdesc.v[2]);

  cp_pbch_deadline :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    close_take && (i_close.kind == CLOSE_RETIRE) && (i_close.status == ST_DEADLINE) &&
    i_close.job.pbch);

  cp_pbch_aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    close_take && (i_close.kind == CLOSE_RETIRE) && (i_close.status == ST_ABORTED) &&
    i_close.job.pbch);

  cp_two_overruns_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_overrun[0].pending && i_overrun[1].pending);

endmodule

bind cmr_sched cmr_sched_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_slot_strobe  (i_slot_strobe),
    .i_slot_accept  (slot_accept),
    .i_open_ctx     (open_ctx),
    .i_expanding    (expanding),
    .i_abort_req    (i_abort_req),
    .i_expired      (expired),
    .i_ctx_busy     (o_ctx_busy),
    .i_ctx_free     (i_ctx_free),
    .i_overrun      (o_overrun),
    .i_ctx_cfg      (ctx_cfg),
    .i_glob         (i_active.glob),
    .i_pbch_desc    (i_active.pbch_desc),
    .i_job_count    (job_count),
    .i_close_push   (close_push),
    .i_close_token  (close_token),
    .i_close_valid  (o_close_valid),
    .i_close_ready  (i_close_ready),
    .i_close        (o_close),
    .i_deadline_load(u_slots.dl_load_r),
    .i_deadline_ctx (u_slots.dl_ctx_r)
);
