// Cover points of the SCL core, bound into every cmr_scl_core
module cmr_scl_cover
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job and node starts
    input list_code_e                  i_list_code,
    input logic                        i_node_start,
    input node_type_e                  i_start_kind,
    input logic       [NODE_IDX_W-1:0] i_nodes_left,
    input logic                        i_node_busy,
    input logic                        i_last_round,

    // Beat halves, the read crossbar and the node capture
    input step_t                          i_step_a,
    input step_t                          i_step_b,
    input logic  [GROUPS-1:0][SLOT_W-1:0] i_read_bank,
    input logic                           i_capture,
    input logic  [BEAT_W-1:0]             i_capture_beat,

    // Sorter input
    input logic              i_sort_valid,
    input logic [2*LMAX-1:0] i_cand_valid,

    // Tracker check stage
    input logic                         i_tracker_start,
    input logic                         i_check_valid,
    input logic [CRC_W-1:0]             i_check_rows,
    input logic [ LMAX-1:0]             i_check_occupied,
    input logic [ LMAX-1:0][SLOT_W-1:0] i_check_parent,
    input logic [ LMAX-1:0]             i_alive,
    input logic [ LMAX-1:0]             i_alive_nxt,

    // Tracker event stage
    input logic i_ev_valid,
    input logic i_ev_ready,

    // PBCH jobs and their sign flips
    input logic i_pbch,
    input logic i_flip_read,

    // Abort and the sorter's second stage
    input logic i_aborted,
    input logic i_abort_seen,
    input logic i_sort_stage2,

    // Cancel
    input logic i_cancel,
    input logic i_cancel_seen,
    input logic i_draining,
    input logic i_res_cancelled,

    // Result
    input logic                  i_res_valid,
    input logic                  i_res_aborted,
    input logic                  i_res_early_term,
    input logic       [LMAX-1:0] i_res_alive,
    input rnti_mask_t [LMAX-1:0] i_res_mask
);

  // First CRC check of the job
  logic crc_checked_r;
  logic crc_check;
  logic [LMAX-1:0] live_child;

  assign crc_check = i_check_valid && (i_check_rows != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_tracker_start) crc_checked_r <= 1'b0;
    else if (crc_check) crc_checked_r <= 1'b1;
  end

  always_comb begin
    for (int r = 0; r < LMAX; r++)
    live_child[r] = i_check_occupied[r] && i_alive[i_check_parent[r]];
  end

  // Two paths alive at the end, one passing an RNTI that the other does not
  logic two_rnti;
  always_comb begin
    two_rnti = 1'b0;
    for (int p = 0; p < LMAX; p++) begin
      for (int q = 0; q < LMAX; q++) begin
        if ((p != q) && i_res_alive[p] && i_res_alive[q] && ((i_res_mask[p] & ~i_res_mask[q]) != '0))
          two_rnti = 1'b1;
      end
    end
  end

  // Corner cases
  cp_first_crc_kills_all :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      crc_check && !crc_checked_r && (live_child != '0) && (i_alive_nxt == '0));
  cp_two_rnti_paths :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && !i_res_aborted && !i_res_early_term && two_rnti);
  cp_abort_last_sort_stage :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_aborted && !i_abort_seen && i_sort_stage2 && i_node_busy && i_last_round &&
      (i_nodes_left == '0));

  // Cancel in the last sorting stage, in a sort, in the drain of a job that
  // had already stopped, together with an abort, and its report
  cp_cancel_last_sort_stage :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cancel && !i_cancel_seen && i_sort_stage2 && i_node_busy && i_last_round &&
      (i_nodes_left == '0));
  cp_cancel_in_sort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cancel && !i_cancel_seen && i_sort_stage2 && i_node_busy && (i_nodes_left != '0));
  cp_cancel_in_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cancel && !i_cancel_seen && i_draining);
  cp_cancel_with_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cancel && !i_cancel_seen && i_aborted && !i_abort_seen);
  cp_cancelled_result :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && i_res_cancelled && !i_res_aborted);
  cp_cancelled_aborted_result :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && i_res_cancelled && i_res_aborted);

  // PBCH flips and results
  cp_pbch_flipped_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flip_read);
  cp_pbch_decoded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid && i_pbch && !i_res_aborted && !i_res_early_term && (i_res_alive != '0));

  // Node kinds at each list size
  cp_node_rate0_l2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_R0) && (i_list_code == LIST_2));
  cp_node_rate0_l4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_R0) && (i_list_code == LIST_4));
  cp_node_rate0_l8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_R0) && (i_list_code == LIST_8));
  cp_node_rate1_l2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_R1) && (i_list_code == LIST_2));
  cp_node_rate1_l4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_R1) && (i_list_code == LIST_4));
  cp_node_rate1_l8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_R1) && (i_list_code == LIST_8));
  cp_node_rep_l2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_REP) && (i_list_code == LIST_2));
  cp_node_rep_l4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_REP) && (i_list_code == LIST_4));
  cp_node_rep_l8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_REP) && (i_list_code == LIST_8));
  cp_node_spc_l2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_SPC) && (i_list_code == LIST_2));
  cp_node_spc_l4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_SPC) && (i_list_code == LIST_4));
  cp_node_spc_l8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_SPC) && (i_list_code == LIST_8));

  // Halves at L = 16
  logic list16;
  logic ram_read_b;
  logic other_set_read;
  logic over_16;

  assign over_16 = $countones(i_cand_valid) > 16;
  assign list16 = i_list_code == LIST_16;
  assign ram_read_b = i_step_b.valid && !i_step_b.root &&
      (i_step_b.stage >= STAGE_W'(RAM_STAGE_MIN));

  always_comb begin
    other_set_read = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      if (i_read_bank[g][SLOT_W-1] != i_step_b.half) other_set_read = 1'b1;
    end
  end

  cp_half_one_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_step_a.valid && i_step_a.half);
  cp_read_other_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) list16 && ram_read_b && other_set_read);
  cp_sort_over_16_candidates :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sort_valid && over_16);
  cp_capture_l16_multi_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_capture && list16 && (i_capture_beat != '0));

  // Node kinds at L = 16
  cp_node_rate0_l16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_R0) && list16);
  cp_node_rate1_l16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_R1) && list16);
  cp_node_rep_l16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_REP) && list16);
  cp_node_spc_l16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_start && (i_start_kind == NODE_SPC) && list16);

  // An event offered to the tracker and not taken. The core's assertion
  // a_tracker_keeps_up says this never happens.
  cp_scl_tracker_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ev_valid && !i_ev_ready);

endmodule

bind cmr_scl_core cmr_scl_cover u_scl_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_list_code     (job.list_code),
    .i_node_start    (node_start),
    .i_start_kind    (start_kind),
    .i_nodes_left    (u_ctrl.nodes_left_r),
    .i_node_busy     (node_busy),
    .i_last_round    (u_node.last_round_r),
    .i_step_a        (step_a),
    .i_step_b        (step_b_r),
    .i_read_bank     (u_llr_mem.read_bank_r),
    .i_capture       (capture_r),
    .i_capture_beat  (capture_beat_r),
    .i_sort_valid    (sort_valid),
    .i_cand_valid    (cand_valid),
    .i_tracker_start (tracker_start_r),
    .i_check_valid   (u_tracker.check_valid_r),
    .i_check_rows    (u_tracker.check_rows_r),
    .i_check_occupied(u_tracker.check_occupied_r),
    .i_check_parent  (u_tracker.check_parent_r),
    .i_alive         (alive),
    .i_alive_nxt     (u_tracker.alive_nxt),
    .i_ev_valid      (ev_valid_r),
    .i_ev_ready      (ev_ready),
    .i_pbch          (job.pbch),
    .i_flip_read     (step_a.valid && step_a.root && ((flip_lo | flip_hi) != '0)),
    .i_aborted       (i_ctx_aborted[job.ctx]),
    .i_abort_seen    (u_ctrl.abort_r),
    .i_sort_stage2   (u_sorter.s1_valid_r),
    .i_cancel        (i_cancel && !o_ready && !o_res_valid),
    .i_cancel_seen   (u_ctrl.cancel_r),
    // S_DRAIN by its code, because Verilator's multi-threaded build stopped
    // with an internal error on the enum item named through the instance
    .i_draining      (u_ctrl.state_r == 3'd4),
    .i_res_cancelled (o_res.cancelled),
    .i_res_valid     (o_res_valid),
    .i_res_aborted   (o_res.aborted),
    .i_res_early_term(o_res.early_term),
    .i_res_alive     (o_res.alive),
    .i_res_mask      (o_res.rnti_mask)
);
