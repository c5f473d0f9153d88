// The partial-sum unit with every origin tied to its own slot, so that
// synthesis drops the node-end copy. Its cells, subtracted from those of the
// unit alone, give the cells of the copy logic.
module cmr_scl_psum_no_copy
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_clear,
    input  step_t                               i_step_b,
    output logic       [GROUPS-1:0][LANES-1:0] o_beta,
    input  logic                                i_update,
    input  node_beta_t                          i_node_beta,
    input  logic       [     STAGE_W-1:0]       i_node_stage,
    input  logic       [    NLOG_MAX-1:0]       i_node_start
);

  slot_map_t own_slot;

  always_comb begin
    for (int r = 0; r < LMAX; r++) own_slot[r] = SLOT_W'(r);
  end

  cmr_scl_psum u_psum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_step_b    (i_step_b),
      .o_beta      (o_beta),
      .i_update    (i_update),
      .i_origin    (own_slot),
      .i_node_beta (i_node_beta),
      .i_node_stage(i_node_stage),
      .i_node_start(i_node_start)
  );

endmodule
