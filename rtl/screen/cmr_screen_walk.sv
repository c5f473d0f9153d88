// Node walk of the screen. For each node of the job's list it issues one g
// step at the stage where the path turns right (none for the first node) and
// f steps down to the node, one beat a cycle. A step that needs its parent's
// results waits one cycle after the parent's last beat, and the next node
// starts in the cycle the leaf unit announces the current node's beta, so that
// its g beat reads the folded partial sums.
module cmr_screen_walk
  import cmr_pkg::*;
  import cmr_screen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input logic   i_start,
    input logic   i_buf,
    input n_log_t i_n_log,
    input logic   i_flush,

    // Code tables
    input node_t [1:0][  NODE_MAX-1:0] i_nodes,
    input logic  [1:0][NODE_IDX_W-1:0] i_node_count,

    // Leaf beta folds in the next cycle
    input logic i_beta_next,

    // Beat of this cycle
    output scr_beat_t o_beat
);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_FETCH,
    WALK_FIRST,
    WALK_RUN,
    WALK_GAP,
    WALK_WAIT
  } walk_state_e;

  walk_state_e state_r;
  walk_state_e state_nxt;
  logic buf_r;
  n_log_t n_log_r;
  logic [NODE_IDX_W-1:0] count_r;
  logic [NODE_IDX_W-1:0] next_idx_r;
  logic [NODE_IDX_W-1:0] next_idx_nxt;
  // The screen has no information bits, so k0 is not read
  /* verilator lint_off UNUSEDSIGNAL */
  node_t node_next_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Current node and step
  node_type_e kind_r;
  node_type_e kind_nxt;
  logic [SCR_STAGE_W-1:0] leaf_stage_r;
  logic [SCR_STAGE_W-1:0] leaf_stage_nxt;
  logic [NLOG_MAX-1:0] start_r;
  logic [NLOG_MAX-1:0] start_nxt;
  logic last_node_r;
  logic last_node_nxt;
  logic [SCR_STAGE_W-1:0] stage_r;
  logic [SCR_STAGE_W-1:0] stage_nxt;
  logic is_g_r;
  logic is_g_nxt;
  logic root_r;
  logic root_nxt;
  logic [SCR_BEAT_W-1:0] beat_r;
  logic [SCR_BEAT_W-1:0] beat_nxt;

  // Next node, read one cycle ahead by the screen's own table select
  always_ff @(posedge i_clk) begin
    node_next_r <= i_nodes[buf_r][next_idx_r[$clog2(NODE_MAX)-1:0]];
  end

  // Beat of this cycle, from a new node or from the step registers
  logic take;
  logic issue;
  logic [SCR_STAGE_W-1:0] top_stage;
  logic [SCR_STAGE_W-1:0] first_stage;
  logic [SCR_STAGE_W-1:0] cur_stage;
  logic [SCR_BEAT_W-1:0] cur_beat;
  logic step_last;
  logic leaf;

  // No node is taken in a flush cycle. A job of an aborted context can reach
  // its first node with an empty list, because the constructor dropped it.
  assign take = !i_flush &&
      ((state_r == WALK_FIRST) || ((state_r == WALK_WAIT) && i_beta_next && !last_node_r));
  assign issue = take || (state_r == WALK_RUN);
  assign top_stage = SCR_STAGE_W'(n_log_r) - SCR_STAGE_W'(1);
  assign first_stage = (node_next_r.start == '0) ? top_stage : scr_turn_stage(node_next_r.start);
  assign cur_stage = take ? first_stage : stage_r;
  assign cur_beat = take ? '0 : beat_r;
  assign step_last = ((SCR_BEAT_W + 1)'(cur_beat) + (SCR_BEAT_W + 1)'(1)) == scr_step_beats(
      cur_stage
  );
  assign leaf = take ? (first_stage == node_next_r.size_log) : (stage_r == leaf_stage_r);

  always_comb begin
    o_beat = '0;
    o_beat.valid = issue;
    o_beat.is_g = take ? (node_next_r.start != '0) : is_g_r;
    o_beat.root = take ? (first_stage == top_stage) : root_r;
    o_beat.stage = cur_stage;
    o_beat.beat = cur_beat;
    o_beat.step_last = step_last;
    o_beat.leaf = leaf;
    o_beat.kind = take ? node_next_r.kind : kind_r;
    o_beat.start = take ? node_next_r.start : start_r;
    o_beat.job_last = take ? ((next_idx_r + NODE_IDX_W'(1)) == count_r) : last_node_r;
  end

  // Walk
  always_comb begin
    state_nxt = state_r;
    next_idx_nxt = next_idx_r;
    kind_nxt = kind_r;
    leaf_stage_nxt = leaf_stage_r;
    start_nxt = start_r;
    last_node_nxt = last_node_r;
    stage_nxt = stage_r;
    is_g_nxt = is_g_r;
    root_nxt = root_r;
    beat_nxt = beat_r;

    if (take) begin
      next_idx_nxt = next_idx_r + NODE_IDX_W'(1);
      kind_nxt = node_next_r.kind;
      leaf_stage_nxt = node_next_r.size_log;
      start_nxt = node_next_r.start;
      last_node_nxt = o_beat.job_last;
      stage_nxt = first_stage;
      is_g_nxt = o_beat.is_g;
      root_nxt = o_beat.root;
    end

    unique case (state_r)
      WALK_FETCH: state_nxt = WALK_FIRST;
      WALK_GAP: state_nxt = WALK_RUN;
      WALK_WAIT: if (i_beta_next && last_node_r) state_nxt = WALK_IDLE;
      default: ;
    endcase

    if (issue) begin
      if (!step_last) begin
        beat_nxt  = cur_beat + SCR_BEAT_W'(1);
        state_nxt = WALK_RUN;
      end else if (leaf) begin
        beat_nxt  = '0;
        state_nxt = WALK_WAIT;
      end else begin
        stage_nxt = cur_stage - SCR_STAGE_W'(1);
        is_g_nxt  = 1'b0;
        root_nxt  = 1'b0;
        beat_nxt  = '0;
        state_nxt = WALK_GAP;
      end
    end

    if (i_start) begin
      state_nxt = WALK_FETCH;
      next_idx_nxt = '0;
    end else if (i_flush) begin
      state_nxt = WALK_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WALK_IDLE;
      next_idx_r <= '0;
      count_r <= '0;
      buf_r <= 1'b0;
      n_log_r <= n_log_t'(NLOG_MAX);
    end else begin
      state_r <= state_nxt;
      next_idx_r <= next_idx_nxt;
      if (i_start) begin
        buf_r   <= i_buf;
        n_log_r <= i_n_log;
        count_r <= i_node_count[i_buf];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    kind_r <= kind_nxt;
    leaf_stage_r <= leaf_stage_nxt;
    start_r <= start_nxt;
    last_node_r <= last_node_nxt;
    stage_r <= stage_nxt;
    is_g_r <= is_g_nxt;
    root_r <= root_nxt;
    beat_r <= beat_nxt;
  end

`ifndef SYNTHESIS
  // Every node taken lies in the list, and the list ends at the last node
  a_node_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (next_idx_r < count_r))
  else $error("walk took a node past the list");

  // A node lies below the top stage and inside the code
  a_node_below_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (node_next_r.size_log < 4'(n_log_r)) &&
      (node_next_r.kind inside {NODE_R0, NODE_R1, NODE_REP, NODE_SPC}))
  else $error("node not screened: whole code or PC leaf");

  // The walk only goes down between the beats of a node
  a_steps_go_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && issue && !take && !step_last && !i_flush |=> issue && (o_beat.stage == $past(
      o_beat.stage
  )))
  else $error("beats of one step were split");

  // A start only comes to an idle walk
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == WALK_IDLE))
  else $error("walk started while busy");
`endif

endmodule
