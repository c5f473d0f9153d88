// Proof harness of mutant m54: the node unit from reset, as the core drives it
module m54_env
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic                     i_start,
    input node_type_e               i_kind,
    input logic       [STAGE_W-1:0] i_stage,
    input list_code_e               i_list_code,

    input logic                    i_cap_valid,
    input logic       [BEAT_W-1:0] i_cap_beat,
    input logic                    i_cap_last,
    input lane_word_t [  LMAX-1:0] i_cap_data,

    input logic [LMAX-1:0]           i_occupied,
    input logic [LMAX-1:0][PM_W-1:0] i_metric,

    output logic                               o_sort_valid,
    output logic      [  LMAX-1:0][  PM_W-1:0] o_sort_metric,
    output logic      [  LMAX-1:0]             o_sort_occupied,
    output logic      [2*LMAX-1:0]             o_cand_valid,
    output logic      [2*LMAX-1:0][ PEN_W-1:0] o_penalty,
    output slot_map_t                          o_sort_origin,
    input  logic                               i_surv_ready,
    input  logic      [  LMAX-1:0]             i_surv_valid,
    input  logic      [  LMAX-1:0][CAND_W-1:0] i_surv_cand,
    input  logic      [  LMAX-1:0][  PM_W-1:0] i_surv_metric,
    input  slot_map_t                          i_surv_origin,
    input  logic      [  LMAX-1:0][2*LMAX-1:0] i_surv_take,

    output logic       o_done,
    output slot_map_t  o_origin,
    output node_beta_t o_beta,
    output logic       o_busy
);

  // Reset in the first cycle
  logic rst_done = 1'b0;
  logic rst_n;
  always_ff @(posedge i_clk) rst_done <= 1'b1;
  assign rst_n = i_rst_n && rst_done;

  cmr_scl_node u_node (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_flush        (i_flush),
      .i_start        (i_start),
      .i_kind         (i_kind),
      .i_stage        (i_stage),
      .i_list_code    (i_list_code),
      .i_cap_valid    (i_cap_valid),
      .i_cap_beat     (i_cap_beat),
      .i_cap_last     (i_cap_last),
      .i_cap_data     (i_cap_data),
      .i_occupied     (i_occupied),
      .i_metric       (i_metric),
      .o_sort_valid   (o_sort_valid),
      .o_sort_metric  (o_sort_metric),
      .o_sort_occupied(o_sort_occupied),
      .o_cand_valid   (o_cand_valid),
      .o_penalty      (o_penalty),
      .o_sort_origin  (o_sort_origin),
      .i_surv_ready   (i_surv_ready),
      .i_surv_valid   (i_surv_valid),
      .i_surv_cand    (i_surv_cand),
      .i_surv_metric  (i_surv_metric),
      .i_surv_origin  (i_surv_origin),
      .i_surv_take    (i_surv_take),
      .o_done         (o_done),
      .o_origin       (o_origin),
      .o_beta         (o_beta),
      .o_busy         (o_busy)
  );

endmodule
