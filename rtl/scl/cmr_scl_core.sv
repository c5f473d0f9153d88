// CRC-aided successive-cancellation list decoder core, L up to 16 and N up to
// 512. All path slots step through the job's node list together: the
// controller issues f and g beats to 64 PEs (eight groups of eight) that read
// the channel buffer or the lazy-copy LLR memory, the node unit turns each node
// into sorter rounds, and the survivors' lineage updates the pointers, partial
// sums and information bits. The CRC tracker follows the decisions and kills
// paths. At L = 16 each beat takes the PEs twice, slots 0 to 7 and then 8 to 15.
// The base-station build (UCI_EN) adds the PC leaves of UCI jobs, codes of N =
// 32 and 64, and the job's metric base for the UCI record.
module cmr_scl_core
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
#(
    parameter bit UCI_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic            i_start,
    input  job_t            i_job,
    output logic            o_ready,
    input  slot_cfg_t [1:0] i_ctx_cfg,
    input  logic      [1:0] i_ctx_aborted,
    // Cancel of the job in the core. A core without a screen leaves it open.
    input  logic            i_cancel = 1'b0,

    // Channel LLR buffers
    output logic                  o_llr_buf,
    output logic [LLR_ADDR_W-1:0] o_llr_addr0,
    output logic [LLR_ADDR_W-1:0] o_llr_addr1,
    input  llr_t [  LLR_WORD-1:0] i_llr_data0,
    input  llr_t [  LLR_WORD-1:0] i_llr_data1,
    output logic                  o_llr_release,

    // Code tables
    input node_t     [1:0][  NODE_MAX-1:0]            i_nodes,
    input logic      [1:0][NODE_IDX_W-1:0]            i_node_count,
    input logic      [1:0][     K_MAX-1:0][CRC_W-1:0] i_crc_col,
    input logic      [1:0][     K_MAX-1:0][      7:0] i_pi,
    input logic      [1:0][     CRC_W-1:0]            i_crc_init,
    input logic      [1:0][      NMAX-1:0]            i_flip,
    // PC leaves of UCI jobs. The phone build leaves the port open.
    input pc_table_t [1:0]                            i_pc,

    // Result
    output logic      o_res_valid,
    input  logic      i_res_ready,
    output core_res_t o_res
);

  // Job and controller
  job_t job;
  logic job_begin;
  logic [NODE_IDX_W-1:0] node_idx;
  logic [$clog2(NODE_MAX)-1:0] node_entry;
  node_t node;
  step_t step_a;
  step_t step_b_r;
  logic list16;
  logic beat_end_b;
  logic capture_r;
  logic [BEAT_W-1:0] capture_beat_r;
  logic capture_last_r;
  logic node_start;
  node_type_e start_kind;
  logic [STAGE_W-1:0] start_stage;
  logic node_done;
  logic flush;
  logic finish;
  logic early_term;
  logic abort_seen;
  logic cancel_seen;
  logic res_valid_r;

  // Channel sign flips
  logic [1:0][LLR_WORDS-1:0][LLR_WORD-1:0] flip_words;
  logic [LLR_WORD-1:0] flip_lo;
  logic [LLR_WORD-1:0] flip_hi;

  // Datapath
  group_word_t operand_lo;
  group_word_t operand_hi;
  logic [GROUPS-1:0][LANES-1:0] beta_lanes;
  group_word_t pe_result;
  lane_word_t [LMAX-1:0] cap_data_r;

  // Path state
  logic [LMAX-1:0] occupied_r;
  logic [LMAX-1:0][PM_W-1:0] metric_r;
  logic [OFFSET_W-1:0] offset_r;
  slot_map_t node_origin;
  node_beta_t node_beta;
  logic node_busy;
  logic [LMAX-1:0][K_MAX-1:0] info;
  logic [LMAX-1:0] info_occupied;

  // UCI jobs
  logic uci_job;
  logic [LMAX-1:0] pc_bit;
  logic pc_done;
  logic [LMAX-1:0][PM_W-1:0] pc_metric;
  logic [METRIC_ABS_W-1:0] metric_base;

  // Sorter
  logic sort_valid;
  logic [LMAX-1:0][PM_W-1:0] sort_metric;
  logic [LMAX-1:0] sort_occupied;
  logic [2*LMAX-1:0] cand_valid;
  logic [2*LMAX-1:0][PEN_W-1:0] penalty;
  slot_map_t sort_origin;
  logic surv_ready;
  logic [LMAX-1:0] surv_valid;
  logic [LMAX-1:0][CAND_W-1:0] surv_cand;
  logic [LMAX-1:0][PM_W-1:0] surv_metric;
  slot_map_t surv_origin;
  logic [LMAX-1:0][2*LMAX-1:0] surv_take;
  logic [CMET_W-1:0] best_metric;

  // Tracker
  logic tracker_start_r;
  logic ev_out_valid;
  slot_map_t ev_out_parent;
  logic [LMAX-1:0] ev_out_occupied;
  k_len_t ev_out_k0;
  logic [5:0] ev_out_nbits;
  logic [LMAX-1:0][SPECIAL_MAX-1:0] ev_out_bits;
  logic ev_valid_r;
  slot_map_t ev_parent_r;
  logic [LMAX-1:0] ev_occupied_r;
  k_len_t ev_k0_r;
  logic [5:0] ev_nbits_r;
  logic [LMAX-1:0][SPECIAL_MAX-1:0] ev_bits_r;
  logic ev_ready;
  logic events_seen_r;
  logic tracker_idle;
  logic [LMAX-1:0] alive;
  rnti_mask_t [LMAX-1:0] rnti_mask;
  logic any_alive;
  rnti_t [NUM_RNTI-1:0] job_rnti;

  // Cycle count
  logic [CYC_W-1:0] cycles_r;

  cmr_scl_ctrl #(
      .UCI_EN(UCI_EN)
  ) u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_job          (i_job),
      .o_ready        (o_ready),
      .o_job          (job),
      .o_job_begin    (job_begin),
      .o_node_idx     (node_idx),
      .i_node         (i_nodes[job.buf_sel][node_entry]),
      .i_node_count   (i_node_count[i_job.buf_sel]),
      .o_step         (step_a),
      .o_node_start   (node_start),
      .o_start_kind   (start_kind),
      .o_start_stage  (start_stage),
      .o_node         (node),
      .i_node_done    (node_done),
      .o_flush        (flush),
      .o_llr_release  (o_llr_release),
      .i_aborted      (i_ctx_aborted[job.ctx]),
      .i_start_aborted(i_ctx_aborted[i_job.ctx]),
      .i_cancel       (i_cancel),
      .i_any_alive    (any_alive),
      .i_events_seen  (events_seen_r),
      .i_tracker_idle (tracker_idle),
      .i_event_pending(ev_valid_r || ev_out_valid),
      .o_finish       (finish),
      .o_early_term   (early_term),
      .o_abort_seen   (abort_seen),
      .o_cancel_seen  (cancel_seen),
      .i_res_taken    (o_res_valid && i_res_ready)
  );

  // The fetch index passes the list end after the last node, where its entry is not used
  assign node_entry  = (32'(node_idx) < NODE_MAX) ? $clog2(NODE_MAX)'(node_idx) : '0;

  // Channel buffer words of a root beat
  assign o_llr_buf   = job.buf_sel;
  assign o_llr_addr0 = LLR_ADDR_W'(step_a.beat);
  assign o_llr_addr1 = LLR_ADDR_W'(step_a.beat) + LLR_ADDR_W'(step_a.beats);

  // Sign flips of the same words
  assign flip_words  = i_flip;
  assign flip_lo     = flip_words[job.buf_sel][o_llr_addr0];
  assign flip_hi     = flip_words[job.buf_sel][o_llr_addr1];

  // Beat pipeline: A issue, B operands and PEs, C node capture and RAM write.
  // At L = 16 the capture waits for the beat's half 1.
  assign list16      = job.list_code == LIST_16;
  assign beat_end_b  = step_b_r.valid && (step_b_r.half == list16);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      step_b_r  <= '0;
      capture_r <= 1'b0;
    end else begin
      step_b_r  <= step_a;
      capture_r <= beat_end_b && step_b_r.capture;
    end
  end

  // Node capture of all slots. Half 0's results stay in the lower slots while
  // half 1 runs, so that the node unit sees the whole beat in one cycle. At L
  // of 8 or less the upper slots read zero.
  always_ff @(posedge i_clk) begin
    if (!step_b_r.half) cap_data_r[GROUPS-1:0] <= pe_result;
    if (step_b_r.half) cap_data_r[LMAX-1:GROUPS] <= pe_result;
    else if (!list16) cap_data_r[LMAX-1:GROUPS] <= '0;
    capture_beat_r <= step_b_r.beat;
    capture_last_r <= step_b_r.last;
  end

  cmr_scl_llr_mem #(
      .UCI_EN(UCI_EN)
  ) u_llr_mem (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_step_a     (step_a),
      .i_chan_lo    (i_llr_data0),
      .i_chan_hi    (i_llr_data1),
      .i_flip_lo    (flip_lo),
      .i_flip_hi    (flip_hi),
      .i_step_b     (step_b_r),
      .o_lo         (operand_lo),
      .o_hi         (operand_hi),
      .i_result     (pe_result),
      .i_copy       (node_done),
      .i_copy_origin(node_origin)
  );

  cmr_scl_psum u_psum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (job_begin),
      .i_step_b    (step_b_r),
      .o_beta      (beta_lanes),
      .i_update    (node_done),
      .i_origin    (node_origin),
      .i_node_beta (node_beta),
      .i_node_stage(node.size_log),
      .i_node_start(node.start)
  );

  cmr_scl_pe_array u_pe_array (
      .i_is_g(step_b_r.is_g),
      .i_lo  (operand_lo),
      .i_hi  (operand_hi),
      .i_beta(beta_lanes),
      .o_out (pe_result)
  );

  cmr_scl_node #(
      .UCI_EN(UCI_EN)
  ) u_node (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_start        (node_start),
      .i_kind         (start_kind),
      .i_stage        (start_stage),
      .i_list_code    (job.list_code),
      .i_cap_valid    (capture_r),
      .i_cap_beat     (capture_beat_r),
      .i_cap_last     (capture_last_r),
      .i_cap_data     (cap_data_r),
      .i_occupied     (occupied_r),
      .i_metric       (metric_r),
      .i_pc_bit       (pc_bit),
      .o_pc_done      (pc_done),
      .o_pc_metric    (pc_metric),
      .o_sort_valid   (sort_valid),
      .o_sort_metric  (sort_metric),
      .o_sort_occupied(sort_occupied),
      .o_cand_valid   (cand_valid),
      .o_penalty      (penalty),
      .o_sort_origin  (sort_origin),
      .i_surv_ready   (surv_ready),
      .i_surv_valid   (surv_valid),
      .i_surv_cand    (surv_cand),
      .i_surv_metric  (surv_metric),
      .i_surv_origin  (surv_origin),
      .i_surv_take    (surv_take),
      .o_done         (node_done),
      .o_origin       (node_origin),
      .o_beta         (node_beta),
      .o_busy         (node_busy)
  );

  cmr_path_sorter u_sorter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (sort_valid),
      .i_list_code  (job.list_code),
      .i_metric     (sort_metric),
      .i_occupied   (sort_occupied),
      .i_cand_valid (cand_valid),
      .i_penalty    (penalty),
      .i_tag        (sort_origin),
      .o_valid      (surv_ready),
      .o_surv_valid (surv_valid),
      .o_surv_cand  (surv_cand),
      .o_surv_metric(surv_metric),
      .o_surv_tag   (surv_origin),
      .o_surv_take  (surv_take),
      .o_best_metric(best_metric)
  );

  // Stored metrics, occupancy and offset follow every sort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_begin) begin
      occupied_r <= LMAX'(1);
      metric_r   <= '0;
      offset_r   <= '0;
    end else if (pc_done) begin
      metric_r <= pc_metric;
    end else if (surv_ready && node_busy) begin
      occupied_r <= surv_valid;
      for (int r = 0; r < LMAX; r++) metric_r[r] <= surv_valid[r] ? surv_metric[r] : '0;
      offset_r <= offset_r + OFFSET_W'(best_metric);
    end
  end

  // A PC leaf keeps every slot in place and drops its empty round's survivors
  assign info_occupied = pc_done ? occupied_r : surv_valid;

  cmr_scl_info u_info (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (job_begin),
      .i_update     (node_done),
      .i_origin     (node_origin),
      .i_occupied   (info_occupied),
      .i_node_beta  (node_beta),
      .i_kind       (node.kind),
      .i_stage      (node.size_log),
      .i_k0         (node.k0),
      .o_info       (info),
      .o_ev_valid   (ev_out_valid),
      .o_ev_parent  (ev_out_parent),
      .o_ev_occupied(ev_out_occupied),
      .o_ev_k0      (ev_out_k0),
      .o_ev_nbits   (ev_out_nbits),
      .o_ev_bits    (ev_out_bits)
  );

  // Tracker event stage. The tracker takes every event in the cycle it is
  // offered (see a_tracker_keeps_up), so nothing here waits for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_begin) begin
      ev_valid_r <= 1'b0;
      events_seen_r <= 1'b0;
    end else begin
      ev_valid_r <= ev_out_valid;
      if (ev_valid_r) events_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ev_out_valid) begin
      ev_parent_r <= ev_out_parent;
      ev_occupied_r <= ev_out_occupied;
      ev_k0_r <= ev_out_k0;
      ev_nbits_r <= ev_out_nbits;
      ev_bits_r <= ev_out_bits;
    end
  end

  // Every RNTI hypothesis of a PBCH or UCI job is 0, so all 24 CRC rows must be zero
  assign job_rnti = (job.pbch || uci_job) ? '0 : i_ctx_cfg[job.ctx].rnti;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tracker_start_r <= 1'b0;
    else tracker_start_r <= job_begin;
  end

  cmr_crc_tracker u_tracker (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (tracker_start_r),
      .i_crc_init   (i_crc_init[job.buf_sel]),
      .i_rnti_mask  (job.rnti_mask),
      .i_rnti       (job_rnti),
      .i_a          (job.a),
      .i_ev_valid   (ev_valid_r),
      .o_ev_ready   (ev_ready),
      .i_ev_parent  (ev_parent_r),
      .i_ev_occupied(ev_occupied_r),
      .i_ev_k0      (ev_k0_r),
      .i_ev_nbits   (ev_nbits_r),
      .i_ev_bits    (ev_bits_r),
      .i_crc_col    (i_crc_col[job.buf_sel]),
      .i_pi         (i_pi[job.buf_sel]),
      .o_idle       (tracker_idle),
      .o_alive      (alive),
      .o_mask       (rnti_mask),
      .o_any_alive  (any_alive)
  );

  // UCI jobs: each slot's PC bit, the XOR of its information bits in the
  // leaf's class, is registered as the bits change. It is ready three cycles
  // after a node end, well before the leaf's empty round returns. With K at
  // most 25 whenever there are PC bits, the masks are read over 25 bits.
  if (UCI_EN) begin : g_uci
    logic [$clog2(PC_MAX+1)-1:0] pc_leaf_r;
    logic [PC_K_MAX-1:0] pc_mask;
    logic [LMAX-1:0] pc_bit_r;

    assign uci_job = job.uci;
    always_comb begin
      pc_mask = '0;
      for (int p = 0; p < PC_MAX; p++) begin
        if (pc_leaf_r == 2'(p)) pc_mask = i_pc[job.buf_sel].mask[p][PC_K_MAX-1:0];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || job_begin) pc_leaf_r <= '0;
      else if (pc_done) pc_leaf_r <= pc_leaf_r + 1'b1;
    end

    always_ff @(posedge i_clk) begin
      for (int q = 0; q < LMAX; q++) pc_bit_r[q] <= ^(info[q][PC_K_MAX-1:0] & pc_mask);
    end

    assign pc_bit = pc_bit_r;

    // The offset stays below 127 N, so the saturation is only a guard
    assign metric_base = (offset_r > OFFSET_W'({METRIC_ABS_W{1'b1}})) ? '1 :
        offset_r[METRIC_ABS_W-1:0];
  end else begin : g_no_uci
    assign uci_job = 1'b0;
    assign pc_bit = '0;
    assign metric_base = '0;

    logic unused_pc;
    assign unused_pc = ^i_pc;
  end

  // Cycles from the start cycle, held while the result waits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_begin) cycles_r <= CYC_W'(1);
    else if (!res_valid_r && !finish && (cycles_r != '1)) cycles_r <= cycles_r + 1'b1;
  end

  // Result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) res_valid_r <= 1'b0;
    else if (finish) res_valid_r <= 1'b1;
    else if (i_res_ready) res_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (finish) begin
      o_res <= '0;
      o_res.job <= job;
      o_res.aborted <= abort_seen;
      o_res.cancelled <= cancel_seen;
      o_res.early_term <= early_term && !abort_seen && !cancel_seen;
      o_res.cycles <= (cycles_r == '1) ? cycles_r : cycles_r + 1'b1;
      if (!abort_seen && !cancel_seen && !early_term) begin
        o_res.offset   <= offset_r;
        o_res.occupied <= occupied_r;
        if (uci_job) o_res.metric_base <= metric_base;
        for (int r = 0; r < LMAX; r++) begin
          if (occupied_r[r]) begin
            o_res.alive[r] <= alive[r];
            o_res.rnti_mask[r] <= rnti_mask[r];
            o_res.metric[r] <= metric_r[r];
            o_res.info[r] <= info[r];
          end
        end
      end
    end
  end

  assign o_res_valid = res_valid_r;

`ifndef SYNTHESIS
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_res_valid && !i_res_ready |=> (o_res_valid && $stable(
      o_res
  )));
  a_sorter_in_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sort_valid |-> node_busy);
  // A node takes at least six cycles from one decision to the next, while the
  // tracker clears an event of up to 32 bits in at most four, so its queue
  // never holds more than one event and it is always ready.
  a_tracker_keeps_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_valid_r |-> ev_ready);
  a_ready_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> !o_res_valid);
  a_flip_pbch_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (step_a.valid && step_a.root && !job.pbch) |-> ((flip_lo | flip_hi) == '0));
  logic [LMAX-1:0] chk_list_mask;
  assign chk_list_mask = LMAX'((1 << list_size(job.list_code)) - 1);

  a_occupied_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((occupied_r + LMAX'(1)) & occupied_r) == '0);
  a_occupied_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_ready |-> ((occupied_r & ~chk_list_mask) == '0));

  // Halves: half 1 of a beat in cycle B right after its half 0 unless the
  // walk was stopped, never at L of 8 or less, and the capture after half 1
  logic chk_valid_r;
  logic chk_half_r;
  logic chk_capture_r;
  logic [STAGE_W-1:0] chk_stage_r;
  logic chk_is_g_r;
  logic [BEAT_W-1:0] chk_beat_r;
  logic chk_flush_r;
  logic chk_same_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= 1'b0;
      chk_flush_r <= 1'b0;
    end else begin
      chk_valid_r <= step_b_r.valid;
      chk_flush_r <= flush;
    end
    chk_half_r    <= step_b_r.half;
    chk_capture_r <= step_b_r.capture;
    chk_stage_r   <= step_b_r.stage;
    chk_is_g_r    <= step_b_r.is_g;
    chk_beat_r    <= step_b_r.beat;
  end

  assign chk_same_beat = (step_b_r.stage == chk_stage_r) &&
      (step_b_r.is_g == chk_is_g_r) && (step_b_r.beat == chk_beat_r);

  a_half_one_only_at_16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (step_b_r.valid && step_b_r.half) |-> list16);
  a_half_one_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (chk_valid_r && !chk_half_r && list16) |->
      chk_flush_r || (step_b_r.valid && step_b_r.half && chk_same_beat));
  a_half_one_after_half_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (step_b_r.valid && step_b_r.half) |->
      (chk_valid_r && !chk_half_r && chk_same_beat));
  a_capture_after_last_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_r |-> (chk_valid_r && chk_capture_r && (chk_half_r == list16)));

  // Aborted flag of the result: set exactly when the job's context was aborted
  // in some cycle from the job's first busy cycle up to the finish cycle
  logic chk_abort_r;
  logic chk_abort_seen;

  assign chk_abort_seen = chk_abort_r || (!o_ready && !o_res_valid && i_ctx_aborted[job.ctx]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_begin) chk_abort_r <= 1'b0;
    else chk_abort_r <= chk_abort_seen;
  end

  a_abort_in_finish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (finish && i_ctx_aborted[job.ctx]) |=> o_res.aborted);
  a_abort_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |=> (o_res.aborted == $past(
      chk_abort_seen
  )));

  // Cancelled flag of the result: set exactly when a cancel came in some cycle
  // from the job's first busy cycle up to the finish cycle
  logic chk_cancel_r;
  logic chk_cancel_seen;

  assign chk_cancel_seen = chk_cancel_r || (!o_ready && !o_res_valid && i_cancel);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_begin) chk_cancel_r <= 1'b0;
    else chk_cancel_r <= chk_cancel_seen;
  end

  a_cancel_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |=> (o_res.cancelled == $past(
      chk_cancel_seen
  )));
  a_cancel_report_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_res_valid && o_res.cancelled) |-> !o_res.early_term && (o_res.occupied == '0) &&
      (o_res.alive == '0) && (o_res.rnti_mask == '0) && (o_res.metric == '0) &&
      (o_res.info == '0) && (o_res.offset == '0) && (o_res.metric_base == '0));

  // A cancel ends the job within the abort's bound: the result is valid at most
  // CANCEL_CYCLES cycles after the cycle of the cancel
  localparam int unsigned CANCEL_CYCLES = 12;
  logic chk_cancel_wait_r;
  logic [4:0] chk_cancel_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_res_valid) begin
      chk_cancel_wait_r <= 1'b0;
      chk_cancel_age_r  <= '0;
    end else if (chk_cancel_wait_r) begin
      chk_cancel_age_r <= chk_cancel_age_r + 1'b1;
    end else if (!o_ready && i_cancel) begin
      chk_cancel_wait_r <= 1'b1;
      chk_cancel_age_r  <= 5'd1;
    end
  end

  a_cancel_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (chk_cancel_wait_r && (chk_cancel_age_r >= 5'(CANCEL_CYCLES))) |-> o_res_valid);

  // PC leaves: the table holds the leaf, its bit was formed from settled
  // information bits, and its mask stays inside the 25 bits read
  if (UCI_EN) begin : g_uci_checks
    a_pc_leaf_in_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pc_done |-> uci_job && (g_uci.pc_leaf_r < i_pc[job.buf_sel].count));
    a_pc_bit_settled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pc_done |-> $stable(info));
    a_pc_mask_inside :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pc_done |-> (i_pc[job.buf_sel].mask[g_uci.pc_leaf_r][K_MAX-1:PC_K_MAX] == '0));
  end
`endif

endmodule
