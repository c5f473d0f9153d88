// Phase and decision counters of an SCL core job, for the progress checkers and the progress proof
module cmr_scl_progress_track
  import cmr_pkg::*;
  import cmr_scl_progress_pkg::*;
#(
    parameter int unsigned SINCE_W = 4,
    parameter int unsigned JOB_W   = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Controller
    input logic                   i_job_begin,
    input logic  [NODE_IDX_W-1:0] i_node_count,
    input job_t                   i_job_r,
    input logic                   i_node_start,
    input node_t                  i_node,
    input node_t                  i_node_r,
    input logic                   i_node_done,
    input logic                   i_flush,
    input logic                   i_finish,

    output progress_t             o_track,
    output int                    o_after_walk,
    output logic      [JOB_W-1:0] o_job_age,
    output logic      [JOB_W-1:0] o_job_budget
);

  // Phase counters
  phase_e phase_r;
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] limit_r;
  logic [NODE_IDX_W-1:0] started_r;
  logic [NODE_IDX_W-1:0] nodes_r;
  logic [AGE_W-1:0] chunks_r;
  logic [AGE_W-1:0] period;
  logic last_node;
  logic [JOB_W-1:0] job_age_r;
  logic [JOB_W-1:0] job_budget_r;

  assign last_node = started_r == nodes_r;
  assign period = node_period(i_node, i_job_r.n_log, i_job_r.list_code);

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
        limit_r <= period;
        chunks_r <= event_chunks(i_node);
        started_r <= started_r + 1'b1;
        job_budget_r <= job_budget_r + JOB_W'(period);
      end else if (i_node_done && last_node) begin
        phase_r <= P_DRAIN;
        age_r <= AGE_W'(1);
        limit_r <= AGE_W'(DRAIN_CYCLES) + chunks_r;
        job_budget_r <= job_budget_r + JOB_W'(DRAIN_CYCLES) + JOB_W'(chunks_r);
      end
    end
  end

  // Decision counters
  logic [SINCE_W-1:0] since_r;
  logic [SINCE_W-1:0] since_prev_r;
  logic [  AGE_W-1:0] event_chunks_r;
  logic [  AGE_W-1:0] event_chunks_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= '1;
      since_prev_r <= '1;
      event_chunks_r <= AGE_W'(1);
      event_chunks_prev_r <= AGE_W'(1);
    end else if (i_node_done) begin
      since_r <= SINCE_W'(1);
      since_prev_r <= (since_r == '1) ? since_r : since_r + 1'b1;
      event_chunks_r <= chunks_r;
      event_chunks_prev_r <= event_chunks_r;
    end else begin
      if (since_r != '1) since_r <= since_r + 1'b1;
      if (since_prev_r != '1) since_prev_r <= since_prev_r + 1'b1;
    end
  end

  // Event windows in the tracker
  function automatic logic in_window(logic [AGE_W-1:0] value, int unsigned low,
                                     logic [AGE_W-1:0] high);
    return (32'(value) >= low) && (value <= high);
  endfunction

  logic [AGE_W-1:0] since;
  logic [AGE_W-1:0] since_prev;

  assign since = AGE_W'(since_r);
  assign since_prev = AGE_W'(since_prev_r);

  // Outputs
  always_comb begin
    o_track.phase = phase_r;
    o_track.age = age_r;
    o_track.limit = limit_r;
    o_track.started = started_r;
    o_track.nodes = nodes_r;
    o_track.chunks = chunks_r;
    o_track.last_node = last_node;
    o_track.since = since;
    o_track.since_prev = since_prev;
    o_track.since_full = since_r == '1;
    o_track.since_prev_full = since_prev_r == '1;
    o_track.event_chunks = event_chunks_r;
    o_track.event_chunks_prev = event_chunks_prev_r;
    o_track.issue_last = in_window(since, 4, AGE_W'(3) + event_chunks_r);
    o_track.issue_prev = in_window(since_prev, 4, AGE_W'(3) + event_chunks_prev_r);
    o_track.read_last = in_window(since, 5, AGE_W'(4) + event_chunks_r);
    o_track.read_prev = in_window(since_prev, 5, AGE_W'(4) + event_chunks_prev_r);
    o_track.syndrome_last = in_window(since, 6, AGE_W'(5) + event_chunks_r);
    o_track.syndrome_prev = in_window(since_prev, 6, AGE_W'(5) + event_chunks_prev_r);
    o_track.check_last = since == AGE_W'(6) + event_chunks_r;
    o_track.check_prev = since_prev == AGE_W'(6) + event_chunks_prev_r;
  end

  assign o_after_walk = int'(age_r) - int'(walk_cycles_list(i_node_r, i_job_r.n_log,
                                                           i_job_r.list_code));
  assign o_job_age = job_age_r;
  assign o_job_budget = job_budget_r;

endmodule
