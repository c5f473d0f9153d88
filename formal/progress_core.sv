// Formal harness of the SCL core's progress: every phase of a job within its cycle bound

// Phase checks and the invariants that make them inductive
module cmr_progress_formal_check
  import cmr_pkg::*;
  import cmr_scl_progress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Controller ports
    input logic                   i_job_begin,
    input logic  [NODE_IDX_W-1:0] i_node_count,
    input logic                   i_node_start,
    input node_t                  i_node,
    input logic                   i_node_done,
    input logic                   i_aborted,
    input logic                   i_flush,
    input logic                   i_finish,

    // Controller state
    input job_t                   i_job_r,
    input logic  [           2:0] i_state,
    input logic  [           2:0] i_drain,
    input logic  [           3:0] i_parent,
    input logic  [           4:0] i_beat,
    input logic                   i_gap,
    input node_t                  i_node_r,
    input logic  [NODE_IDX_W-1:0] i_nodes_left,
    input logic  [           1:0] i_fetch_age,

    // Beat pipeline
    input logic i_step_valid,
    input logic i_step_capture,
    input logic i_step_last,
    input logic i_capture,
    input logic i_capture_last,

    // Node unit and sorter
    input logic             i_busy,
    input node_type_e       i_kind,
    input logic       [3:0] i_rounds,
    input logic       [3:0] i_round,
    input logic             i_last_round,
    input logic             i_sum_valid,
    input logic             i_sum_last,
    input logic             i_order_valid,
    input logic             i_rank_valid,
    input logic             i_first_ready,
    input logic             i_sort_stage1,
    input logic             i_sort_out,

    // Event path and tracker
    input logic       i_info_update,
    input logic [5:0] i_info_nbits,
    input logic       i_info_event,
    input logic [5:0] i_info_event_nbits,
    input logic       i_event,
    input logic [5:0] i_event_nbits,
    input logic       i_tracker_ready,
    input logic [2:0] i_tracker_count,
    input logic [1:0] i_tracker_chunk,
    input logic [1:0] i_tracker_read_ptr,
    input logic [1:0] i_tracker_write_ptr,
    input logic [5:0] i_tracker_head_nbits,
    input logic       i_tracker_read,
    input logic       i_tracker_read_last,
    input logic       i_tracker_syndrome,
    input logic       i_tracker_syndrome_last,
    input logic       i_tracker_check
);

  // Controller states, as encoded in the controller
  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_FIRST = 3'd1;
  localparam logic [2:0] S_STEP = 3'd2;
  localparam logic [2:0] S_NODE = 3'd3;
  localparam logic [2:0] S_DRAIN = 3'd4;
  localparam logic [2:0] S_DONE = 3'd5;

  typedef enum logic [2:0] {
    P_IDLE  = 3'd0,
    P_FIRST = 3'd1,
    P_NODE  = 3'd2,
    P_DRAIN = 3'd3,
    P_STOP  = 3'd4
  } phase_e;

  phase_e phase_r;
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] limit_r;
  logic [NODE_IDX_W-1:0] started_r;
  logic [NODE_IDX_W-1:0] nodes_r;
  logic [AGE_W-1:0] chunks_r;
  logic last_node;

  // Cycles since the last two node decisions and the tracker chunks of their events
  logic [SINCE_W-1:0] since_r;
  logic [SINCE_W-1:0] since_prev_r;
  logic [AGE_W-1:0] event_chunks_r;
  logic [AGE_W-1:0] event_chunks_prev_r;

  assign last_node = started_r == nodes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= P_IDLE;
      age_r <= '0;
      limit_r <= '0;
      started_r <= '0;
      nodes_r <= '0;
      chunks_r <= '0;
    end else begin
      if (age_r != '1) age_r <= age_r + 1'b1;
      if (i_job_begin) begin
        phase_r <= P_FIRST;
        age_r <= AGE_W'(1);
        limit_r <= AGE_W'(FIRST_CYCLES);
        started_r <= '0;
        nodes_r <= i_node_count;
      end else if (i_finish) begin
        phase_r <= P_IDLE;
      end else if (i_flush) begin
        phase_r <= P_STOP;
        age_r   <= AGE_W'(1);
        limit_r <= AGE_W'(STOP_CYCLES);
      end else if (i_node_start) begin
        phase_r <= P_NODE;
        age_r <= AGE_W'(1);
        limit_r <= node_period(i_node, i_job_r.n_log, i_job_r.list_code);
        chunks_r <= event_chunks(i_node);
        started_r <= started_r + 1'b1;
      end else if (i_node_done && last_node) begin
        phase_r <= P_DRAIN;
        age_r   <= AGE_W'(1);
        limit_r <= AGE_W'(DRAIN_CYCLES) + chunks_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= '1;
      since_prev_r <= '1;
      event_chunks_r <= AGE_W'(1);
      event_chunks_prev_r <= AGE_W'(1);
    end else if (i_node_done) begin
      since_r <= SINCE_W'(1);
      since_prev_r <= (since_r == '1) ? since_r : since_r + 1'b1;
      event_chunks_r <= chunks_r;
      event_chunks_prev_r <= event_chunks_r;
    end else begin
      if (since_r != '1) since_r <= since_r + 1'b1;
      if (since_prev_r != '1) since_prev_r <= since_prev_r + 1'b1;
    end
  end

  // Legal node lists and jobs only
  always_comb begin
    if (i_rst_n && i_node_start) assume (node_legal(i_node, i_job_r.n_log));
  end

  // Pipeline position of the node: cycles after its last capture beat was issued
  int after_walk;
  logic flip_node;
  logic quiet;
  logic [AGE_W-1:0] since;
  logic [AGE_W-1:0] since_prev;

  assign after_walk = int'(age_r) - int'(walk_cycles(i_node_r, i_job_r.n_log));
  assign flip_node = (i_node_r.kind == NODE_R1) || (i_node_r.kind == NODE_SPC);
  assign quiet = (phase_r != P_NODE);
  assign since = AGE_W'(since_r);
  assign since_prev = AGE_W'(since_prev_r);

  // Phase bounds and their order
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (phase_r != P_IDLE) assert (age_r <= limit_r);
      if (i_node_start) assert ((phase_r == P_FIRST) || ((phase_r == P_NODE) && i_node_done));
      if (i_node_start) assert (started_r < nodes_r);
      if (i_node_done) assert (phase_r == P_NODE);
      if ((phase_r == P_NODE) && i_node_done && !last_node && !i_flush) assert (i_node_start);
      if (i_finish) assert ((phase_r == P_DRAIN) || (phase_r == P_STOP));
      if (phase_r == P_IDLE) assert (!i_node_done && !i_node_start && !i_finish);
      if (i_aborted && ((phase_r == P_FIRST) || (phase_r == P_NODE))) assert (i_flush);
    end
  end

  // Invariants for the induction: phases follow the controller states
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (phase_r <= P_STOP);
      if (phase_r == P_FIRST) begin
        assert ((i_state == S_FIRST) && (limit_r == AGE_W'(FIRST_CYCLES)));
        assert ((age_r >= 1) && (age_r <= 3) && (32'(i_fetch_age) == 32'(age_r) - 1));
      end
      if (phase_r == P_NODE) assert ((i_state == S_STEP) || (i_state == S_NODE));
      if ((phase_r == P_DRAIN) || (phase_r == P_STOP)) assert (i_state == S_DRAIN);
      if (phase_r == P_IDLE) assert ((i_state == S_IDLE) || (i_state == S_DONE));
      if (phase_r == P_STOP) assert (limit_r == AGE_W'(STOP_CYCLES));
      if (phase_r == P_DRAIN) begin
        assert ((limit_r == AGE_W'(DRAIN_CYCLES) + chunks_r) && (chunks_r >= 1) && (chunks_r <= 4));
      end
      if ((phase_r == P_DRAIN) || (phase_r == P_STOP)) begin
        assert (32'(i_drain) == ((age_r > 5) ? 4 : 32'(age_r) - 1));
      end
      if (phase_r != P_IDLE) begin
        assert ((32'(i_job_r.n_log) >= NLOG_MIN) && (32'(i_job_r.n_log) <= NLOG_MAX));
        assert (i_job_r.list_code != LIST_RSVD);
      end
      assert (started_r <= nodes_r);
      if ((phase_r == P_FIRST) || (phase_r == P_NODE)) begin
        assert (32'(started_r) + 32'(i_nodes_left) == 32'(nodes_r));
      end
    end
  end

  // Invariants for the induction: the walk
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (phase_r == P_NODE) begin
        assert (limit_r == node_period(i_node_r, i_job_r.n_log, i_job_r.list_code));
        assert ((chunks_r == event_chunks(i_node_r)) && (chunks_r >= 1) && (chunks_r <= 4));
        assert (node_legal(i_node_r, i_job_r.n_log));
      end
      if ((phase_r == P_NODE) && (i_state == S_STEP)) begin
        assert ((i_parent > i_node_r.size_log) && (i_parent <= 4'(i_job_r.n_log)));
        assert (AGE_W'(i_beat) < step_cycles(i_parent));
        assert (!i_gap || ((i_beat == '0) && (i_parent == 4'd4)));
        assert (age_r + walk_left(
            i_parent, i_beat, i_gap, i_node_r
        ) == walk_cycles(
            i_node_r, i_job_r.n_log
        ));
      end
      if ((phase_r == P_NODE) && (i_state == S_NODE)) begin
        assert (age_r >= walk_cycles(i_node_r, i_job_r.n_log));
      end
    end
  end

  // Invariants for the induction: the node pipeline, one stage per cycle
  // after the last capture beat, and the sorter rounds two cycles apart
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (quiet) begin
        assert (!i_busy && !i_first_ready && !i_sum_valid && !i_order_valid && !i_rank_valid);
        assert (!i_step_valid && !i_capture);
        if (phase_r == P_STOP) assert (!i_sort_stage1 || (age_r == 1));
        if (phase_r == P_STOP) assert (!i_sort_out || (age_r <= 2));
        if (phase_r != P_STOP) assert (!i_sort_stage1 && !i_sort_out);
      end else begin
        assert (i_busy && (i_kind == i_node_r.kind));
        assert (AGE_W'(i_rounds) == node_rounds(i_node_r, i_job_r.list_code));
        assert (i_last_round == ((i_round + 1'b1) == i_rounds));
        assert ((i_step_valid && i_step_capture && i_step_last) == (after_walk == 0));
        assert ((i_capture && i_capture_last) == (after_walk == 1));
        if (flip_node) begin
          assert (!i_sum_valid);
          assert (i_order_valid == (after_walk == 2));
          assert (i_rank_valid == (after_walk == 3));
          assert (i_first_ready == (after_walk == 4));
          assert (i_sort_stage1 == ((after_walk >= 5) && (after_walk[0] == 1'b1)));
          assert (i_sort_out == ((after_walk >= 6) && (after_walk[0] == 1'b0)));
          assert (32'(i_round) == ((after_walk >= 5) ? (after_walk - 5) / 2 : 0));
        end else begin
          assert ((i_sum_valid && i_sum_last) == (after_walk == 2));
          assert (!i_order_valid && !i_rank_valid);
          assert (i_first_ready == (after_walk == 3));
          assert (i_sort_stage1 == (after_walk == 4));
          assert (i_sort_out == (after_walk == 5));
          assert (i_round == '0);
        end
      end
    end
  end

  // Invariants for the induction: events of the last two nodes through the
  // event stages and the tracker, at most one of them queued at a time
  function automatic logic in_window(logic [AGE_W-1:0] value, int unsigned low,
                                     logic [AGE_W-1:0] high);
    return (32'(value) >= low) && (value <= high);
  endfunction

  logic issue_last;
  logic issue_prev;
  logic read_last;
  logic read_prev;
  logic syndrome_last;
  logic syndrome_prev;
  logic check_last;
  logic check_prev;

  assign issue_last = in_window(since, 4, AGE_W'(3) + event_chunks_r);
  assign issue_prev = in_window(since_prev, 4, AGE_W'(3) + event_chunks_prev_r);
  assign read_last = in_window(since, 5, AGE_W'(4) + event_chunks_r);
  assign read_prev = in_window(since_prev, 5, AGE_W'(4) + event_chunks_prev_r);
  assign syndrome_last = in_window(since, 6, AGE_W'(5) + event_chunks_r);
  assign syndrome_prev = in_window(since_prev, 6, AGE_W'(5) + event_chunks_prev_r);
  assign check_last = since == AGE_W'(6) + event_chunks_r;
  assign check_prev = since_prev == AGE_W'(6) + event_chunks_prev_r;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert ((event_chunks_r >= 1) && (event_chunks_r <= 4));
      assert ((event_chunks_prev_r >= 1) && (event_chunks_prev_r <= 4));
      assert ((since_prev_r == '1) || (since_prev >= since + 6));
      if ((phase_r == P_IDLE) || (phase_r == P_FIRST)) begin
        assert (since >= AGE_W'(7) + event_chunks_r);
      end
      if ((phase_r == P_NODE) || (phase_r == P_STOP)) assert ((since_r == '1) || (since >= age_r));
      if (phase_r == P_DRAIN) assert ((since == age_r) && (event_chunks_r == chunks_r));

      assert (i_info_update == (since == 1));
      assert (i_info_event == (since == 2));
      assert (i_event == (since == 3));
      if (since == 1) assert (nbits_chunks(i_info_nbits) == event_chunks_r);
      if (since == 2) assert (nbits_chunks(i_info_event_nbits) == event_chunks_r);
      if (since == 3) assert (nbits_chunks(i_event_nbits) == event_chunks_r);

      assert (i_tracker_ready || ((since_r == '1) && (since_prev_r == '1)));
      assert (32'(i_tracker_count) == 32'(issue_last) + 32'(issue_prev));
      assert (i_tracker_write_ptr == i_tracker_read_ptr + 2'(i_tracker_count));
      if (issue_last) begin
        assert (nbits_chunks(i_tracker_head_nbits) == event_chunks_r);
        assert (AGE_W'(i_tracker_chunk) == since - 4);
      end else if (issue_prev) begin
        assert (nbits_chunks(i_tracker_head_nbits) == event_chunks_prev_r);
        assert (AGE_W'(i_tracker_chunk) == since_prev - 4);
      end else begin
        assert (i_tracker_chunk == '0);
      end
      assert (i_tracker_read == (read_last || read_prev));
      if (i_tracker_read) begin
        assert (i_tracker_read_last == ((since == AGE_W'(4) + event_chunks_r) ||
                                        (since_prev == AGE_W'(4) + event_chunks_prev_r)));
      end
      assert (i_tracker_syndrome == (syndrome_last || syndrome_prev));
      if (i_tracker_syndrome) begin
        assert (i_tracker_syndrome_last == ((since == AGE_W'(5) + event_chunks_r) ||
                                            (since_prev == AGE_W'(5) + event_chunks_prev_r)));
      end
      assert (i_tracker_check == (check_last || check_prev));
    end
  end

endmodule

// Core with free inputs
module cmr_progress_formal
  import cmr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input job_t i_job,
    input slot_cfg_t [1:0] i_ctx_cfg,
    input logic [1:0] i_ctx_aborted,
    input llr_t [LLR_WORD-1:0] i_llr_data0,
    input llr_t [LLR_WORD-1:0] i_llr_data1,
    input node_t [1:0][NODE_MAX-1:0] i_nodes,
    input logic [1:0][NODE_IDX_W-1:0] i_node_count,
    input logic [1:0][K_MAX-1:0][CRC_W-1:0] i_crc_col,
    input logic [1:0][K_MAX-1:0][7:0] i_pi,
    input logic [1:0][CRC_W-1:0] i_crc_init,
    input logic [1:0][NMAX-1:0] i_flip,
    input logic i_res_ready
);

  logic                       ready;
  logic                       llr_buf;
  logic      [LLR_ADDR_W-1:0] llr_addr0;
  logic      [LLR_ADDR_W-1:0] llr_addr1;
  logic                       llr_release;
  logic                       res_valid;
  core_res_t                  res;

  cmr_scl_core u_core (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_job        (i_job),
      .o_ready      (ready),
      .i_ctx_cfg    (i_ctx_cfg),
      .i_ctx_aborted(i_ctx_aborted),
      .o_llr_buf    (llr_buf),
      .o_llr_addr0  (llr_addr0),
      .o_llr_addr1  (llr_addr1),
      .i_llr_data0  (i_llr_data0),
      .i_llr_data1  (i_llr_data1),
      .o_llr_release(llr_release),
      .i_nodes      (i_nodes),
      .i_node_count (i_node_count),
      .i_crc_col    (i_crc_col),
      .i_pi         (i_pi),
      .i_crc_init   (i_crc_init),
      .i_flip       (i_flip),
      .o_res_valid  (res_valid),
      .i_res_ready  (i_res_ready),
      .o_res        (res)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Environment of the core: a start only when ready, a legal job and node count
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_start) begin
      assume (ready);
      assume ((i_job.n_log >= n_log_t'(NLOG_MIN)) && (i_job.n_log <= n_log_t'(NLOG_MAX)));
      assume (i_job.list_code != LIST_RSVD);
      assume (i_node_count[i_job.buf_sel] != '0);
      assume (32'(i_node_count[i_job.buf_sel]) <= NODE_MAX);
    end
  end

  // Core signals under check
  logic                   job_begin;
  job_t                   job_r;
  logic  [           2:0] state;
  logic  [           2:0] drain;
  logic  [           3:0] parent;
  logic  [           4:0] beat;
  logic                   gap;
  node_t                  node_r;
  node_t                  fetch_r;
  logic  [NODE_IDX_W-1:0] nodes_left;
  logic  [           1:0] fetch_age;

  assign job_begin  = i_start && ready;
  assign job_r      = u_core.u_ctrl.job_r;
  assign state      = u_core.u_ctrl.state_r;
  assign drain      = u_core.u_ctrl.drain_r;
  assign parent     = u_core.u_ctrl.parent_r;
  assign beat       = u_core.u_ctrl.beat_r;
  assign gap        = u_core.u_ctrl.gap_r;
  assign node_r     = u_core.u_ctrl.node_r;
  assign fetch_r    = u_core.u_ctrl.fetch_r;
  assign nodes_left = u_core.u_ctrl.nodes_left_r;
  assign fetch_age  = u_core.u_ctrl.fetch_age_r;

  cmr_progress_formal_check u_check (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_job_begin            (job_begin),
      .i_node_count           (i_node_count[i_job.buf_sel]),
      .i_node_start           (u_core.node_start),
      .i_node                 (fetch_r),
      .i_node_done            (u_core.node_done),
      .i_aborted              (u_core.u_ctrl.i_aborted),
      .i_flush                (u_core.flush),
      .i_finish               (u_core.finish),
      .i_job_r                (job_r),
      .i_state                (state),
      .i_drain                (drain),
      .i_parent               (parent),
      .i_beat                 (beat),
      .i_gap                  (gap),
      .i_node_r               (node_r),
      .i_nodes_left           (nodes_left),
      .i_fetch_age            (fetch_age),
      .i_step_valid           (u_core.step_b_r.valid),
      .i_step_capture         (u_core.step_b_r.capture),
      .i_step_last            (u_core.step_b_r.last),
      .i_capture              (u_core.capture_r),
      .i_capture_last         (u_core.capture_last_r),
      .i_busy                 (u_core.u_node.busy_r),
      .i_kind                 (u_core.u_node.kind_r),
      .i_rounds               (u_core.u_node.rounds_r),
      .i_round                (u_core.u_node.round_r),
      .i_last_round           (u_core.u_node.last_round_r),
      .i_sum_valid            (u_core.u_node.sum_valid_r),
      .i_sum_last             (u_core.u_node.sum_last_r),
      .i_order_valid          (u_core.u_node.order_valid_r),
      .i_rank_valid           (u_core.u_node.rank_valid_r),
      .i_first_ready          (u_core.u_node.first_ready_r),
      .i_sort_stage1          (u_core.u_sorter.s1_valid_r),
      .i_sort_out             (u_core.u_sorter.o_valid_r),
      .i_info_update          (u_core.u_info.update_r),
      .i_info_nbits           (u_core.u_info.nbits),
      .i_info_event           (u_core.u_info.o_ev_valid),
      .i_info_event_nbits     (u_core.u_info.o_ev_nbits),
      .i_event                (u_core.ev_valid_r),
      .i_event_nbits          (u_core.ev_nbits_r),
      .i_tracker_ready        (u_core.u_tracker.ready_r),
      .i_tracker_count        (u_core.u_tracker.count_r),
      .i_tracker_chunk        (u_core.u_tracker.chunk_r),
      .i_tracker_read_ptr     (u_core.u_tracker.read_ptr_r),
      .i_tracker_write_ptr    (u_core.u_tracker.write_ptr_r),
      .i_tracker_head_nbits   (u_core.u_tracker.head.nbits),
      .i_tracker_read         (u_core.u_tracker.read_valid_r),
      .i_tracker_read_last    (u_core.u_tracker.read_last_r),
      .i_tracker_syndrome     (u_core.u_tracker.syn_valid_r),
      .i_tracker_syndrome_last(u_core.u_tracker.syn_last_r),
      .i_tracker_check        (u_core.u_tracker.check_valid_r)
  );

endmodule
