// Invariants of the SCL core's schedule that carry the progress proof, bound into every cmr_scl_core
module cmr_scl_progress_inv_sva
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

  // Phase of the job, as in the progress checker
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

  // Pipeline position of the node and the event windows of the tracker
  int after_walk;
  logic flip_node;
  logic [AGE_W-1:0] since;
  logic [AGE_W-1:0] since_prev;
  logic issue_last;
  logic issue_prev;
  logic read_last;
  logic read_prev;
  logic syndrome_last;
  logic syndrome_prev;
  logic check_last;
  logic check_prev;

  function automatic logic in_window(logic [AGE_W-1:0] value, int unsigned low,
                                     logic [AGE_W-1:0] high);
    return (32'(value) >= low) && (value <= high);
  endfunction

  assign after_walk = int'(age_r) - int'(walk_cycles(i_node_r, i_job_r.n_log));
  assign flip_node = (i_node_r.kind == NODE_R1) || (i_node_r.kind == NODE_SPC);
  assign since = AGE_W'(since_r);
  assign since_prev = AGE_W'(since_prev_r);
  assign issue_last = in_window(since, 4, AGE_W'(3) + event_chunks_r);
  assign issue_prev = in_window(since_prev, 4, AGE_W'(3) + event_chunks_prev_r);
  assign read_last = in_window(since, 5, AGE_W'(4) + event_chunks_r);
  assign read_prev = in_window(since_prev, 5, AGE_W'(4) + event_chunks_prev_r);
  assign syndrome_last = in_window(since, 6, AGE_W'(5) + event_chunks_r);
  assign syndrome_prev = in_window(since_prev, 6, AGE_W'(5) + event_chunks_prev_r);
  assign check_last = since == AGE_W'(6) + event_chunks_r;
  assign check_prev = since_prev == AGE_W'(6) + event_chunks_prev_r;

  // Phases follow the controller states
  a_phase_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r <= P_STOP);
  a_first_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == P_FIRST) |->
                   (i_state == S_FIRST) && (limit_r == AGE_W'(FIRST_CYCLES)) && (age_r >= 1) &&
                   (age_r <= 3) && (32'(i_fetch_age) == 32'(age_r) - 1));
  a_node_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r == P_NODE) |-> (i_state == S_STEP) || (i_state == S_NODE));
  a_drain_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r == P_DRAIN) || (phase_r == P_STOP) |-> (i_state == S_DRAIN) &&
                   (32'(i_drain) == ((age_r > 5) ? 4 : 32'(age_r) - 1)));
  a_idle_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r == P_IDLE) |-> (i_state == S_IDLE) || (i_state == S_DONE));
  a_stop_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r == P_STOP) |-> (limit_r == AGE_W'(STOP_CYCLES)));
  a_drain_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == P_DRAIN) |->
                   (limit_r == AGE_W'(DRAIN_CYCLES) + chunks_r) && (chunks_r >= 1) &&
                   (chunks_r <= 4));
  a_job_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r != P_IDLE) |->
                   (32'(i_job_r.n_log) >= NLOG_MIN) && (32'(i_job_r.n_log) <= NLOG_MAX) &&
                   (i_job_r.list_code != LIST_RSVD));
  a_nodes_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (started_r <= nodes_r) &&
                   (((phase_r != P_FIRST) && (phase_r != P_NODE)) ||
                    (32'(started_r) + 32'(i_nodes_left) == 32'(nodes_r))));

  // The walk
  a_node_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == P_NODE) |->
                   (limit_r == node_period(
      i_node_r, i_job_r.n_log, i_job_r.list_code
  )) && (chunks_r == event_chunks(
      i_node_r
  )) && (chunks_r >= 1) && (chunks_r <= 4) && node_legal(
      i_node_r, i_job_r.n_log
  ));
  a_walk_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r == P_NODE) && (i_state == S_STEP) |->
                   (i_parent > i_node_r.size_log) && (i_parent <= 4'(i_job_r.n_log)) &&
                   (AGE_W'(i_beat) < step_cycles(
      i_parent
  )) && (!i_gap || ((i_beat == '0) && (i_parent == 4'd4))) && (age_r + walk_left(
      i_parent, i_beat, i_gap, i_node_r
  ) == walk_cycles(
      i_node_r, i_job_r.n_log
  )));
  a_walk_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r == P_NODE) && (i_state == S_NODE) |->
                   (age_r >= walk_cycles(
      i_node_r, i_job_r.n_log
  )));

  // The node pipeline, quiet between nodes
  a_pipe_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r != P_NODE) |->
                   !i_busy && !i_first_ready && !i_sum_valid && !i_order_valid && !i_rank_valid &&
                   !i_step_valid && !i_capture);
  a_sorter_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r != P_NODE) && (phase_r != P_STOP) |-> !i_sort_stage1 && !i_sort_out);
  a_sorter_stopping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == P_STOP) |->
                   (!i_sort_stage1 || (age_r == 1)) && (!i_sort_out || (age_r <= 2)));

  // The node pipeline, one stage per cycle after the last capture beat
  a_node_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == P_NODE) |->
                   i_busy && (i_kind == i_node_r.kind) &&
                   (AGE_W'(i_rounds) == node_rounds(
      i_node_r, i_job_r.list_code
  )) && (i_last_round == ((i_round + 1'b1) == i_rounds)));
  a_node_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == P_NODE) |->
                   ((i_step_valid && i_step_capture && i_step_last) == (after_walk == 0)) &&
                   ((i_capture && i_capture_last) == (after_walk == 1)));
  a_node_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == P_NODE) && flip_node |->
                   !i_sum_valid && (i_order_valid == (after_walk == 2)) &&
                   (i_rank_valid == (after_walk == 3)) && (i_first_ready == (after_walk == 4)) &&
                   (i_sort_stage1 == ((after_walk >= 5) && (after_walk[0] == 1'b1))) &&
                   (i_sort_out == ((after_walk >= 6) && (after_walk[0] == 1'b0))) &&
                   (32'(i_round) == ((after_walk >= 5) ? (after_walk - 5) / 2 : 0)));
  a_node_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == P_NODE) && !flip_node |->
                   ((i_sum_valid && i_sum_last) == (after_walk == 2)) && !i_order_valid &&
                   !i_rank_valid && (i_first_ready == (after_walk == 3)) &&
                   (i_sort_stage1 == (after_walk == 4)) && (i_sort_out == (after_walk == 5)) &&
                   (i_round == '0));

  // Events of the last two nodes through the event stages and the tracker
  a_event_chunks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (event_chunks_r >= 1) && (event_chunks_r <= 4) && (event_chunks_prev_r >= 1) &&
                   (event_chunks_prev_r <= 4) &&
                   ((since_prev_r == '1) || (since_prev >= since + 6)));
  a_events_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r == P_IDLE) || (phase_r == P_FIRST) |->
                   (since >= AGE_W'(7) + event_chunks_r));
  a_events_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r == P_NODE) || (phase_r == P_STOP) |->
                   (since_r == '1) || (since >= age_r));
  a_events_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == P_DRAIN) |->
                   (since == age_r) && (event_chunks_r == chunks_r));
  a_event_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_info_update == (since == 1)) && (i_info_event == (since == 2)) &&
                   (i_event == (since == 3)));
  a_event_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((since != 1) || (nbits_chunks(
      i_info_nbits
  ) == event_chunks_r)) && ((since != 2) || (nbits_chunks(
      i_info_event_nbits
  ) == event_chunks_r)) && ((since != 3) || (nbits_chunks(
      i_event_nbits
  ) == event_chunks_r)));
  a_tracker_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_tracker_ready || ((since_r == '1) && (since_prev_r == '1))) &&
                   (32'(i_tracker_count) == 32'(issue_last) + 32'(issue_prev)) &&
                   (i_tracker_write_ptr == i_tracker_read_ptr + 2'(i_tracker_count)));
  a_tracker_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_last ? ((nbits_chunks(
      i_tracker_head_nbits
  ) == event_chunks_r) && (AGE_W'(i_tracker_chunk) == since - 4)) : issue_prev ? ((nbits_chunks(
      i_tracker_head_nbits
  ) == event_chunks_prev_r) && (AGE_W'(i_tracker_chunk) == since_prev - 4)) :
      (i_tracker_chunk == '0));
  a_tracker_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_tracker_read == (read_last || read_prev)) &&
                   (i_tracker_syndrome == (syndrome_last || syndrome_prev)) &&
                   (i_tracker_check == (check_last || check_prev)));
  a_tracker_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!i_tracker_read || (i_tracker_read_last ==
                    ((since == AGE_W'(4) + event_chunks_r) ||
                     (since_prev == AGE_W'(4) + event_chunks_prev_r)))) &&
                   (!i_tracker_syndrome || (i_tracker_syndrome_last ==
                    ((since == AGE_W'(5) + event_chunks_r) ||
                     (since_prev == AGE_W'(5) + event_chunks_prev_r)))));

endmodule

bind cmr_scl_core cmr_scl_progress_inv_sva u_progress_inv_sva (
    .i_clk                  (i_clk),
    .i_rst_n                (i_rst_n),
    .i_job_begin            (job_begin),
    .i_node_count           (u_ctrl.i_node_count),
    .i_node_start           (node_start),
    .i_node                 (u_ctrl.fetch_r),
    .i_node_done            (node_done),
    .i_flush                (flush),
    .i_finish               (finish),
    .i_job_r                (u_ctrl.job_r),
    .i_state                (u_ctrl.state_r),
    .i_drain                (u_ctrl.drain_r),
    .i_parent               (u_ctrl.parent_r),
    .i_beat                 (u_ctrl.beat_r),
    .i_gap                  (u_ctrl.gap_r),
    .i_node_r               (u_ctrl.node_r),
    .i_nodes_left           (u_ctrl.nodes_left_r),
    .i_fetch_age            (u_ctrl.fetch_age_r),
    .i_step_valid           (step_b_r.valid),
    .i_step_capture         (step_b_r.capture),
    .i_step_last            (step_b_r.last),
    .i_capture              (capture_r),
    .i_capture_last         (capture_last_r),
    .i_busy                 (u_node.busy_r),
    .i_kind                 (u_node.kind_r),
    .i_rounds               (u_node.rounds_r),
    .i_round                (u_node.round_r),
    .i_last_round           (u_node.last_round_r),
    .i_sum_valid            (u_node.sum_valid_r),
    .i_sum_last             (u_node.sum_last_r),
    .i_order_valid          (u_node.order_valid_r),
    .i_rank_valid           (u_node.rank_valid_r),
    .i_first_ready          (u_node.first_ready_r),
    .i_sort_stage1          (u_sorter.s1_valid_r),
    .i_sort_out             (u_sorter.o_valid_r),
    .i_info_update          (u_info.update_r),
    .i_info_nbits           (u_info.nbits),
    .i_info_event           (u_info.o_ev_valid),
    .i_info_event_nbits     (u_info.o_ev_nbits),
    .i_event                (ev_valid_r),
    .i_event_nbits          (ev_nbits_r),
    .i_tracker_ready        (u_tracker.ready_r),
    .i_tracker_count        (u_tracker.count_r),
    .i_tracker_chunk        (u_tracker.chunk_r),
    .i_tracker_read_ptr     (u_tracker.read_ptr_r),
    .i_tracker_write_ptr    (u_tracker.write_ptr_r),
    .i_tracker_head_nbits   (u_tracker.head.nbits),
    .i_tracker_read         (u_tracker.read_valid_r),
    .i_tracker_read_last    (u_tracker.read_last_r),
    .i_tracker_syndrome     (u_tracker.syn_valid_r),
    .i_tracker_syndrome_last(u_tracker.syn_last_r),
    .i_tracker_check        (u_tracker.check_valid_r)
);
