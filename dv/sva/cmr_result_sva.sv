// Record checks of the result unit, bound into cmr_result
module cmr_result_sva
  import cmr_pkg::*;
#(
    parameter int unsigned FREE_W   = 7,
    parameter int unsigned WCOUNT_W = 3
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_close_valid,
    input logic                                      i_close_ready,
    input close_t                                    i_close,
    input logic                                      i_fire,
    input logic         [     WCOUNT_W-1:0]          i_count,
    input logic         [REC_MAX_BEATS-1:0][RES_W:0] i_beats,
    input logic         [       FREE_W-1:0]          i_free,
    input logic                                      i_ext_take,
    input job_t                                      i_ext_job,
    input logic         [              1:0]          i_ctx_aborted,
    input overrun_t     [              1:0]          i_overrun,
    input logic         [              1:0]          i_ctx_free,
    input logic                                      i_core_valid,
    input logic                                      i_core_ready,
    input core_res_t                                 i_core_res,
    input logic                                      i_vq_valid,
    input verdict_rel_t                              i_vq_head,
    input logic                                      i_bind,
    input logic                                      i_inject,
    input logic                                      i_bound,
    input verdict_rel_t                              i_bound_verdict
);

  logic [RES_W-1:0] beat0;
  logic [RES_W-1:0] beat1;
  logic [RES_W-1:0] beat2;
  logic rec_job;
  logic rec_pbch;
  logic rec_uci;
  logic rec_any_job;
  logic rec_summary;
  logic rec_overrun;
  status_e status;
  uci_status_e uci_status;
  logic take;
  logic head_ctx;
  logic tlast_ok;

  assign beat0 = i_beats[0][RES_W-1:0];
  assign beat1 = i_beats[1][RES_W-1:0];
  assign beat2 = i_beats[2][RES_W-1:0];
  assign rec_job = i_fire && (beat0[63:60] == REC_JOB);
  assign rec_pbch = i_fire && (beat0[63:60] == REC_PBCH);
  assign rec_uci = i_fire && (beat0[63:60] == REC_UCI);
  assign rec_any_job = rec_job || rec_pbch || rec_uci;
  assign rec_summary = i_fire && (beat0[63:60] == REC_SUMMARY) && !beat0[57];
  assign rec_overrun = i_fire && (beat0[63:60] == REC_SUMMARY) && beat0[57];
  assign status = status_e'(beat0[59:58]);
  assign uci_status = uci_status_e'(beat0[59:57]);
  assign take = i_close_valid && i_close_ready;
  assign head_ctx = i_close.ctx;

  always_comb begin
    tlast_ok = 1'b1;
    for (int b = 0; b < REC_MAX_BEATS; b++) begin
      if ((WCOUNT_W'(b) < i_count) && (i_beats[b][RES_W] != (WCOUNT_W'(b + 1) == i_count))) begin
        tlast_ok = 1'b0;
      end
    end
  end

  // Overrun record owed after a summary, and per-slot tallies
  logic owed_r;
  logic owed_ctx_r;
  gen_t owed_gen_r;
  logic [1:0][5:0] dci_r;
  logic [1:0][5:0] deadline_r;
  logic [1:0][5:0] aborted_r;
  logic [1:0][2:0] pbch_r;
  logic [1:0][UCI_CNT_W-1:0] uci_r;
  logic [1:0][5:0] screened_r;
  logic rec_screened;
  logic bind_ctx;
  job_idx_t bind_job;

  // SCREENED sets bit 57 of a job record, the status bits above it stay 0
  assign rec_screened = rec_job && beat0[57];
  assign bind_ctx = i_inject ? i_close.job.ctx : i_ext_job.ctx;
  assign bind_job = i_inject ? i_close.job.job : i_ext_job.job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= 1'b0;
      owed_ctx_r <= 1'b0;
      owed_gen_r <= '0;
      dci_r <= '0;
      deadline_r <= '0;
      aborted_r <= '0;
      pbch_r <= '0;
      uci_r <= '0;
      screened_r <= '0;
    end else begin
      if (rec_summary) begin
        owed_r <= i_overrun[head_ctx].pending;
        owed_ctx_r <= head_ctx;
        owed_gen_r <= i_close.generation;
        dci_r[head_ctx] <= '0;
        deadline_r[head_ctx] <= '0;
        aborted_r[head_ctx] <= '0;
        pbch_r[head_ctx] <= '0;
        uci_r[head_ctx] <= '0;
        screened_r[head_ctx] <= '0;
      end
      if (rec_screened) screened_r[head_ctx] <= screened_r[head_ctx] + 6'd1;
      if (rec_overrun) owed_r <= 1'b0;
      if (rec_job && (status == ST_DCI) && !beat0[57]) dci_r[head_ctx] <= dci_r[head_ctx] + 6'd1;
      if (rec_pbch && (status == ST_DCI)) pbch_r[head_ctx] <= pbch_r[head_ctx] + 3'd1;
      if (rec_job || rec_pbch) begin
        if (status == ST_DEADLINE) deadline_r[head_ctx] <= deadline_r[head_ctx] + 6'd1;
        if (status == ST_ABORTED) aborted_r[head_ctx] <= aborted_r[head_ctx] + 6'd1;
      end
      if (rec_uci) begin
        if (uci_status == UCI_FOUND) uci_r[head_ctx] <= uci_r[head_ctx] + 1'b1;
        if (uci_status == UCI_DEADLINE) deadline_r[head_ctx] <= deadline_r[head_ctx] + 6'd1;
        if (uci_status == UCI_ABORTED) aborted_r[head_ctx] <= aborted_r[head_ctx] + 6'd1;
      end
    end
  end

  r_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire |-> (i_count >= WCOUNT_W'(2)) && (i_count <= WCOUNT_W'(REC_MAX_BEATS)) &&
               (FREE_W'(i_count) <= i_free) && tlast_ok)
  else $error("record entered the FIFO in part");

  r_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire |-> rec_any_job || rec_summary || rec_overrun)
  else $error("record of unknown type");

  r_token_per_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rec_any_job || rec_summary) |-> take)
  else $error("record without its close token");

  r_record_per_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> rec_any_job || rec_summary)
  else $error("close token taken without its record");

  r_overrun_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire |-> (rec_overrun == owed_r))
  else $error("overrun summary not right after its slot summary");

  r_job_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_any_job |-> (i_close.kind != CLOSE_SUMMARY) && (beat0[23:18] == i_close.job.job))
  else $error("job record out of token order");

  r_record_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_any_job |-> (rec_pbch == i_close.job.pbch) && (rec_uci == i_close.job.uci))
  else $error("PBCH or UCI job without its own record, or the reverse");

  // Three beats, beat 2 zero for DEADLINE and ABORTED and PAYLOAD zero unless FOUND
  r_pbch_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_pbch |-> (i_count == WCOUNT_W'(PBCH_REC_BEATS)) &&
                 (beat0[13:12] == i_close.job.desc[1:0]) && (beat0[2:0] == i_close.job.v) &&
                 (beat1[63:56] == pay_len_t'(PBCH_A)) &&
                 ((status == ST_DCI) || (beat2[63:32] == '0)) &&
                 (((status != ST_DEADLINE) && (status != ST_ABORTED)) || (beat2 == '0)) &&
                 ((status == ST_DCI) || (beat1[35:16] == '0)))
  else $error("PBCH record fields");

  // Two beats unless FOUND, then ceil(A/64) payload beats. METRIC only when
  // FOUND, INCOMPLETE only with NOT_FOUND, CYCLES only when decoded.
  r_uci_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_uci |-> (beat0[16:12] == i_close.job.desc[4:0]) && (beat1[63:53] == i_close.job.uci_a) &&
                (i_count == ((uci_status == UCI_FOUND) ?
                 WCOUNT_W'(2) + WCOUNT_W'(pay_beats_of(
      i_close.job.a
  )) : WCOUNT_W'(2))) && ((uci_status == UCI_FOUND) || (beat1[31:16] == '0)) &&
      ((uci_status == UCI_NOT_FOUND) || !beat0[56]) &&
      ((uci_status == UCI_FOUND) || (uci_status == UCI_NOT_FOUND) || (beat1[15:0] == '0)) &&
      (beat1[52:32] == '0) && (beat0[17] == 1'b0) && (uci_status <= UCI_RANGE))
  else $error("UCI record fields");

  r_uci_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_uci && (i_close.kind == CLOSE_RANGE) |->
      (uci_status == (i_ctx_aborted[i_close.job.ctx] ? UCI_ABORTED : UCI_RANGE)))
  else $error("RANGE token without its RANGE or ABORTED record");

  r_decode_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ext_take |-> take && (i_ext_job.ctx == i_close.job.ctx) && (i_ext_job.job == i_close.job.job))
  else $error("core result of another job");

  r_abort_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rec_job || rec_pbch) && i_ctx_aborted[i_close.job.ctx] |-> status == ST_ABORTED)
  else $error("record of an aborted context posted with a result");

  r_uci_abort_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_uci && i_ctx_aborted[i_close.job.ctx] |-> uci_status == UCI_ABORTED)
  else $error("record of an aborted context posted with a result");

  r_summary_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_summary |-> (i_close.kind == CLOSE_SUMMARY) && (beat0[55:40] == i_close.slot_seq) &&
                    (beat0[39:24] == i_close.generation) && (beat0[23:18] == i_close.jobs) &&
                    (beat0[17:12] == dci_r[head_ctx]) && (beat0[11:6] == deadline_r[head_ctx]) &&
                    (beat0[5:0] == aborted_r[head_ctx]) && (beat1[34:32] == pbch_r[head_ctx]) &&
                    (beat1[5:0] == uci_r[head_ctx]) && (beat1[11:6] == screened_r[head_ctx]))
  else $error("summary does not match its slot's records");

  // Screen verdicts. The verdict taken from the head of the FIFO is that of the
  // job it is bound to, and a screened decode token's record carries it.
  r_verdict_head_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bind |-> i_vq_valid && (i_vq_head.verdict.ctx == bind_ctx) &&
               (i_vq_head.verdict.job == bind_job))
  else $error("verdict of another job at the head");

  r_verdict_of_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_job && (i_close.kind == CLOSE_DECODE) && i_close.job.screen |->
      i_bound && (i_bound_verdict.verdict.ctx == i_close.job.ctx) &&
      (i_bound_verdict.verdict.job == i_close.job.job))
  else $error("screened job posted without its verdict");

  r_verdict_unscreened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && (i_close.kind == CLOSE_DECODE) && !i_close.job.screen |-> !i_bound)
  else $error("verdict bound to a job without the screen");

  // A SCREENED record: a rejected screened job, not aborted, two beats, RIDX
  // 15, M and P of its verdict, CYCLES 0
  r_screened_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_screened |-> (beat0[59:58] == ST_NO_DCI) && (i_count == WCOUNT_W'(2)) &&
                     (i_close.kind == CLOSE_DECODE) && i_close.job.screen &&
                     i_bound_verdict.verdict.reject && !i_ctx_aborted[i_close.job.ctx] &&
                     (beat1[55:52] == 4'hF) && (beat1[51:36] == i_bound_verdict.verdict.m) &&
                     (beat1[35:16] == 20'(i_bound_verdict.verdict.p)) && (beat1[15:0] == '0))
  else $error("SCREENED record fields");

  r_reject_screened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_job && (i_close.kind == CLOSE_DECODE) && i_close.job.screen &&
    i_bound_verdict.verdict.reject |-> rec_screened || (status == ST_ABORTED))
  else $error("rejected job posted with a decoding result");

  r_pass_not_screened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_job && !(i_close.job.screen && i_bound_verdict.verdict.reject) |-> !beat0[57])
  else $error("SCREENED record of a job that was not rejected");

  // No core result is taken for a job that the core never started
  r_no_core_for_unstarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_valid && i_core_ready |->
      !(i_vq_valid && !i_vq_head.core_res && (i_vq_head.verdict.ctx == i_core_res.job.ctx) &&
        (i_vq_head.verdict.job == i_core_res.job.job)) &&
      !(i_bound && !i_bound_verdict.core_res))
  else $error("core result taken for a job that the core never started");

  r_inject_not_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inject |-> !i_core_ready && !i_vq_head.core_res)
  else $error("token-only job with a core result");

  r_overrun_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_overrun |-> i_overrun[owed_ctx_r].pending &&
                    (beat0[55:40] == i_overrun[owed_ctx_r].first_seq) &&
                    (beat0[39:24] == owed_gen_r))
  else $error("overrun summary does not match its entry");

  r_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_free == ((rec_summary && !i_overrun[head_ctx].pending) ? (2'b01 << head_ctx) :
                   rec_overrun ? (2'b01 << owed_ctx_r) : 2'b00))
  else $error("context released before or after its last record");

endmodule

bind cmr_result cmr_result_sva #(
    .FREE_W  (FREE_W),
    .WCOUNT_W(WCOUNT_W)
) u_result_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_close_valid  (i_close_valid),
    .i_close_ready  (o_close_ready),
    .i_close        (i_close),
    .i_fire         (fire),
    .i_count        (rec_count),
    .i_beats        (rec_beats),
    .i_free         (fifo_free),
    .i_ext_take     (ext_take),
    .i_ext_job      (ext_job),
    .i_ctx_aborted  (i_ctx_aborted),
    .i_overrun      (i_overrun),
    .i_ctx_free     (o_ctx_free),
    .i_core_valid   (i_core_valid),
    .i_core_ready   (o_core_ready),
    .i_core_res     (i_core_res),
    .i_vq_valid     (vq_valid),
    .i_vq_head      (vq_head),
    .i_bind         (scr_bind),
    .i_inject       (inject),
    .i_bound        (scr_bound_r),
    .i_bound_verdict(scr_verdict_r)
);
