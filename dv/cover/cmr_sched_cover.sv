// Cover points of the scheduler
module cmr_sched_cover
  import cmr_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_slot_strobe,
    input logic                 i_slot_accept,
    input logic                 i_open_ctx,
    input logic                 i_expanding,
    input logic                 i_abort_req,
    input logic      [1:0]      i_expired,
    input logic      [1:0]      i_ctx_busy,
    input logic      [1:0]      i_ctx_free,
    input overrun_t  [1:0]      i_overrun,
    input slot_cfg_t [1:0]      i_ctx_cfg,
    input glob_cfg_t            i_glob,
    input logic      [1:0][5:0] i_job_count,
    input logic                 i_close_push,
    input close_t               i_close_token,
    input logic                 i_close_valid,
    input logic                 i_close_ready,
    input close_t               i_close,
    input logic                 i_deadline_load,
    input logic                 i_deadline_ctx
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
    .i_job_count    (job_count),
    .i_close_push   (close_push),
    .i_close_token  (close_token),
    .i_close_valid  (o_close_valid),
    .i_close_ready  (i_close_ready),
    .i_close        (o_close),
    .i_deadline_load(u_slots.dl_load_r),
    .i_deadline_ctx (u_slots.dl_ctx_r)
);
