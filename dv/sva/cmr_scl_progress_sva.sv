// Progress checker of the SCL core, bound into every cmr_scl_ctrl
module cmr_scl_progress_sva
  import cmr_pkg::*;
  import cmr_scl_progress_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_job_begin,
    input logic  [NODE_IDX_W-1:0] i_node_count,
    input job_t                   i_job_r,
    input logic                   i_node_start,
    input node_t                  i_node,
    input logic                   i_node_done,
    input logic                   i_aborted,
    input logic                   i_flush,
    input logic                   i_finish
);

  localparam int unsigned JOB_W = 16;

  typedef enum logic [2:0] {
    P_IDLE  = 3'd0,
    P_FIRST = 3'd1,
    P_NODE  = 3'd2,
    P_DRAIN = 3'd3,
    P_STOP  = 3'd4
  } phase_e;

  // Phase of the job and its bound
  phase_e phase_r;
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] limit_r;
  logic [NODE_IDX_W-1:0] started_r;
  logic [NODE_IDX_W-1:0] nodes_r;
  logic [AGE_W-1:0] chunks_r;
  logic last_node;

  // Whole job: cycles since the start and the sum of its phase bounds
  logic [JOB_W-1:0] job_age_r;
  logic [JOB_W-1:0] job_budget_r;

  assign last_node = started_r == nodes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= P_IDLE;
      age_r <= '0;
      limit_r <= '0;
      started_r <= '0;
      nodes_r <= '0;
      chunks_r <= '0;
      job_age_r <= '0;
      job_budget_r <= '0;
    end else begin
      if (age_r != '1) age_r <= age_r + 1'b1;
      if (job_age_r != '1) job_age_r <= job_age_r + 1'b1;
      if (i_job_begin) begin
        phase_r <= P_FIRST;
        age_r <= AGE_W'(1);
        limit_r <= AGE_W'(FIRST_CYCLES);
        started_r <= '0;
        nodes_r <= i_node_count;
        job_age_r <= JOB_W'(1);
        job_budget_r <= JOB_W'(FIRST_CYCLES);
      end else if (i_finish) begin
        phase_r <= P_IDLE;
      end else if (i_flush) begin
        phase_r <= P_STOP;
        age_r <= AGE_W'(1);
        limit_r <= AGE_W'(STOP_CYCLES);
        job_budget_r <= job_age_r + JOB_W'(STOP_CYCLES);
      end else if (i_node_start) begin
        phase_r <= P_NODE;
        age_r <= AGE_W'(1);
        limit_r <= node_period(i_node, i_job_r.n_log, i_job_r.list_code);
        chunks_r <= event_chunks(i_node);
        started_r <= started_r + 1'b1;
        job_budget_r <= job_budget_r + JOB_W'(node_period(
            i_node, i_job_r.n_log, i_job_r.list_code
        ));
      end else if (i_node_done && last_node) begin
        phase_r <= P_DRAIN;
        age_r <= AGE_W'(1);
        limit_r <= AGE_W'(DRAIN_CYCLES) + chunks_r;
        job_budget_r <= job_budget_r + JOB_W'(DRAIN_CYCLES) + JOB_W'(chunks_r);
      end
    end
  end

  // Node lists from the code constructor
  a_node_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_node_start |-> node_legal(
      i_node, i_job_r.n_log
  ));

  // Every phase within its bound
  a_phase_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r != P_IDLE) |-> (age_r <= limit_r));
  a_job_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_finish |-> (job_age_r <= job_budget_r));

  // Phases in order, one node after the other
  a_start_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_node_start |-> (phase_r == P_FIRST) || ((phase_r == P_NODE) && i_node_done));
  a_start_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_node_start |-> (started_r < nodes_r));
  a_done_in_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_node_done |-> (phase_r == P_NODE));
  a_next_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r == P_NODE) && i_node_done && !last_node && !i_flush |-> i_node_start);
  a_finish_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_finish |-> (phase_r == P_DRAIN) || (phase_r == P_STOP));
  a_quiet_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (phase_r == P_IDLE) |-> !i_node_done && !i_node_start && !i_finish);


  // An abort stops the job at once
  a_abort_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_aborted && ((phase_r == P_FIRST) || (phase_r == P_NODE)) |-> i_flush);

endmodule

bind cmr_scl_ctrl cmr_scl_progress_sva u_progress_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_job_begin (i_start && o_ready),
    .i_node_count(i_node_count),
    .i_job_r     (job_r),
    .i_node_start(o_node_start),
    .i_node      (fetch_r),
    .i_node_done (i_node_done),
    .i_aborted   (i_aborted),
    .i_flush     (o_flush),
    .i_finish    (o_finish)
);
