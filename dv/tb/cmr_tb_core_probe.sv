// Phases of a UCI job in the SCL core, the core's first sight of an abort, and
// the screen's cancel in the last sort
module cmr_tb_core_probe
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_uci,
    input logic                        i_node_start,
    input node_type_e                  i_start_kind,
    input logic                        i_node_busy,
    input logic                        i_last_round,
    input logic       [NODE_IDX_W-1:0] i_nodes_left,
    input logic                        i_sort_stage2,
    input logic                        i_aborted,
    input logic                        i_abort_seen,
    input logic                        i_cancel
);

  // Kind of the node in progress
  node_type_e kind_r;
  node_type_e kind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) kind_r <= NODE_R0;
    else if (i_node_start) kind_r <= i_start_kind;
  end

  assign kind = i_node_start ? i_start_kind : kind_r;

  assign cmr_tb_probe_pkg::core_uci_pc_leaf = i_uci && i_node_busy && kind == NODE_PC;
  assign cmr_tb_probe_pkg::core_uci_last_sort = i_uci && i_sort_stage2 && i_node_busy &&
      i_last_round && i_nodes_left == '0;
  assign cmr_tb_probe_pkg::core_abort_new = i_aborted && !i_abort_seen;
  // Flopped, so that a reader in another module sees it for a whole cycle
  logic cancel_last_sort_r;

  always_ff @(posedge i_clk) begin
    cancel_last_sort_r <= i_rst_n && i_cancel && i_sort_stage2 && i_node_busy && i_last_round &&
        i_nodes_left == '0;
  end

  assign cmr_tb_probe_pkg::screen_cancel_last_sort = cancel_last_sort_r;

  // Cancels, with +screen_timing
  bit show = 1'b0;
  longint unsigned now = 0;

  initial show = $test$plusargs("screen_timing");

  always @(posedge i_clk) begin
    now <= now + 1;
    if (show && i_rst_n && i_cancel)
      $display("%0d: core cancel%s", now, i_sort_stage2 && i_node_busy && i_last_round &&
               i_nodes_left == '0 ? " in the last sort" : "");
  end

endmodule

bind cmr_scl_core cmr_tb_core_probe u_core_probe (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_uci        (job.uci),
    .i_node_start (node_start),
    .i_start_kind (start_kind),
    .i_node_busy  (node_busy),
    .i_last_round (u_node.last_round_r),
    .i_nodes_left (u_ctrl.nodes_left_r),
    .i_sort_stage2(u_sorter.s1_valid_r),
    .i_aborted    (i_ctx_aborted[job.ctx]),
    .i_abort_seen (u_ctrl.abort_r),
    .i_cancel     (i_cancel)
);
