// Controller of the SCL core. It takes a job, walks the node list and issues
// the f and g beats that bring every slot from the previous node to the next
// one: a g step at the common ancestor, then f steps down to the node. The node
// unit then runs the node's rounds, and its done pulse starts the next node's
// first beat in the same cycle. Abort, cancel and early termination cut the
// walk short through the same flush.
// At L = 16 every beat is issued twice, half 0 and then half 1 in the next
// cycle, and the walk moves on after half 1.
module cmr_scl_ctrl
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
#(
    parameter bit UCI_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic i_start,
    input  job_t i_job,
    output logic o_ready,
    output job_t o_job,
    output logic o_job_begin,

    // Node list of the job's buffer
    output logic  [NODE_IDX_W-1:0] o_node_idx,
    input  node_t                  i_node,
    input  logic  [NODE_IDX_W-1:0] i_node_count,

    // Steps and nodes
    output step_t                    o_step,
    output logic                     o_node_start,
    output node_type_e               o_start_kind,
    output logic       [STAGE_W-1:0] o_start_stage,
    output node_t                    o_node,
    input  logic                     i_node_done,
    output logic                     o_flush,
    output logic                     o_llr_release,

    // Stop conditions
    input logic i_aborted,
    input logic i_start_aborted,
    input logic i_cancel,
    input logic i_any_alive,
    input logic i_events_seen,
    input logic i_tracker_idle,
    input logic i_event_pending,

    // Result
    output logic o_finish,
    output logic o_early_term,
    output logic o_abort_seen,
    output logic o_cancel_seen,
    input  logic i_res_taken
);

  typedef enum logic [2:0] {
    S_IDLE  = 3'd0,
    S_FIRST = 3'd1,
    S_STEP  = 3'd2,
    S_NODE  = 3'd3,
    S_DRAIN = 3'd4,
    S_DONE  = 3'd5
  } state_e;

  localparam int unsigned DRAIN_MIN = 4;

  state_e state_r;
  state_e state_nxt;
  job_t job_r;

  // Node fetch and plan of the next node's first step
  logic [NODE_IDX_W-1:0] fetch_idx_r;
  node_t fetch_r;
  logic [1:0] fetch_age_r;
  node_t node_r;
  logic [NODE_IDX_W-1:0] nodes_left_r;
  logic [STAGE_W-1:0] plan_parent;
  logic plan_g;
  logic plan_whole;
  logic src_whole;

  // Step walk
  logic [STAGE_W-1:0] parent_r;
  logic is_g_r;
  logic [BEAT_W-1:0] beat_r;
  logic gap_r;
  logic half_r;
  logic list16;
  logic start_node;
  logic issue;
  logic beat_end;
  logic [STAGE_W-1:0] src_parent;
  logic src_g;
  logic [BEAT_W-1:0] src_beat;
  logic [STAGE_W-1:0] src_size;
  logic [BEAT_W:0] src_beats;
  logic src_last;
  logic src_capture;
  logic [STAGE_W-1:0] n_log;

  // Stop and drain
  logic stop;
  logic [2:0] drain_r;
  logic released_r;
  logic abort_now;
  logic abort_r;
  logic cancel_now;
  logic cancel_r;

  assign n_log = STAGE_W'(job_r.n_log);
  assign list16 = job_r.list_code == LIST_16;
  assign o_ready = state_r == S_IDLE;
  assign o_job = job_r;
  assign o_node_idx = fetch_idx_r;
  assign o_node = node_r;
  assign o_start_kind = fetch_r.kind;
  assign o_start_stage = fetch_r.size_log;

  always_ff @(posedge i_clk) begin
    if (i_start && o_ready) job_r <= i_job;
  end

  // Node fetch, two cycles behind the index
  always_ff @(posedge i_clk) begin
    fetch_r <= i_node;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_idx_r <= '0;
      fetch_age_r <= '0;
    end else if (i_start && o_ready) begin
      fetch_idx_r <= '0;
      fetch_age_r <= '0;
    end else if (start_node) begin
      fetch_idx_r <= fetch_idx_r + 1'b1;
      fetch_age_r <= '0;
    end else if (fetch_age_r != 2'd2) begin
      fetch_age_r <= fetch_age_r + 1'b1;
    end
  end

  // First step of the fetched node: g at the common ancestor, or f from the root
  always_comb begin
    plan_parent = n_log;
    plan_g = 1'b0;
    for (int t = NLOG_MAX - 1; t >= 0; t--) begin
      if (fetch_r.start[t]) begin
        plan_parent = STAGE_W'(t + 1);
        plan_g = 1'b1;
      end
    end
    if (plan_whole) begin
      plan_parent = n_log + 4'd1;
      plan_g = 1'b1;
    end
  end

  // A node of the whole code has no parent step. We read it from the root as a
  // g step one stage above, whose zero upper operand passes the channel LLRs
  // through. Only a UCI code of N = 32 can be one node.
  if (UCI_EN) begin : g_whole
    assign plan_whole = fetch_r.size_log == n_log;
    assign src_whole  = src_parent == (n_log + 4'd1);
  end else begin : g_no_whole
    assign plan_whole = 1'b0;
    assign src_whole  = 1'b0;
  end

  assign start_node = ((state_r == S_FIRST) && (fetch_age_r == 2'd2)) ||
      ((state_r == S_NODE) && i_node_done && (nodes_left_r != '0));

  // Beat source: the walk registers, or the plan when a node starts
  assign src_parent = start_node ? plan_parent : parent_r;
  assign src_g = start_node ? plan_g : is_g_r;
  assign src_beat = start_node ? '0 : beat_r;
  assign src_size = start_node ? fetch_r.size_log : node_r.size_log;
  assign src_beats = step_beats(src_parent);
  assign src_last = (BEAT_W + 1)'(src_beat) == src_beats - 1'b1;
  assign src_capture = (src_parent - 4'd1) == src_size;
  assign issue = !stop && (start_node || ((state_r == S_STEP) && !gap_r));

  // The walk advances with the beat's last half, half 1 at L = 16
  assign beat_end = issue && (half_r == list16);

  always_comb begin
    o_step = '0;
    o_step.valid = issue;
    o_step.half = half_r;
    o_step.is_g = src_g;
    o_step.root = (src_parent == n_log) || src_whole;
    o_step.stage = src_parent;
    o_step.beat = src_beat;
    o_step.beats = src_beats;
    o_step.last = src_last;
    o_step.capture = src_capture;
    o_step.whole = src_whole;
  end

  assign o_node_start = issue && start_node;

  // Half 0 of a beat at L = 16 loads the walk registers with the beat itself,
  // so that half 1 issues it again from them in the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parent_r <= '0;
      is_g_r <= 1'b0;
      beat_r <= '0;
      gap_r <= 1'b0;
      half_r <= 1'b0;
    end else if (issue && !beat_end) begin
      parent_r <= src_parent;
      is_g_r <= src_g;
      beat_r <= src_beat;
      gap_r <= 1'b0;
      half_r <= 1'b1;
    end else if (issue) begin
      half_r <= 1'b0;
      if (src_last) begin
        parent_r <= src_parent - 4'd1;
        is_g_r <= 1'b0;
        beat_r <= '0;
        gap_r <= src_beats == 6'd2;
      end else begin
        parent_r <= src_parent;
        is_g_r <= src_g;
        beat_r <= src_beat + 1'b1;
        gap_r <= 1'b0;
      end
    end else begin
      gap_r  <= 1'b0;
      half_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_r <= '0;
      nodes_left_r <= '0;
    end else if (i_start && o_ready) begin
      nodes_left_r <= i_node_count;
    end else if (start_node) begin
      node_r <= fetch_r;
      nodes_left_r <= nodes_left_r - 1'b1;
    end
  end

  // Stop on abort or cancel, or on early termination once the tracker has seen a node
  assign stop = (state_r inside {S_FIRST, S_STEP, S_NODE}) &&
      (i_aborted || i_cancel || (job_r.et_en && i_events_seen && !i_any_alive));
  assign o_flush = stop;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE:  if (i_start) state_nxt = S_FIRST;
      S_FIRST, S_STEP: begin
        if (beat_end && src_last && src_capture) state_nxt = S_NODE;
        else if (issue) state_nxt = S_STEP;
      end
      S_NODE: begin
        if (i_node_done && (nodes_left_r == '0)) state_nxt = S_DRAIN;
        else if (beat_end && src_last && src_capture) state_nxt = S_NODE;
        else if (issue) state_nxt = S_STEP;
      end
      S_DRAIN: begin
        if ((drain_r == 3'(DRAIN_MIN)) && i_tracker_idle && !i_event_pending) state_nxt = S_DONE;
      end
      S_DONE:  if (i_res_taken) state_nxt = S_IDLE;
      default: state_nxt = S_IDLE;
    endcase
    if (stop) state_nxt = S_DRAIN;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= S_IDLE;
    else state_r <= state_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != S_DRAIN)) drain_r <= '0;
    else if (drain_r != 3'(DRAIN_MIN)) drain_r <= drain_r + 1'b1;
  end

  // Abort is kept once seen. The result is latched in the finish cycle, so an
  // abort of that cycle also reaches it through abort_now. The early-termination
  // verdict is read in the finish cycle, when the tracker has settled.
  assign abort_now = (state_r inside {S_FIRST, S_STEP, S_NODE, S_DRAIN}) && i_aborted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_start && o_ready)) begin
      abort_r <= 1'b0;
    end else if (abort_now) begin
      abort_r <= 1'b1;
    end
  end

  // A cancel is a pulse, so it is kept like the abort. One that comes while the
  // core is idle or its result waits is dropped.
  assign cancel_now = (state_r inside {S_FIRST, S_STEP, S_NODE, S_DRAIN}) && i_cancel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_start && o_ready)) begin
      cancel_r <= 1'b0;
    end else if (cancel_now) begin
      cancel_r <= 1'b1;
    end
  end

  assign o_job_begin = (state_r == S_IDLE) && i_start;
  assign o_finish = (state_r == S_DRAIN) && (state_nxt == S_DONE);
  assign o_early_term = job_r.et_en && !i_any_alive;
  assign o_abort_seen = abort_r || abort_now;
  assign o_cancel_seen = cancel_r || cancel_now;

  // Channel buffer release after the last root read (half 1 at L = 16), or at
  // the job end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= 1'b0;
      o_llr_release <= 1'b0;
    end else if (i_start && o_ready) begin
      released_r <= 1'b0;
      o_llr_release <= 1'b0;
    end else begin
      o_llr_release <= 1'b0;
      if (!released_r && ((beat_end && o_step.root && src_g && src_last) || (state_r == S_DRAIN))) begin
        released_r <= 1'b1;
        o_llr_release <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_start_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_ready);
  a_list_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_start && o_ready && !i_start_aborted) |-> (i_node_count != '0));
  a_fetch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_node |-> (fetch_age_r != 2'd0));
  a_release_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_llr_release |=> !o_llr_release);
  a_walk_above_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step.valid |-> (o_step.stage > src_size) &&
      ((o_step.stage <= n_log) || (o_step.whole && (o_step.stage == n_log + 4'd1))));

  // Halves: half 1 repeats half 0's beat in the next cycle unless the walk
  // stops, a node starts with half 0, and L of 8 or less never issues half 1
  logic chk_valid_r;
  logic chk_half_r;
  logic [STAGE_W-1:0] chk_stage_r;
  logic chk_is_g_r;
  logic [BEAT_W-1:0] chk_beat_r;
  logic chk_same_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= 1'b0;
      chk_half_r  <= 1'b0;
    end else begin
      chk_valid_r <= o_step.valid;
      chk_half_r  <= o_step.half;
    end
    chk_stage_r <= o_step.stage;
    chk_is_g_r  <= o_step.is_g;
    chk_beat_r  <= o_step.beat;
  end

  assign chk_same_beat = (o_step.stage == chk_stage_r) &&
      (o_step.is_g == chk_is_g_r) && (o_step.beat == chk_beat_r);

  a_half_one_only_at_16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_step.valid && o_step.half) |-> list16);
  a_half_one_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (chk_valid_r && !chk_half_r && list16) |->
      stop || (o_step.valid && o_step.half && chk_same_beat));
  a_half_one_after_half_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_step.valid && o_step.half) |-> (chk_valid_r && !chk_half_r && chk_same_beat));
  a_node_starts_half_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_node_start |-> !o_step.half);
`endif

endmodule
