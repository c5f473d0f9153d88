// Partial sums of the SCL core. Each slot keeps, per stage, the codeword bits
// of the left sibling still waiting for its right half. At a node end every
// new slot copies its parent's sums and folds the node's bits upward until the
// subtree is a left child, where the folded vector is stored.
module cmr_scl_psum
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // g-step lanes, cycle B
    input  step_t                       i_step_b,
    output logic  [LMAX-1:0][LANES-1:0] o_beta,

    // Node end
    input logic                      i_update,
    input slot_map_t                 i_origin,
    input node_beta_t                i_node_beta,
    input logic       [ STAGE_W-1:0] i_node_stage,
    input logic       [NLOG_MAX-1:0] i_node_start
);

  typedef logic [PS_STAGES-1:0][PS_W-1:0] ps_row_t;

  ps_row_t [LMAX-1:0] ps_r;
  ps_row_t [LMAX-1:0] ps_nxt;
  ps_row_t [LMAX-1:0] fold;
  logic [PS_STAGES-1:0] store;
  logic [STAGE_W-1:0] child_stage;

  // g-step lanes
  assign child_stage = i_step_b.stage - 4'd1;
  always_comb begin
    for (int q = 0; q < LMAX; q++) begin
      o_beta[q] = '0;
      if (child_stage < STAGE_W'(PS_STAGES)) begin
        o_beta[q] = ps_r[q][child_stage][{i_step_b.beat, 3'b000}+:LANES];
      end
    end
  end

  // Levels where the node's bits are stored
  always_comb begin
    logic chain;
    chain = 1'b1;
    store = '0;
    for (int t = 0; t < PS_STAGES; t++) begin
      if (t >= int'(i_node_stage)) begin
        if (chain && !i_node_start[t]) store[t] = 1'b1;
        chain = chain && i_node_start[t];
      end
    end
  end

  // Folding per level
  for (genvar q = 0; q < LMAX; q++) begin : g_slot
    ps_row_t parent_ps;

    assign parent_ps = ps_r[i_origin[q]];

    logic unused_top;
    assign unused_top = ^parent_ps[PS_STAGES-1];

    for (genvar t = 0; t < PS_STAGES; t++) begin : g_level
      localparam int unsigned SIZE = 1 << t;
      logic [SIZE-1:0] level;

      if (t == 0) begin : g_base
        assign level = i_node_beta[q][0];
      end else begin : g_up
        localparam int unsigned HALF = SIZE / 2;
        logic [SIZE-1:0] folded;
        assign folded = {g_level[t-1].level, parent_ps[t-1][HALF-1:0] ^ g_level[t-1].level};
        if (SIZE <= NODE_LLR_MAX) begin : g_node
          assign level = (i_node_stage == STAGE_W'(t)) ? i_node_beta[q][SIZE-1:0] : folded;
        end else begin : g_big
          assign level = (i_node_stage == STAGE_W'(t)) ? '0 : folded;
        end
      end

      assign fold[q][t] = PS_W'(level);
    end
  end

  // The step's other fields and the top level of the parent copy are not needed
  logic unused_inputs;
  assign unused_inputs = ^{i_step_b.valid, i_step_b.is_g, i_step_b.root, i_step_b.beats,
                           i_step_b.last, i_step_b.capture};

  always_comb begin
    ps_nxt = ps_r;
    if (i_update) begin
      for (int q = 0; q < LMAX; q++) begin
        for (int t = 0; t < PS_STAGES; t++) begin
          ps_nxt[q][t] = store[t] ? fold[q][t] : ps_r[i_origin[q]][t];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < LMAX; q++) begin
      if (!i_rst_n || i_clear) ps_r[q] <= '0;
      else ps_r[q] <= ps_nxt[q];
    end
  end

`ifndef SYNTHESIS
  a_no_update_during_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_update && i_clear));
`endif

endmodule
