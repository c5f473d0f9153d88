// Cover points of UCI jobs in the SCL core, present in the base-station build only
module cmr_scl_uci_cover
  import cmr_pkg::*;
#(
    parameter bit UCI_EN = 1'b0
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_pc_done,
    input logic      [LMAX-1:0]            i_occupied,
    input logic      [LMAX-1:0]            i_pc_bit,
    input logic      [LMAX-1:0][PEN_W-1:0] i_penalty0,
    input logic      [LMAX-1:0][PEN_W-1:0] i_penalty1,
    input logic                            i_res_valid,
    input core_res_t                       i_res
);

  if (UCI_EN) begin : g_uci
    logic agree;
    logic disagree;
    logic found;

    // PC leaf: a path whose own parity bit is the channel's hard decision, and
    // one whose bit costs a penalty
    always_comb begin
      agree = 1'b0;
      disagree = 1'b0;
      for (int q = 0; q < LMAX; q++) begin
        logic [PEN_W-1:0] own;
        logic [PEN_W-1:0] other;
        own   = i_pc_bit[q] ? i_penalty1[q] : i_penalty0[q];
        other = i_pc_bit[q] ? i_penalty0[q] : i_penalty1[q];
        if (i_occupied[q] && (own == '0) && (other != '0)) agree = 1'b1;
        if (i_occupied[q] && (own != '0)) disagree = 1'b1;
      end
    end

    cp_uci_pc_agree :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pc_done && agree);
    cp_uci_pc_disagree :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pc_done && disagree);

    // A UCI job ends with a live path that passed every CRC row
    assign found = i_res_valid && i_res.job.uci && !i_res.aborted &&
        ((i_res.occupied & i_res.alive) != '0);

    cp_uci_found_crc6 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) found && (i_res.job.crc_kind == CRC_6));
    cp_uci_found_crc11 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        found && (i_res.job.crc_kind == CRC_11));
  end

endmodule

bind cmr_scl_core cmr_scl_uci_cover #(
    .UCI_EN(UCI_EN)
) u_uci_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_pc_done  (pc_done),
    .i_occupied (occupied_r),
    .i_pc_bit   (pc_bit),
    .i_penalty0 (u_node.acc0_r),
    .i_penalty1 (u_node.acc1_r),
    .i_res_valid(o_res_valid),
    .i_res      (o_res)
);
