// Records entering the result FIFO, with the core result of each decoded job
module cmr_tb_decode_tap
  import cmr_pkg::*;
  import cmr_tb_decode_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_core_valid,
    input logic            i_core_ready,
    input core_res_t       i_core_res,
    input logic            i_verdict_valid,
    input verdict_rel_t    i_verdict,
    input logic            i_close_valid,
    input logic            i_close_ready,
    input close_t          i_close,
    input logic      [1:0] i_ctx_aborted
);

  core_res_t taken[$];
  verdict_rel_t verdicts[$];

  // The verdict of a screened job, taken from the list. Returns 0 when none came.
  function automatic bit take_verdict(input logic ctx, input job_idx_t job,
                                      output verdict_rel_t verdict);
    foreach (verdicts[i]) begin
      if (verdicts[i].verdict.ctx == ctx && verdicts[i].verdict.job == job) begin
        verdict = verdicts[i];
        verdicts.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  initial tap_present = 1;

  // A decode token's record is made from the oldest core result taken, because
  // results come in the order of the decode tokens. A screened job that the
  // core never started (core_res clear in its verdict) has no core result.
  always @(posedge i_clk) begin
    entry_t entry;
    core_res_t result;
    verdict_rel_t verdict;
    bit core_owed;
    if (!i_rst_n) begin
      taken.delete();
      entered.delete();
      verdicts.delete();
    end else begin
      if (i_core_valid && i_core_ready) taken.push_back(i_core_res);
      if (i_verdict_valid) verdicts.push_back(i_verdict);

      if (i_close_valid && i_close_ready) begin
        entry = '0;
        entry.summary = i_close.kind == CLOSE_SUMMARY;
        entry.job = i_close.job.job;
        core_owed = 1'b1;
        if (i_close.kind == CLOSE_RETIRE) void'(take_verdict(i_close.job.ctx, i_close.job.job, verdict));
        if (i_close.kind == CLOSE_DECODE && i_close.job.screen) begin
          if (!take_verdict(i_close.job.ctx, i_close.job.job, verdict)) begin
            $display("TEST FAILED: record of screened job %0d enters the result FIFO before its verdict",
                     i_close.job.job);
            $fatal(1, "TEST FAILED: screened record without verdict");
          end
          core_owed = verdict.core_res;
        end
        if (i_close.kind == CLOSE_DECODE && core_owed) begin
          if (taken.size() == 0) begin
            $display("TEST FAILED: decoded record enters the result FIFO before its core result");
            $fatal(1, "TEST FAILED: record without core result");
          end
          result = taken.pop_front();
          entry.decoded = 1'b1;
          entry.pbch = result.job.pbch;
          entry.v = result.job.v;
          entry.job = result.job.job;
          entry.desc = result.job.desc;
          entry.cce = result.job.cce;
          entry.al = result.job.al;
          entry.size = result.job.size_idx;
          entry.a = result.job.a;
          entry.aborted = result.aborted;
          entry.occupied = result.occupied;
          entry.alive = result.alive;
          for (int p = 0; p < PATHS; p++) begin
            entry.mask[p]   = result.rnti_mask[p];
            entry.metric[p] = result.metric[p];
            entry.info[p]   = result.info[p];
          end
        end
        entered.push_back(entry);
      end
    end
  end

  // ABORT written in the cycle the core's result is taken: the flag of the
  // result's context rises one cycle after the write
  logic take_r;
  logic take_ctx_r;
  logic take_aborted_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
      take_ctx_r <= 1'b0;
      take_aborted_r <= 1'b0;
    end else begin
      take_r <= i_core_valid && i_core_ready;
      take_ctx_r <= i_core_res.job.ctx;
      take_aborted_r <= i_ctx_aborted[i_core_res.job.ctx];
    end
  end

  // With +core_abort_flag, a core result first presented after its context's
  // abort flag was already set must carry aborted, because the core ends the
  // jobs of an aborted context with aborted set. Only the tests that ask for
  // it check this, because the ports cannot see the flag.
  bit check_core_flag = 0;
  logic valid_r;
  logic [1:0] aborted_r;

  initial check_core_flag = $test$plusargs("core_abort_flag");

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= 1'b0;
      aborted_r <= '0;
    end else begin
      valid_r   <= i_core_valid;
      aborted_r <= i_ctx_aborted;
      if (check_core_flag && i_core_valid && !valid_r && aborted_r[i_core_res.job.ctx] &&
          !i_core_res.aborted) begin
        $display(
            "TEST FAILED: core result of job %0d presented without aborted, its context was aborted a cycle earlier",
            i_core_res.job.job);
        $fatal(1, "TEST FAILED: core result not aborted");
      end
    end
  end

  cp_abort_core_finish :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    take_r && !take_aborted_r && i_ctx_aborted[take_ctx_r]);

endmodule

bind cmr_result cmr_tb_decode_tap u_decode_tap (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_core_valid (i_core_valid),
    .i_core_ready (o_core_ready),
    .i_core_res   (i_core_res),
    .i_verdict_valid(i_verdict_valid),
    .i_verdict    (i_verdict),
    .i_close_valid(i_close_valid),
    .i_close_ready(o_close_ready),
    .i_close      (i_close),
    .i_ctx_aborted(i_ctx_aborted)
);
