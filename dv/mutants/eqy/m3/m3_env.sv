// Proof harness of mutant m3: the controller as the core wires it
module m3_env
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_start,
    input  job_t i_job,
    output logic o_ready,
    output job_t o_job,
    output logic o_job_begin,

    // Code tables of both buffers, selected as in the core
    input node_t [1:0][  NODE_MAX-1:0] i_nodes,
    input logic  [1:0][NODE_IDX_W-1:0] i_node_count,
    input logic  [1:0]                 i_ctx_aborted,

    output logic       [NODE_IDX_W-1:0] o_node_idx,
    output step_t                       o_step,
    output logic                        o_node_start,
    output node_type_e                  o_start_kind,
    output logic       [   STAGE_W-1:0] o_start_stage,
    output node_t                       o_node,
    input  logic                        i_node_done,
    output logic                        o_flush,
    output logic                        o_llr_release,

    input logic i_any_alive,
    input logic i_events_seen,
    input logic i_tracker_idle,
    input logic i_event_pending,

    output logic o_finish,
    output logic o_early_term,
    output logic o_abort_seen,
    input  logic i_res_taken
);

  logic start;
  step_t step;
  job_t job;
  node_type_e start_kind;
  logic [STAGE_W-1:0] start_stage;
  logic early_term;
  logic [NODE_IDX_W-1:0] node_idx;
  logic [$clog2(NODE_MAX)-1:0] node_entry;

  // Reset in the first cycle, outputs ignored until it took effect
  logic rst_done = 1'b0;
  logic rst_n;
  logic ready;
  always_ff @(posedge i_clk) rst_done <= 1'b1;
  assign rst_n = i_rst_n && rst_done;

  // Start only while ready (a_start_when_ready)
  assign start = i_start && ready;
  assign node_entry = (32'(node_idx) < NODE_MAX) ? $clog2(NODE_MAX)'(node_idx) : '0;
  assign o_node_idx = node_idx;

  cmr_scl_ctrl u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_job          (i_job),
      .o_ready        (ready),
      .o_job          (job),
      .o_job_begin    (o_job_begin),
      .o_node_idx     (node_idx),
      .i_node         (i_nodes[job.buf_sel][node_entry]),
      .i_node_count   (i_node_count[i_job.buf_sel]),
      .o_step         (step),
      .o_node_start   (o_node_start),
      .o_start_kind   (start_kind),
      .o_start_stage  (start_stage),
      .o_node         (o_node),
      .i_node_done    (i_node_done),
      .o_flush        (o_flush),
      .o_llr_release  (o_llr_release),
      .i_aborted      (i_ctx_aborted[job.ctx]),
      .i_start_aborted(i_ctx_aborted[i_job.ctx]),
      .i_any_alive    (i_any_alive),
      .i_events_seen  (i_events_seen),
      .i_tracker_idle (i_tracker_idle),
      .i_event_pending(i_event_pending),
      .o_finish       (o_finish),
      .o_early_term   (early_term),
      .o_abort_seen   (o_abort_seen),
      .i_res_taken    (i_res_taken)
  );

  // Read by the core only outside idle, the node kind and size only at a node start,
  // and the root flag only with a valid beat
  always_comb begin
    o_step = step;
    o_step.root = step.valid && step.root;
  end
  assign o_ready = ready || !rst_done;
  assign o_job = o_ready ? '0 : job;
  assign o_early_term = o_ready ? 1'b0 : early_term;
  assign o_start_kind = o_node_start ? start_kind : NODE_R0;
  assign o_start_stage = o_node_start ? start_stage : '0;

endmodule
