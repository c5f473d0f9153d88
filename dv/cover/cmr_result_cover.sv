// Cover points of the result unit
module cmr_result_cover
  import cmr_pkg::*;
#(
    localparam int unsigned WCOUNT_W = $clog2(REC_MAX_BEATS + 1)
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_close_valid,
    input logic                     i_close_ready,
    input close_t                   i_close,
    input logic      [         1:0] i_ctx_aborted,
    input logic                     i_rec_valid,
    input logic                     i_rec_fire,
    input logic      [WCOUNT_W-1:0] i_rec_count,
    input logic      [   RES_W-1:0] i_rec_beat0,
    input logic      [   RES_W-1:0] i_rec_beat2,
    input logic                     i_core_valid,
    input logic                     i_core_ready,
    input core_res_t                i_core_res,

    // Screen verdicts and the extract stage
    input logic               i_vq_valid,
    input logic         [1:0] i_vq_count,
    input verdict_rel_t       i_vq_head,
    input logic               i_bound,
    input verdict_rel_t       i_bound_verdict,
    input logic               i_ext_done,
    input logic               i_ext_wait,
    input logic               i_ext_found,
    input logic               i_ext_cancelled,
    input logic               i_ext_idle,
    input logic               i_core_open
);

  // Job record entering the FIFO, and its context's abort flag at that edge
  logic enter;
  logic enter_r;
  logic enter_ctx_r;
  logic enter_aborted_r;

  assign enter = i_close_valid && i_close_ready && (i_close.kind != CLOSE_SUMMARY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enter_r <= 1'b0;
      enter_ctx_r <= 1'b0;
      enter_aborted_r <= 1'b0;
    end else begin
      enter_r <= enter;
      enter_ctx_r <= i_close.job.ctx;
      enter_aborted_r <= i_ctx_aborted[i_close.job.ctx];
    end
  end

  // The flag rises one cycle after the ABORT write
  cp_abort_as_record_enters :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    enter_r && !enter_aborted_r && i_ctx_aborted[enter_ctx_r]);

  // A record with payload beats that finds too little room
  cp_fifo_full_record_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid && !i_rec_fire && (i_rec_count > WCOUNT_W'(2)));

  // PBCH records by status, and the v' read from a found block (a_25, a_26)
  logic pbch_enter;
  status_e pbch_status;
  logic [1:0] vprime;

  assign pbch_enter = i_rec_fire && (i_rec_beat0[63:60] == REC_PBCH);
  assign pbch_status = status_e'(i_rec_beat0[59:58]);
  assign vprime = i_rec_beat2[38:37];

  cp_pbch_found :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pbch_enter && (pbch_status == ST_DCI));
  cp_pbch_not_found :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pbch_enter && (pbch_status == ST_NO_DCI));
  cp_pbch_deadline :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_enter && (pbch_status == ST_DEADLINE));
  cp_pbch_aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_enter && (pbch_status == ST_ABORTED));

  cp_pbch_vprime_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_enter && (pbch_status == ST_DCI) && (vprime == 2'd0));
  cp_pbch_vprime_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_enter && (pbch_status == ST_DCI) && (vprime == 2'd1));
  cp_pbch_vprime_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_enter && (pbch_status == ST_DCI) && (vprime == 2'd2));
  cp_pbch_vprime_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_enter && (pbch_status == ST_DCI) && (vprime == 2'd3));

  // Records of jobs whose soft bits were not all written
  logic job_enter;

  assign job_enter = i_rec_fire && (i_rec_beat0[63:60] == REC_JOB);

  cp_incomplete_dci :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    job_enter && (status_e'(i_rec_beat0[59:58]) == ST_DCI) && !i_rec_beat0[57] &&
    i_rec_beat0[56]);
  cp_pbch_incomplete :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_enter && (pbch_status == ST_NO_DCI) && i_rec_beat0[56]);

  // Screened jobs: SCREENED with no core result, with the cancel token, with a
  // whole result that found a DCI, with INCOMPLETE, a passed job's DCI, and a
  // rejected job of an aborted context
  logic screened_enter;
  logic screen_enter;

  assign screened_enter = job_enter && i_rec_beat0[57];
  assign screen_enter   = job_enter && i_close.job.screen && (i_close.kind == CLOSE_DECODE);

  cp_screened_unstarted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    screened_enter && !i_bound_verdict.core_res);
  cp_screened_cancelled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    screened_enter && i_bound_verdict.core_res && i_ext_cancelled);
  cp_screened_over_dci :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    screened_enter && i_bound_verdict.core_res && !i_ext_cancelled && i_ext_found);
  cp_screened_incomplete :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) screened_enter && i_rec_beat0[56]);
  cp_screen_pass_dci :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    screen_enter && !i_bound_verdict.verdict.reject &&
    (status_e'(i_rec_beat0[59:58]) == ST_DCI) && !i_rec_beat0[57]);
  cp_screen_reject_aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    screen_enter && i_bound_verdict.verdict.reject &&
    (status_e'(i_rec_beat0[59:58]) == ST_ABORTED));

  // Verdict order: waiting when the core result is taken, coming after the
  // extract stage is done, waiting behind another job's token, both FIFO
  // entries in use, and a later core result held back behind a job that the
  // core never started
  cp_verdict_before_core_result :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_valid && i_core_ready && i_core_res.job.screen && i_vq_valid);
  cp_verdict_after_core_result :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ext_done && i_ext_wait);
  cp_verdict_before_token :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vq_valid && i_close_valid && ((i_close.kind != CLOSE_DECODE) ||
    (i_close.job.job != i_vq_head.verdict.job)));
  cp_verdict_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_vq_count == 2'd2);
  cp_core_held_for_unstarted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_core_valid && i_ext_idle && !i_core_open);

  // Best live path of each path half in a taken core result
  localparam int unsigned HALF = LMAX / 2;

  logic take;
  logic [LMAX-1:0] live;
  logic [1:0] half_live;
  logic [1:0][PM_W-1:0] half_best;

  assign take = i_core_valid && i_core_ready;
  assign live = i_core_res.occupied & i_core_res.alive;

  always_comb begin
    half_live = '0;
    half_best = '1;
    for (int s = 0; s < LMAX; s++) begin
      if (live[s]) begin
        half_live[s/HALF] = 1'b1;
        if (i_core_res.metric[s] < half_best[s/HALF]) half_best[s/HALF] = i_core_res.metric[s];
      end
    end
  end

  cp_result_winner_upper_half :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    take && half_live[1] && (!half_live[0] || (half_best[1] < half_best[0])));
  cp_result_tie_across_halves :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    take && (half_live == 2'b11) && (half_best[0] == half_best[1]));
  cp_result_all_slots_live :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && (&live));

endmodule

bind cmr_result cmr_result_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_close_valid  (i_close_valid),
    .i_close_ready  (o_close_ready),
    .i_close        (i_close),
    .i_ctx_aborted  (i_ctx_aborted),
    .i_rec_valid    (rec_valid),
    .i_rec_fire     (fire),
    .i_rec_count    (rec_count),
    .i_rec_beat0    (rec_data[0]),
    .i_rec_beat2    (rec_data[2]),
    .i_core_valid   (i_core_valid),
    .i_core_ready   (o_core_ready),
    .i_core_res     (i_core_res),
    .i_vq_valid     (vq_valid),
    .i_vq_count     (vq_count_r),
    .i_vq_head      (vq_head),
    .i_bound        (scr_bound_r),
    .i_bound_verdict(scr_verdict_r),
    .i_ext_done     (ext_done),
    .i_ext_wait     (scr_wait),
    .i_ext_found    (ext_found),
    .i_ext_cancelled(ext_cancelled),
    .i_ext_idle     (ext_core_ready),
    .i_core_open    (core_open)
);
