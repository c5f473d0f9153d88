// Proof harness of mutant m1: the levels a node end stores, under a legal node walk
module m1_env
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input step_t i_step_b,

    input logic                      i_update,
    input slot_map_t                 i_origin,
    input node_beta_t                i_node_beta,
    input logic       [ STAGE_W-1:0] i_node_stage,
    input logic       [NLOG_MAX-1:0] i_node_start,

    // Stored levels that hold an open left sibling after the node
    output logic [PS_STAGES-1:0] o_store
);

  logic [NLOG_MAX:0] size;
  logic [NLOG_MAX:0] next;
  logic legal;
  logic [GROUPS-1:0][LANES-1:0] beta;

  // Legal node: aligned to its size and inside the code
  assign size = (NLOG_MAX + 1)'(1) << i_node_stage;
  assign next = (NLOG_MAX + 1)'(i_node_start) + size;
  assign legal = (i_node_stage <= STAGE_W'(NLOG_MAX)) &&
      (((NLOG_MAX + 1)'(i_node_start) & (size - 1'b1)) == '0) && (next <= (NLOG_MAX + 1)'(NMAX));

  cmr_scl_psum u_psum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_step_b    (i_step_b),
      .o_beta      (beta),
      .i_update    (i_update),
      .i_origin    (i_origin),
      .i_node_beta (i_node_beta),
      .i_node_stage(i_node_stage),
      .i_node_start(i_node_start)
  );

  assign o_store = legal ? (u_psum.store & next[PS_STAGES-1:0]) : '0;

  // A stored level folds only levels that hold an open left sibling before the node
  logic fold_open;
  always_comb begin
    fold_open = 1'b1;
    for (int t = 0; t < PS_STAGES; t++) begin
      for (int j = 0; j < PS_STAGES; j++) begin
        if (u_psum.store[t] && next[t] && (j >= int'(i_node_stage)) && (j < t) && !i_node_start[j])
          fold_open = 1'b0;
      end
    end
    if (legal) a_fold_open : assert (fold_open);
  end

endmodule
