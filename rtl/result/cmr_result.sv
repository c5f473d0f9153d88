// Result unit: turns close tokens, in their order, into records on the result
// stream. A decode token waits for its job's core result, which the extract
// stage reduces to a status, metric and payload. Every record is built whole
// and enters the FIFO in one cycle once there is room for all its beats, and
// the abort flag of its context is checked in that cycle. After a summary we
// post the context's overrun entry, if any, and then release the context. A
// PBCH job yields a three-beat PBCH record in place of its job record, and in
// the base-station build a UCI job yields a UCI record. A decoded job whose
// soft bits were not all written carries INCOMPLETE. A screened job also waits
// for its verdict, and a reject yields a SCREENED record; a job that the core
// never started goes through the extract stage on its token alone.
module cmr_result
  import cmr_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = RES_FIFO_DEPTH,
    parameter logic UCI_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Close tokens
    input  logic       i_close_valid,
    output logic       o_close_ready,
    input  close_t     i_close,
    input  close_dec_t i_close_dec,

    // Core result and code tables
    input  logic                            i_core_valid,
    output logic                            o_core_ready,
    input  core_res_t                       i_core_res,
    input  logic      [1:0][K_MAX-1:0][7:0] i_pi,
    input  pbch_buf_t [1:0]                 i_pbch,
    output logic                            o_cc_release,

    // Contexts
    input  logic      [1:0] i_ctx_aborted,
    input  slot_cfg_t [1:0] i_ctx_cfg,
    input  overrun_t  [1:0] i_overrun,
    output logic      [1:0] o_ctx_free,

    // Written length of each soft-bit bank in beats
    input logic [1:0][BEAT_PTR_W-1:0] i_sb_written,

    // Screen verdicts in job order. A build without the screen leaves them open.
    input logic         i_verdict_valid = 1'b0,
    input verdict_rel_t i_verdict = '0,

    // Result stream
    output logic             o_res_tvalid,
    input  logic             i_res_tready,
    output logic [RES_W-1:0] o_res_tdata,
    output logic             o_res_tlast,

    output event_t o_events
);

  localparam int unsigned PAY_BEATS = REC_MAX_BEATS - 2;
  localparam int unsigned BEAT_W = RES_W + 1;
  localparam int unsigned WCOUNT_W = $clog2(REC_MAX_BEATS + 1);
  localparam int unsigned FREE_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SUM_CNT_W = 6;
  localparam int unsigned PBCH_CNT_W = 3;
  localparam logic [3:0] NO_RNTI_INDEX = 4'hF;
  localparam int unsigned VQ_DEPTH = 2;
  localparam int unsigned VQ_FREE_W = $clog2(VQ_DEPTH + 1);

  // Bit 57 extends the job record's status field above bits 59:58, so SCREENED
  // (4) sets bit 57 alone and every other status keeps its bits
  localparam logic [2:0] STATUS_SCREENED = 3'd4;

  // Extract stage
  logic ext_core_valid;
  logic ext_core_ready;
  logic ext_cancelled;
  logic ext_ready;
  logic ext_done;
  logic ext_take;
  job_t ext_job;
  logic ext_aborted;
  logic ext_found;
  logic ext_incomplete;
  logic [3:0] ext_rnti_index;
  rnti_t ext_rnti;
  logic [METRIC_OUT_W-1:0] ext_metric;
  logic [CYC_W-1:0] ext_cycles;
  logic [PAY_BEATS-1:0][RES_W-1:0] ext_payload;
  logic [PBCH_A-1:0] ext_pbch_mask;

  // Record under construction
  logic is_decode;
  logic is_retire;
  logic is_summary;
  logic is_pbch;
  logic is_range;
  logic is_closed;
  logic is_uci;
  logic range_live;
  logic dec_uci;
  uci_status_e uci_status;
  logic [RES_W-1:0] uci_beat0;
  logic [RES_W-1:0] uci_beat1;
  logic [1:0][UCI_CNT_W-1:0] uci_count;
  job_t job;
  logic job_ctx;
  logic sum_ctx;
  status_e status;
  logic incomplete;
  logic [1:0] pay_beats;
  logic [3:0] rnti_index;
  rnti_t rnti;
  logic [METRIC_OUT_W-1:0] metric;
  logic [CYC_W-1:0] cycles;
  logic [RES_W-1:0] job_beat0;
  logic [RES_W-1:0] job_beat1;
  logic [RES_W-1:0] pbch_beat0;
  logic [RES_W-1:0] pbch_beat1;
  logic [RES_W-1:0] pbch_beat2;
  logic [PBCH_A-1:0] pbch_payload;
  logic [PBCH_A-1:0] pbch_mask;
  logic [RES_W-1:0] sum_beat0;
  logic [RES_W-1:0] sum_beat1;
  logic [RES_W-1:0] ovr_beat0;
  logic [RES_W-1:0] ovr_beat1;
  logic [REC_MAX_BEATS-1:0][RES_W-1:0] rec_data;
  logic [WCOUNT_W-1:0] rec_count;
  logic [REC_MAX_BEATS-1:0][BEAT_W-1:0] rec_beats;
  logic rec_valid;
  logic [REC_MAX_BEATS:0] room;
  logic ext_dci;
  logic [WCOUNT_W-1:0] ext_count;
  logic retire_dci;
  logic [WCOUNT_W-1:0] retire_count;
  logic fire;
  logic job_fire;
  logic sum_fire;
  logic ovr_fire;

  // Screen verdicts: the FIFO, and the verdict of the extract stage's job
  verdict_rel_t [VQ_DEPTH-1:0] vq_mem_r;
  logic vq_wr_ptr_r;
  logic vq_rd_ptr_r;
  logic [VQ_FREE_W-1:0] vq_count_r;
  logic [VQ_FREE_W-1:0] vq_free;
  logic vq_valid;
  verdict_rel_t vq_head;
  logic vq_head_match;
  logic scr_bind;
  logic scr_bound_r;
  verdict_rel_t scr_verdict_r;
  logic scr_wait;
  logic scr_reject;
  logic screened;
  logic inject;
  logic core_job_match;
  logic core_open;

  // Per-slot counts and the pending overrun summary
  logic [1:0][SUM_CNT_W-1:0] dci_count_r;
  logic [1:0][SUM_CNT_W-1:0] deadline_count_r;
  logic [1:0][SUM_CNT_W-1:0] abort_count_r;
  logic [1:0][PBCH_CNT_W-1:0] pbch_count_r;
  logic [1:0][SUM_CNT_W-1:0] screened_count_r;
  logic ovr_pend_r;
  logic ovr_ctx_r;
  gen_t ovr_gen_r;

  // FIFO
  logic [FREE_W-1:0] fifo_free;
  logic fifo_rd_valid;
  logic [BEAT_W-1:0] fifo_rd_data;

  event_t events_r;

  cmr_result_extract #(
      .UCI_EN(UCI_EN)
  ) u_extract (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_core_valid(ext_core_valid),
      .o_core_ready(ext_core_ready),
      .i_core_res  (i_core_res),
      .i_token     (inject),
      .i_token_job (i_close.job),
      .i_pi        (i_pi),
      .i_pbch      (i_pbch),
      .i_ctx_cfg   (i_ctx_cfg),
      .i_written   (i_sb_written),
      .o_cc_release(o_cc_release),
      .o_done      (ext_done),
      .i_take      (ext_take),
      .o_job       (ext_job),
      .o_aborted   (ext_aborted),
      .o_cancelled (ext_cancelled),
      .o_found     (ext_found),
      .o_incomplete(ext_incomplete),
      .o_rnti_index(ext_rnti_index),
      .o_rnti      (ext_rnti),
      .o_metric    (ext_metric),
      .o_cycles    (ext_cycles),
      .o_payload   (ext_payload),
      .o_pbch_mask (ext_pbch_mask)
  );

  // Verdicts wait in a FIFO of two until the extract stage holds their job. A
  // verdict belongs to a job that holds a channel buffer and a table set, and
  // the extract stage's own job is the third, so two entries are enough.
  always_ff @(posedge i_clk) begin
    if (i_verdict_valid) vq_mem_r[vq_wr_ptr_r] <= i_verdict;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vq_wr_ptr_r <= 1'b0;
      vq_rd_ptr_r <= 1'b0;
      vq_count_r  <= '0;
    end else begin
      if (i_verdict_valid) vq_wr_ptr_r <= !vq_wr_ptr_r;
      if (scr_bind) vq_rd_ptr_r <= !vq_rd_ptr_r;
      vq_count_r <= vq_count_r + VQ_FREE_W'(i_verdict_valid) - VQ_FREE_W'(scr_bind);
    end
  end

  assign vq_valid = vq_count_r != '0;
  assign vq_free = VQ_FREE_W'(VQ_DEPTH) - vq_count_r;
  assign vq_head = vq_mem_r[vq_rd_ptr_r];
  assign vq_head_match = (i_close.job.ctx == vq_head.verdict.ctx) &&
      (i_close.job.job == vq_head.verdict.job);

  // A job that the core never started enters the extract stage from its token,
  // as an empty result, once its token and its verdict are both at the head
  assign inject = i_close_valid && is_decode && i_close.job.screen && vq_valid &&
      !vq_head.core_res && vq_head_match && ext_core_ready;

  // While the oldest verdict is of such a job, the extract stage takes only the
  // core result of the head token's job, so that the result of a later job
  // cannot overtake it
  assign core_job_match = i_close_valid && is_decode &&
      (i_core_res.job.ctx == i_close.job.ctx) && (i_core_res.job.job == i_close.job.job);
  assign core_open = !(vq_valid && !vq_head.core_res) || core_job_match;

  assign ext_core_valid = inject || (i_core_valid && core_open);
  assign o_core_ready = ext_core_ready && !inject && core_open;

  // The verdict at the head is bound to the extract stage's job once it holds
  // one with the screen flag, and kept until its record has entered the FIFO
  assign scr_bind = vq_valid && !scr_bound_r && (inject || (!ext_core_ready && ext_job.screen));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) scr_bound_r <= 1'b0;
    else if (ext_take) scr_bound_r <= 1'b0;
    else if (scr_bind) scr_bound_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (scr_bind) scr_verdict_r <= vq_head;
  end

  assign scr_wait = ext_job.screen && !scr_bound_r;
  assign scr_reject = ext_job.screen && scr_verdict_r.verdict.reject;
  assign ext_ready = ext_done && !scr_wait;

  // Head token. A RANGE token carries its whole record, like a retired job.
  assign is_decode = i_close_dec.decode;
  assign is_retire = i_close_dec.retire;
  assign is_closed = is_retire || is_range;
  assign is_summary = !is_decode && !is_closed;
  assign job = is_decode ? ext_job : i_close.job;
  assign is_pbch = job.pbch;
  assign job_ctx = job.ctx;
  assign sum_ctx = i_close.ctx;

  // Job record status, with the abort flag as it stood before this edge. A
  // RANGE record is held at NO_DCI here, which no summary count takes.
  always_comb begin
    if (i_ctx_aborted[job_ctx] || (is_decode && ext_aborted)) status = ST_ABORTED;
    else if (is_decode) status = (ext_found && !scr_reject) ? ST_DCI : ST_NO_DCI;
    else if (is_range) status = ST_NO_DCI;
    else status = i_close.status;
  end

  // A rejected job that the abort check lets through is SCREENED, built as a
  // NO_DCI record with the screen's M and P
  assign screened   = is_decode && scr_reject && (status != ST_ABORTED);

  // INCOMPLETE only on a decoded job that is not aborted. The extract stage has
  // already dropped it for an aborted core result, and the context's flag is
  // read through the extract's own job, off the token's kind.
  assign incomplete = is_decode && ext_incomplete && !i_ctx_aborted[ext_job.ctx];

  always_comb begin
    rnti_index = NO_RNTI_INDEX;
    rnti = '0;
    metric = '0;
    cycles = '0;
    pay_beats = '0;
    if ((status == ST_DCI) && !is_pbch) begin
      rnti_index = ext_rnti_index;
      rnti = ext_rnti;
      pay_beats = pay_beats_of(job.a);
    end
    if (status == ST_DCI) metric = ext_metric;
    if (((status == ST_DCI) || (status == ST_NO_DCI)) && !is_range && !screened) begin
      cycles = ext_cycles;
    end
    if (screened) begin
      rnti   = scr_verdict_r.verdict.m;
      metric = METRIC_OUT_W'(scr_verdict_r.verdict.p);
    end
  end

  // Job record
  always_comb begin
    job_beat0 = '0;
    job_beat0[63:60] = REC_JOB;
    {job_beat0[57], job_beat0[59:58]} = screened ? STATUS_SCREENED : {1'b0, status};
    job_beat0[56] = incomplete;
    job_beat0[55:40] = i_ctx_cfg[job_ctx].slot_seq;
    job_beat0[39:24] = i_ctx_cfg[job_ctx].generation;
    job_beat0[23:18] = job.job;
    job_beat0[17:12] = job.desc;
    job_beat0[11:5] = job.cce;
    job_beat0[4:2] = job.al;
    job_beat0[1:0] = job.size_idx;

    job_beat1 = '0;
    job_beat1[63:56] = job.a;
    job_beat1[55:52] = rnti_index;
    job_beat1[51:36] = rnti;
    job_beat1[35:16] = metric;
    job_beat1[15:0] = cycles;
  end

  // PBCH record, payload and mask with a_i at bit 31 - i
  always_comb begin
    for (int i = 0; i < PBCH_A; i++) begin
      pbch_payload[PBCH_A-1-i] = (status == ST_DCI) && ext_payload[0][RES_W-1-i];
      pbch_mask[PBCH_A-1-i] = ((status == ST_DCI) || (status == ST_NO_DCI)) && ext_pbch_mask[i];
    end

    pbch_beat0 = '0;
    pbch_beat0[63:60] = REC_PBCH;
    pbch_beat0[59:58] = status;
    pbch_beat0[56] = incomplete;
    pbch_beat0[55:40] = i_ctx_cfg[job_ctx].slot_seq;
    pbch_beat0[39:24] = i_ctx_cfg[job_ctx].generation;
    pbch_beat0[23:18] = job.job;
    pbch_beat0[13:12] = job.desc[1:0];
    pbch_beat0[11:5] = job.cce;
    pbch_beat0[2:0] = job.v;

    pbch_beat1 = '0;
    pbch_beat1[63:56] = job.a;
    pbch_beat1[53:52] = i_ctx_cfg[job_ctx].pbch.lmax;
    pbch_beat1[35:16] = metric;
    pbch_beat1[15:0] = cycles;

    pbch_beat2 = {pbch_payload, pbch_mask};
  end

  // UCI record
  if (UCI_EN) begin : g_uci_record
    logic [1:0][UCI_CNT_W-1:0] uci_count_r;

    assign is_range = i_close_dec.out_of_range;
    assign dec_uci = i_close_dec.uci;
    assign is_uci = job.uci;
    assign range_live = is_range && !i_ctx_aborted[job_ctx];
    assign uci_status = range_live ? UCI_RANGE : uci_status_e'({1'b0, status});
    assign uci_count = uci_count_r;

    always_comb begin
      uci_beat0 = '0;
      uci_beat0[63:60] = REC_UCI;
      uci_beat0[59:57] = uci_status;
      uci_beat0[56] = incomplete;
      uci_beat0[55:40] = i_ctx_cfg[job_ctx].slot_seq;
      uci_beat0[39:24] = i_ctx_cfg[job_ctx].generation;
      uci_beat0[23:18] = job.job;
      uci_beat0[16:12] = job.desc[4:0];

      uci_beat1 = '0;
      uci_beat1[63:53] = job.uci_a;
      uci_beat1[31:16] = metric[METRIC_ABS_W-1:0];
      uci_beat1[15:0] = cycles;
    end

    // FOUND records per context, cleared by the slot's summary
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        uci_count_r <= '0;
      end else begin
        if (job_fire && is_uci && (status == ST_DCI)) begin
          uci_count_r[job_ctx] <= uci_count_r[job_ctx] + 1'b1;
        end
        if (sum_fire) uci_count_r[sum_ctx] <= '0;
      end
    end
  end else begin : g_no_uci_record
    assign is_range = 1'b0;
    assign dec_uci = 1'b0;
    assign is_uci = 1'b0;
    assign range_live = 1'b0;
    assign uci_status = UCI_FOUND;
    assign uci_count = '0;
    assign uci_beat0 = '0;
    assign uci_beat1 = '0;
  end

  // Slot summary
  always_comb begin
    sum_beat0 = '0;
    sum_beat0[63:60] = REC_SUMMARY;
    sum_beat0[58] = i_ctx_aborted[sum_ctx];
    sum_beat0[56] = i_close.short_slot;
    sum_beat0[55:40] = i_close.slot_seq;
    sum_beat0[39:24] = i_close.generation;
    sum_beat0[23:18] = i_close.jobs;
    sum_beat0[17:12] = dci_count_r[sum_ctx];
    sum_beat0[11:6] = deadline_count_r[sum_ctx];
    sum_beat0[5:0] = abort_count_r[sum_ctx];

    sum_beat1 = '0;
    sum_beat1[63:48] = i_close.beats;
    sum_beat1[47:38] = i_close.skipped;
    sum_beat1[34:32] = pbch_count_r[sum_ctx];
    sum_beat1[11:6] = screened_count_r[sum_ctx];
    sum_beat1[5:0] = uci_count[sum_ctx];
  end

  // Overrun summary, read from the entry in its own cycle. The scheduler keeps
  // adding discarded beats to the entry until the context is released.
  always_comb begin
    ovr_beat0 = '0;
    ovr_beat0[63:60] = REC_SUMMARY;
    ovr_beat0[57] = 1'b1;
    ovr_beat0[55:40] = i_overrun[ovr_ctx_r].first_seq;
    ovr_beat0[39:24] = ovr_gen_r;

    ovr_beat1 = '0;
    ovr_beat1[63:48] = i_overrun[ovr_ctx_r].beats;
    ovr_beat1[31:16] = i_overrun[ovr_ctx_r].count;
  end

  // Record selection and its beats
  always_comb begin
    rec_data = '0;
    if (ovr_pend_r) begin
      rec_valid   = 1'b1;
      rec_data[0] = ovr_beat0;
      rec_data[1] = ovr_beat1;
    end else if (is_summary) begin
      rec_valid   = i_close_valid;
      rec_data[0] = sum_beat0;
      rec_data[1] = sum_beat1;
    end else if (is_pbch) begin
      rec_valid   = i_close_valid && (is_retire || ext_ready);
      rec_data[0] = pbch_beat0;
      rec_data[1] = pbch_beat1;
      rec_data[2] = pbch_beat2;
    end else if (is_uci) begin
      rec_valid   = i_close_valid && (is_closed || ext_ready);
      rec_data[0] = uci_beat0;
      rec_data[1] = uci_beat1;
      for (int b = 0; b < PAY_BEATS; b++) rec_data[2+b] = ext_payload[b];
    end else begin
      rec_valid   = i_close_valid && (is_retire || ext_ready);
      rec_data[0] = job_beat0;
      rec_data[1] = job_beat1;
      for (int b = 0; b < PAY_BEATS; b++) rec_data[2+b] = ext_payload[b];
    end
    for (int b = 0; b < REC_MAX_BEATS; b++) begin
      rec_beats[b] = {(WCOUNT_W'(b + 1) == rec_count), rec_data[b]};
    end
  end

  // Record length and FIFO room, from registers only. The status and length of
  // the head record are worked out here a second time, separately for a decoded
  // and for a retired job, so that neither waits for the token's kind.
  always_comb begin
    for (int n = 0; n <= REC_MAX_BEATS; n++) begin
      room[n] = (fifo_free >= FREE_W'(n));
    end

    ext_dci   = ext_found && !ext_aborted && !i_ctx_aborted[ext_job.ctx] && !scr_reject;
    ext_count = WCOUNT_W'(2);
    if (ext_job.pbch) ext_count = WCOUNT_W'(PBCH_REC_BEATS);
    else if (ext_dci) ext_count = WCOUNT_W'(2) + WCOUNT_W'(pay_beats_of(ext_job.a));

    retire_dci   = i_close_dec.dci && !i_ctx_aborted[i_close_dec.job_ctx] && !dec_uci;
    retire_count = WCOUNT_W'(2);
    if (i_close_dec.pbch) retire_count = WCOUNT_W'(PBCH_REC_BEATS);
    else if (retire_dci) retire_count = WCOUNT_W'(2) + WCOUNT_W'(i_close_dec.pay_beats);

    if (ovr_pend_r || is_summary) rec_count = WCOUNT_W'(2);
    else if (is_closed) rec_count = retire_count;
    else rec_count = ext_count;

    if (ovr_pend_r) fire = room[2];
    else if (!i_close_valid) fire = 1'b0;
    else if (is_summary) fire = room[2];
    else if (is_closed) fire = room[retire_count];
    else fire = ext_ready && room[ext_count];
  end

  assign ovr_fire = fire && ovr_pend_r;
  assign sum_fire = fire && !ovr_pend_r && is_summary;
  assign job_fire = fire && !ovr_pend_r && !is_summary;
  assign ext_take = job_fire && is_decode;
  assign o_close_ready = fire && !ovr_pend_r;

  // Context release after its last record
  always_comb begin
    o_ctx_free = '0;
    if (ovr_fire) o_ctx_free[ovr_ctx_r] = 1'b1;
    if (sum_fire && !i_overrun[sum_ctx].pending) o_ctx_free[sum_ctx] = 1'b1;
  end

  // Counts and overrun state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dci_count_r <= '0;
      deadline_count_r <= '0;
      abort_count_r <= '0;
      pbch_count_r <= '0;
      screened_count_r <= '0;
      ovr_pend_r <= 1'b0;
      ovr_ctx_r <= 1'b0;
      ovr_gen_r <= '0;
      events_r <= '0;
    end else begin
      if (job_fire) begin
        if ((status == ST_DCI) && !is_pbch && !is_uci) begin
          dci_count_r[job_ctx] <= dci_count_r[job_ctx] + 1'b1;
        end
        if ((status == ST_DCI) && is_pbch) pbch_count_r[job_ctx] <= pbch_count_r[job_ctx] + 1'b1;
        if (status == ST_DEADLINE) deadline_count_r[job_ctx] <= deadline_count_r[job_ctx] + 1'b1;
        if (status == ST_ABORTED) abort_count_r[job_ctx] <= abort_count_r[job_ctx] + 1'b1;
        if (screened) screened_count_r[job_ctx] <= screened_count_r[job_ctx] + 1'b1;
      end
      if (sum_fire) begin
        dci_count_r[sum_ctx] <= '0;
        deadline_count_r[sum_ctx] <= '0;
        abort_count_r[sum_ctx] <= '0;
        pbch_count_r[sum_ctx] <= '0;
        screened_count_r[sum_ctx] <= '0;
        ovr_pend_r <= i_overrun[sum_ctx].pending;
        ovr_ctx_r <= sum_ctx;
        ovr_gen_r <= i_close.generation;
      end
      if (ovr_fire) ovr_pend_r <= 1'b0;
      events_r <= '0;
      events_r.summary <= sum_fire || ovr_fire;
      events_r.record <= job_fire;
      events_r.dci <= job_fire && (status == ST_DCI) && !is_pbch && !is_uci;
      events_r.pbch <= job_fire && (status == ST_DCI) && is_pbch;
      events_r.uci <= job_fire && (status == ST_DCI) && is_uci;
    end
  end

  assign o_events = events_r;

  cmr_fifo #(
      .WIDTH    (BEAT_W),
      .DEPTH    (FIFO_DEPTH),
      .WRITE_MAX(REC_MAX_BEATS)
  ) u_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(fire),
      .i_wr_count(rec_count),
      .i_wr_data (rec_beats),
      .o_free    (fifo_free),
      .o_rd_valid(fifo_rd_valid),
      .i_rd_ready(i_res_tready),
      .o_rd_data (fifo_rd_data)
  );

  // Quiet from the first cycle of a reset, when the FIFO flags still hold old state.
  // TLAST is held low while no beat is valid, because the FIFO words have no reset
  // and the flag must be known once reset ends.
  assign o_res_tvalid = fifo_rd_valid && i_rst_n;
  assign o_res_tdata  = fifo_rd_data[RES_W-1:0];
  assign o_res_tlast  = fifo_rd_valid && fifo_rd_data[RES_W];

  // Token fields that the job record takes from elsewhere
  logic unused_close;
  assign unused_close = ^{job.css, job.k, job.e, job.n_log, job.cinit, job.rnti_mask,
                          job.list_code, job.et_en, job.buf_sel, job.screen, i_overrun[0].pending,
                          i_overrun[1].pending, i_ctx_cfg[0].glob, i_ctx_cfg[1].glob,
                          i_ctx_cfg[0].pbch.n_id, i_ctx_cfg[1].pbch.n_id,
                          i_ctx_cfg[0].pbch.known_mask, i_ctx_cfg[1].pbch.known_mask,
                          i_ctx_cfg[0].pbch.known_val, i_ctx_cfg[1].pbch.known_val,
                          i_close_dec.summary, i_close_dec.uci, i_close_dec.out_of_range, job.uci,
                          job.first_sb, job.crc_kind, job.n_pc, job.n_pc_wm, job.out_of_range,
                          job.uci_a, uci_beat0, uci_beat1, uci_status, range_live, dec_uci};

`ifndef SYNTHESIS
  // Result stream
  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_res_tvalid && !i_res_tready |=> o_res_tvalid && $stable(
      o_res_tdata
  ) && $stable(
      o_res_tlast
  ));

  // Close tokens
  a_close_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_close_valid && !o_close_ready |=> i_close_valid && $stable(
      i_close
  ));
  a_close_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_close_valid && !UCI_EN |-> (i_close.kind != CLOSE_RANGE));
  a_range_is_uci :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_close_valid && is_range |-> i_close.job.uci && i_close.job.out_of_range);
  a_close_dec_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close_valid |-> $onehot(
      {is_decode, is_retire, is_range, is_summary}
  ));
  a_token_per_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (fire && !ovr_pend_r) == (i_close_valid && o_close_ready));
  a_decode_matches_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ext_take |-> (ext_job.ctx == i_close.job.ctx) &&
                   (ext_job.job == i_close.job.job));
  a_retire_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_close_valid && is_retire |->
                   (i_close.status == ST_DEADLINE) || (i_close.status == ST_ABORTED));

  // A record enters whole, with TLAST on its last beat only
  a_record_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fire |-> (rec_count >= WCOUNT_W'(2)) &&
                   (rec_count <= WCOUNT_W'(REC_MAX_BEATS)) &&
                   (FREE_W'(rec_count) <= fifo_free));
  a_record_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rec_valid && (FREE_W'(rec_count) > fifo_free) |-> !fire);
  a_overrun_still_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ovr_pend_r |-> i_overrun[ovr_ctx_r].pending);
  a_record_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_fire && !is_pbch |-> rec_count == WCOUNT_W'(2) + WCOUNT_W'(pay_beats));
  a_fire_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fire == (rec_valid && (FREE_W'(rec_count) <= fifo_free)));
  a_pbch_record_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_fire && is_pbch |-> rec_count == WCOUNT_W'(PBCH_REC_BEATS));
  a_pbch_desc_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_fire && is_pbch |-> job.desc < desc_idx_t'(NUM_PBCH));
  a_incomplete_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_fire && incomplete |-> (status == ST_DCI) || (status == ST_NO_DCI));
  a_incomplete_block_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_fire && is_pbch && incomplete |->
                   (status == ST_NO_DCI) && (metric == '0) && (pbch_payload == '0));
  a_uci_record_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_fire && is_uci |-> (rec_count == ((uci_status == UCI_FOUND) ?
                   WCOUNT_W'(2) + WCOUNT_W'(pay_beats_of(
      job.a
  )) : WCOUNT_W'(2))));
  a_uci_incomplete_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_fire && is_uci && incomplete |->
                   (uci_status == UCI_NOT_FOUND) && (metric == '0));
  a_uci_range_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_fire && is_range |-> !incomplete && (metric == '0) && (cycles == '0) &&
                   (rec_count == WCOUNT_W'(2)));
  a_uci_metric_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_fire && is_uci |-> (metric >> METRIC_ABS_W) == '0);
  a_ctx_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ctx_free));

  // Screen verdicts: the FIFO never overflows, a bound verdict is that of the
  // extract stage's job, a job the core never started takes no core result, and
  // a cancelled core result belongs to a rejected job
  a_core_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_core_valid && !o_core_ready |=> i_core_valid && $stable(
      i_core_res
  ));
  a_verdict_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict_valid |-> (vq_free != '0));
  a_verdict_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (vq_count_r <= VQ_FREE_W'(VQ_DEPTH)) && (!scr_bind || vq_valid));
  a_verdict_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   vq_valid && !scr_bind |=> vq_valid && $stable(
      vq_head
  ));
  a_verdict_bound_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   scr_bound_r |-> ext_job.screen &&
                   (scr_verdict_r.verdict.ctx == ext_job.ctx) &&
                   (scr_verdict_r.verdict.job == ext_job.job));
  a_verdict_bind_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   scr_bind && !inject |->
                   (vq_head.verdict.ctx == ext_job.ctx) && (vq_head.verdict.job == ext_job.job));
  a_verdict_only_screened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !ext_core_ready && ext_job.screen |-> !ext_job.pbch && !ext_job.uci);
  a_unstarted_is_reject :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   vq_valid && !vq_head.core_res |-> vq_head.verdict.reject);
  a_inject_no_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   inject |-> !(i_core_valid && core_job_match));
  a_core_not_unstarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_core_valid && o_core_ready && scr_bound_r |-> scr_verdict_r.core_res);
  a_cancel_rejected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ext_take && ext_cancelled |-> ext_job.screen && scr_verdict_r.verdict.reject);
  a_screened_no_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_fire && screened |-> !is_pbch && !is_uci && (status == ST_NO_DCI) &&
                   (rec_count == WCOUNT_W'(2)) && (cycles == '0));
`endif

endmodule
