// Cover points of the screen verdict races at the sequencer
module cmr_sched_screen_cover
  import cmr_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic         [1:0] i_ctx_aborted,
    input logic               i_scr_start,
    input job_t               i_scr_job,
    input logic               i_verdict_valid,
    input verdict_rel_t       i_verdict,
    input logic               i_core_start,
    input job_t               i_core_job,
    input logic               i_core_cancel,
    input logic               i_core_res_valid,
    input logic               i_start_lost
);

  // Jobs in the screen and the core, from the sequencer's ports
  logic scr_busy_r;
  logic scr_ctx_r;
  logic core_busy_r;
  logic core_done_r;
  logic core_ctx_r;
  job_idx_t core_job_r;
  logic res_valid_r;
  logic reject;
  logic core_job_hit;

  assign reject = i_verdict_valid && i_verdict.verdict.reject;
  assign core_job_hit = (i_verdict.verdict.ctx == core_ctx_r) &&
                        (i_verdict.verdict.job == core_job_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scr_busy_r  <= 1'b0;
      scr_ctx_r   <= 1'b0;
      core_busy_r <= 1'b0;
      core_done_r <= 1'b0;
      core_ctx_r  <= 1'b0;
      core_job_r  <= '0;
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= i_core_res_valid;
      if (i_verdict_valid) scr_busy_r <= 1'b0;
      if (i_scr_start) begin
        scr_busy_r <= 1'b1;
        scr_ctx_r  <= i_scr_job.ctx;
      end
      if (i_core_res_valid && core_busy_r) begin
        core_busy_r <= 1'b0;
        core_done_r <= 1'b1;
      end
      if (i_core_start) begin
        core_busy_r <= 1'b1;
        core_done_r <= 1'b0;
        core_ctx_r  <= i_core_job.ctx;
        core_job_r  <= i_core_job.job;
      end
    end
  end

  cp_scr_reject_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reject && !i_verdict.core_res);

  cp_scr_reject_in_decode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_core_cancel);

  cp_scr_reject_at_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start_lost);

  cp_scr_pass_at_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid && !i_verdict.verdict.reject && i_core_start &&
    (i_verdict.verdict.ctx == i_core_job.ctx) && (i_verdict.verdict.job == i_core_job.job));

  cp_scr_reject_at_result :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reject && core_busy_r && core_job_hit && i_core_res_valid && !res_valid_r);

  cp_scr_reject_after_result :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reject && core_done_r && core_job_hit);

  cp_scr_pass_after_result :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_verdict_valid && !i_verdict.verdict.reject && core_done_r && core_job_hit);

  cp_scr_abort_in_screen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) scr_busy_r && i_ctx_aborted[scr_ctx_r]);

endmodule

bind cmr_sched cmr_sched_screen_cover u_screen_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ctx_aborted(o_ctx_aborted),
    .i_scr_start(o_scr_start),
    .i_scr_job(o_scr_job),
    .i_verdict_valid(o_verdict_valid),
    .i_verdict(o_verdict),
    .i_core_start(o_core_start),
    .i_core_job(o_core_job),
    .i_core_cancel(o_core_cancel),
    .i_core_res_valid(i_core_res_valid),
    .i_start_lost    (u_seq.head_ready && i_core_ready && u_seq.drop &&
                      (u_seq.verdict_sel == u_seq.head))
);
