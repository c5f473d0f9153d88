// Order of a job's screen verdict and its core result, as the result unit sees them
module cmr_tb_verdict_probe
  import cmr_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_verdict_valid,
    input verdict_rel_t i_verdict,
    input logic         i_core_valid,
    input logic         i_core_ready,
    input core_res_t    i_core_res
);

  localparam int JOBS = 1 << $bits(job_idx_t);

  // Per context and job: the core's result came first, or the verdict came
  // first and the core's result or cancel token is still owed
  logic [1:0][JOBS-1:0] core_first_r;
  logic [1:0][JOBS-1:0] verdict_first_r;
  logic held_r;

  logic core_new;
  logic same_job;
  logic core_before;
  logic verdict_before;
  logic v_ctx;
  job_idx_t v_job;
  logic c_ctx;
  job_idx_t c_job;

  assign v_ctx = i_verdict.verdict.ctx;
  assign v_job = i_verdict.verdict.job;
  assign c_ctx = i_core_res.job.ctx;
  assign c_job = i_core_res.job.job;

  // First cycle in which the core presents a result
  assign core_new = i_core_valid && !held_r;
  assign same_job = i_verdict_valid && core_new && (c_ctx == v_ctx) && (c_job == v_job);
  assign core_before = core_first_r[v_ctx][v_job];
  assign verdict_before = verdict_first_r[c_ctx][c_job];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_first_r <= '0;
      verdict_first_r <= '0;
      held_r <= 1'b0;
    end else begin
      held_r <= i_core_valid && !i_core_ready;
      if (core_new && i_core_res.job.screen) begin
        if (verdict_before) verdict_first_r[c_ctx][c_job] <= 1'b0;
        else if (!same_job) core_first_r[c_ctx][c_job] <= 1'b1;
      end
      if (i_verdict_valid) begin
        if (core_before) core_first_r[v_ctx][v_job] <= 1'b0;
        else if (i_verdict.core_res && !same_job) verdict_first_r[v_ctx][v_job] <= 1'b1;
      end
    end
  end

  logic [5:0] race;

  // One assignment for the whole vector: bit assignments from several
  // statements are not all followed by every simulator
  assign race = {
    core_new && i_core_res.job.screen && i_core_res.early_term && !i_core_res.cancelled &&
        !verdict_before && !same_job,
    i_verdict_valid && !i_verdict.verdict.reject && (core_before || same_job),
    i_verdict_valid && i_verdict.verdict.reject && core_before,
    i_verdict.verdict.reject && same_job,
    i_verdict_valid && i_verdict.verdict.reject && i_verdict.core_res && !core_before && !same_job,
    i_verdict_valid && i_verdict.verdict.reject && !i_verdict.core_res
  };

  // The pulses go out one cycle late from flops of their own, so that a
  // reader in another module sees each for one whole cycle
  logic queued_r;
  logic in_decode_r;
  logic at_result_r;
  logic after_result_r;
  logic pass_after_r;
  logic et_before_r;

  always_ff @(posedge i_clk) begin
    queued_r       <= i_rst_n && race[0];
    in_decode_r    <= i_rst_n && race[1];
    at_result_r    <= i_rst_n && race[2];
    after_result_r <= i_rst_n && race[3];
    pass_after_r   <= i_rst_n && race[4];
    et_before_r    <= i_rst_n && race[5];
  end

  assign cmr_tb_probe_pkg::screen_reject_queued = queued_r;
  assign cmr_tb_probe_pkg::screen_reject_in_decode = in_decode_r;
  assign cmr_tb_probe_pkg::screen_reject_at_result = at_result_r;
  assign cmr_tb_probe_pkg::screen_reject_after_result = after_result_r;
  assign cmr_tb_probe_pkg::screen_pass_after_result = pass_after_r;
  assign cmr_tb_probe_pkg::screen_et_before_verdict = et_before_r;

  // Cycles of verdicts and core results, with +screen_timing, to place the
  // race cases
  bit show = 1'b0;
  longint unsigned now = 0;

  initial show = $test$plusargs("screen_timing");

  always @(posedge i_clk) begin
    now <= now + 1;
    if (show && i_rst_n && i_verdict_valid)
      $display("%0d: verdict ctx %0d job %0d reject %0d P %0d M %0d core_res %0d", now, v_ctx,
               v_job, i_verdict.verdict.reject, i_verdict.verdict.p, i_verdict.verdict.m,
               i_verdict.core_res);
    if (show && i_rst_n && core_new)
      $display("%0d: core result ctx %0d job %0d screen %0d cancelled %0d early_term %0d cycles %0d",
               now, c_ctx, c_job, i_core_res.job.screen, i_core_res.cancelled,
               i_core_res.early_term, i_core_res.cycles);
  end

endmodule

bind cmr_result cmr_tb_verdict_probe u_verdict_probe (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_verdict_valid(i_verdict_valid),
    .i_verdict      (i_verdict),
    .i_core_valid   (i_core_valid),
    .i_core_ready   (o_core_ready),
    .i_core_res     (i_core_res)
);
