// The information-bit unit with every origin tied to its own slot, so that
// synthesis drops the node-end copy. Its cells, subtracted from those of the
// unit alone, give the cells of the copy logic.
module cmr_scl_info_no_copy
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_clear,
    input  logic                                  i_update,
    input  logic       [   LMAX-1:0]              i_occupied,
    input  node_beta_t                            i_node_beta,
    input  node_type_e                            i_kind,
    input  logic       [STAGE_W-1:0]              i_stage,
    input  k_len_t                                i_k0,
    output logic       [   LMAX-1:0][K_MAX-1:0]   o_info,
    output logic                                  o_ev_valid,
    output slot_map_t                             o_ev_parent,
    output logic       [   LMAX-1:0]              o_ev_occupied,
    output k_len_t                                o_ev_k0,
    output logic       [        5:0]              o_ev_nbits,
    output logic       [   LMAX-1:0][SPECIAL_MAX-1:0] o_ev_bits
);

  slot_map_t own_slot;

  always_comb begin
    for (int r = 0; r < LMAX; r++) own_slot[r] = SLOT_W'(r);
  end

  cmr_scl_info u_info (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_update     (i_update),
      .i_origin     (own_slot),
      .i_occupied   (i_occupied),
      .i_node_beta  (i_node_beta),
      .i_kind       (i_kind),
      .i_stage      (i_stage),
      .i_k0         (i_k0),
      .o_info       (o_info),
      .o_ev_valid   (o_ev_valid),
      .o_ev_parent  (o_ev_parent),
      .o_ev_occupied(o_ev_occupied),
      .o_ev_k0      (o_ev_k0),
      .o_ev_nbits   (o_ev_nbits),
      .o_ev_bits    (o_ev_bits)
  );

endmodule
