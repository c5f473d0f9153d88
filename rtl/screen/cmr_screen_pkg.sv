// Types and sizes private to the SC pre-screen
package cmr_screen_pkg;

  import cmr_pkg::*;

  // Beats, stages and leaves. Stages from SCR_ROW_STAGE up hold whole rows of
  // SCR_PE LLRs. A leaf decides on more than its signs only up to
  // SCR_LEAF_MAX positions, because REP and SPC nodes are at most that large.
  localparam int unsigned SCR_STAGE_W = 4;
  localparam int unsigned SCR_BEAT_W = 4;
  localparam int unsigned SCR_ROW_STAGE = 4;
  localparam int unsigned SCR_ROWS = (NMAX / 2) / SCR_PE * 2 - 1;
  localparam int unsigned SCR_LEAF_MAX = 2 * SCR_PE;
  localparam int unsigned SCR_LEAF_POS_W = 5;
  localparam int unsigned SCR_LANE_W = 4;
  localparam int unsigned SCR_PS_BITS = NMAX - 1;

  // Penalty arithmetic: magnitudes, a beat's sums and a leaf's sums
  localparam int unsigned SCR_KEY_W = LLR_W;
  localparam int unsigned SCR_BEAT_SUM_W = 12;
  localparam int unsigned SCR_NODE_SUM_W = 13;
  localparam int unsigned SCR_BEAT_NEG_W = 11;
  localparam int unsigned SCR_NODE_NEG_W = 12;
  localparam int unsigned SCR_PROD_W = SCR_THR_W + SCR_M_W;

  // Longest job, a guard for the progress check only
  localparam int unsigned SCR_JOB_CYCLES_MAX = 1024;

  typedef llr_t [SCR_PE-1:0] scr_word_t;

  // One f or g beat, from the walk through operand read and PEs
  typedef struct packed {
    logic                   valid;
    logic                   is_g;
    logic                   root;       // parent is the channel buffer
    logic [SCR_STAGE_W-1:0] stage;      // stage of the child
    logic [SCR_BEAT_W-1:0]  beat;
    logic                   step_last;
    logic                   leaf;       // the beat gives the node's own LLRs
    node_type_e             kind;
    logic [NLOG_MAX-1:0]    start;
    logic                   job_last;   // node is the last of the job
  } scr_beat_t;

  // Beats of a step whose child is at this stage
  function automatic logic [SCR_BEAT_W:0] scr_step_beats(logic [SCR_STAGE_W-1:0] stage);
    if (stage <= SCR_STAGE_W'(SCR_ROW_STAGE)) return (SCR_BEAT_W + 1)'(1);
    return (SCR_BEAT_W + 1)'(1) << (stage - SCR_STAGE_W'(SCR_ROW_STAGE));
  endfunction

  // Lowest set bit of a node start, the stage where the walk turns right
  function automatic logic [SCR_STAGE_W-1:0] scr_turn_stage(logic [NLOG_MAX-1:0] start);
    logic [SCR_STAGE_W-1:0] stage;
    stage = '0;
    for (int bit_idx = NLOG_MAX - 1; bit_idx >= 0; bit_idx--) begin
      if (start[bit_idx]) stage = SCR_STAGE_W'(bit_idx);
    end
    return stage;
  endfunction

endpackage
