// Decided information bits of the SCL core. One cycle after a node ends, the
// node's codeword bits are turned back into u bits, its information bits are
// placed at k0 of every new slot over a copy of the parent's bits, and the same
// bits go out as the CRC tracker's event. The copy selects among all 16 slots
// from the origins registered here, so it starts from a register.
module cmr_scl_info
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Node end
    input logic                     i_update,
    input slot_map_t                i_origin,
    input logic       [   LMAX-1:0] i_occupied,
    input node_beta_t               i_node_beta,
    input node_type_e               i_kind,
    input logic       [STAGE_W-1:0] i_stage,
    input k_len_t                   i_k0,

    output logic [LMAX-1:0][K_MAX-1:0] o_info,

    // Tracker event, registered
    output logic                                  o_ev_valid,
    output slot_map_t                             o_ev_parent,
    output logic      [LMAX-1:0]                  o_ev_occupied,
    output k_len_t                                o_ev_k0,
    output logic      [     5:0]                  o_ev_nbits,
    output logic      [LMAX-1:0][SPECIAL_MAX-1:0] o_ev_bits
);

  logic update_r;
  slot_map_t origin_r;
  logic [LMAX-1:0] occupied_r;
  node_beta_t beta_r;
  node_type_e kind_r;
  logic [STAGE_W-1:0] stage_r;
  k_len_t k0_r;

  node_beta_t u_bits;
  node_beta_t node_bits;
  logic [5:0] nbits;
  logic [LMAX-1:0][K_MAX-1:0] info_r;
  logic [LMAX-1:0][K_MAX-1:0] info_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) update_r <= 1'b0;
    else update_r <= i_update;
  end

  always_ff @(posedge i_clk) begin
    if (i_update) begin
      origin_r <= i_origin;
      occupied_r <= i_occupied;
      beta_r <= i_node_beta;
      kind_r <= i_kind;
      stage_r <= i_stage;
      k0_r <= i_k0;
    end
  end

  // Codeword bits back to u bits
  always_comb begin
    for (int q = 0; q < LMAX; q++) begin
      logic [SPECIAL_MAX-1:0] x;
      x = beta_r[q];
      for (int h = 1; h < SPECIAL_MAX; h = h * 2) begin
        for (int i = 0; i < SPECIAL_MAX; i++) begin
          if ((i & h) == 0) x[i] = x[i] ^ x[i+h];
        end
      end
      u_bits[q] = x;
    end
  end

  // Information bits of the node
  always_comb begin
    logic [5:0] size;
    size = (stage_r > 4'd5) ? 6'd0 : 6'(1 << stage_r);
    case (kind_r)
      NODE_REP: nbits = 6'd1;
      NODE_R1:  nbits = size;
      NODE_SPC: nbits = size - 6'd1;
      default:  nbits = 6'd0;
    endcase
    for (int q = 0; q < LMAX; q++) begin
      case (kind_r)
        NODE_REP: node_bits[q] = SPECIAL_MAX'(beta_r[q][0]);
        NODE_R1:  node_bits[q] = u_bits[q];
        NODE_SPC: node_bits[q] = u_bits[q] >> 1;
        default:  node_bits[q] = '0;
      endcase
      if (!occupied_r[q]) node_bits[q] = '0;
    end
  end

  // Parent bits with the node's bits at k0
  always_comb begin
    info_nxt = info_r;
    if (update_r) begin
      for (int q = 0; q < LMAX; q++) begin
        info_nxt[q] = '0;
        if (occupied_r[q]) info_nxt[q] = info_r[origin_r[q]] | (K_MAX'(node_bits[q]) << k0_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) info_r <= '0;
    else info_r <= info_nxt;
  end

  assign o_info = info_r;

  // Tracker event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) o_ev_valid <= 1'b0;
    else o_ev_valid <= update_r;
  end

  always_ff @(posedge i_clk) begin
    if (update_r) begin
      o_ev_parent <= origin_r;
      o_ev_occupied <= occupied_r;
      o_ev_k0 <= k0_r;
      o_ev_nbits <= nbits;
      o_ev_bits <= node_bits;
    end
  end

`ifndef SYNTHESIS
  // Slots occupied after the last node, slot 0 alone at a job start
  logic [LMAX-1:0] chk_before_r;
  logic chk_parents_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) chk_before_r <= LMAX'(1);
    else if (update_r) chk_before_r <= occupied_r;
  end

  always_comb begin
    chk_parents_ok = 1'b1;
    for (int q = 0; q < LMAX; q++) begin
      if (occupied_r[q] && !chk_before_r[origin_r[q]]) chk_parents_ok = 1'b0;
    end
  end

  a_bits_inside_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_r |-> (32'(k0_r) + 32'(nbits) <= K_MAX));
  a_parent_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      update_r |-> chk_parents_ok);
  a_occupied_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      update_r |-> (((occupied_r + LMAX'(1)) & occupied_r) == '0));
`endif

endmodule
