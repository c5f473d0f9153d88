// Formal harness of the SCL core's progress: every phase of a job within its cycle bound

// Phase checks, bound into the controller
module cmr_progress_formal_check
  import cmr_pkg::*;
  import cmr_scl_progress_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_job_begin,
    input job_t                   i_job,
    input logic  [NODE_IDX_W-1:0] i_node_count,
    input job_t                   i_job_r,
    input logic                   i_node_start,
    input node_t                  i_node,
    input logic                   i_node_done,
    input logic                   i_aborted,
    input logic                   i_flush,
    input logic                   i_finish,
    input logic  [           2:0] i_state,
    input logic  [           2:0] i_drain,
    input logic  [           3:0] i_parent,
    input logic  [           4:0] i_beat,
    input logic                   i_gap,
    input node_t                  i_node_r,
    input logic  [NODE_IDX_W-1:0] i_nodes_left
);

  // Controller states, as encoded in the controller
  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_FIRST = 3'd1;
  localparam logic [2:0] S_STEP = 3'd2;
  localparam logic [2:0] S_NODE = 3'd3;
  localparam logic [2:0] S_DRAIN = 3'd4;
  localparam logic [2:0] S_DONE = 3'd5;

  typedef enum logic [2:0] {
    P_IDLE  = 3'd0,
    P_FIRST = 3'd1,
    P_NODE  = 3'd2,
    P_DRAIN = 3'd3,
    P_STOP  = 3'd4
  } phase_e;

  phase_e phase_r;
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] limit_r;
  logic [NODE_IDX_W-1:0] started_r;
  logic [NODE_IDX_W-1:0] nodes_r;
  logic [AGE_W-1:0] chunks_r;
  logic last_node;

  assign last_node = started_r == nodes_r;

  // Walk cycles still to come: the rest of the current step, a pending
  // bubble, and the steps below it down to the node
  function automatic logic [AGE_W-1:0] walk_left(logic [3:0] parent, logic [4:0] beat, logic gap,
                                                 node_t node);
    logic [AGE_W-1:0] total;
    total = AGE_W'(gap) + step_cycles(parent) - AGE_W'(beat);
    if ((step_cycles(parent) == AGE_W'(2)) && (parent - 1 > node.size_log)) total = total + 1'b1;
    for (int stage = 1; stage <= NLOG_MAX; stage++) begin
      if ((stage < parent) && (stage > node.size_log)) begin
        total = total + step_cycles(stage);
        if ((step_cycles(stage) == AGE_W'(2)) && (stage - 1 > node.size_log)) begin
          total = total + 1'b1;
        end
      end
    end
    return total;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= P_IDLE;
      age_r <= '0;
      limit_r <= '0;
      started_r <= '0;
      nodes_r <= '0;
      chunks_r <= '0;
    end else begin
      if (age_r != '1) age_r <= age_r + 1'b1;
      if (i_job_begin) begin
        phase_r <= P_FIRST;
        age_r <= AGE_W'(1);
        limit_r <= AGE_W'(FIRST_CYCLES);
        started_r <= '0;
        nodes_r <= i_node_count;
      end else if (i_finish) begin
        phase_r <= P_IDLE;
      end else if (i_flush) begin
        phase_r <= P_STOP;
        age_r   <= AGE_W'(1);
        limit_r <= AGE_W'(STOP_CYCLES);
      end else if (i_node_start) begin
        phase_r <= P_NODE;
        age_r <= AGE_W'(1);
        limit_r <= node_period(i_node, i_job_r.n_log, i_job_r.list_code);
        chunks_r <= event_chunks(i_node);
        started_r <= started_r + 1'b1;
      end else if (i_node_done && last_node) begin
        phase_r <= P_DRAIN;
        age_r   <= AGE_W'(1);
        limit_r <= AGE_W'(DRAIN_CYCLES) + chunks_r;
      end
    end
  end

  // Legal node lists and jobs only
  always_comb begin
    if (i_rst_n && i_node_start) assume (node_legal(i_node, i_job_r.n_log));
  end

  // Phase bounds and their order
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (phase_r != P_IDLE) assert (age_r <= limit_r);
      if (i_node_start) assert ((phase_r == P_FIRST) || ((phase_r == P_NODE) && i_node_done));
      if (i_node_start) assert (started_r < nodes_r);
      if (i_node_done) assert (phase_r == P_NODE);
      if ((phase_r == P_NODE) && i_node_done && !last_node && !i_flush) assert (i_node_start);
      if (i_finish) assert ((phase_r == P_DRAIN) || (phase_r == P_STOP));
      if (phase_r == P_IDLE) assert (!i_node_done && !i_node_start && !i_finish);
      if (i_aborted && ((phase_r == P_FIRST) || (phase_r == P_NODE))) assert (i_flush);

      // Helper invariants for the proof: phases follow the controller states
      if (phase_r == P_FIRST) assert ((i_state == S_FIRST) && (limit_r == AGE_W'(FIRST_CYCLES)));
      if (phase_r == P_NODE) assert ((i_state == S_STEP) || (i_state == S_NODE));
      if ((phase_r == P_DRAIN) || (phase_r == P_STOP)) assert (i_state == S_DRAIN);
      if (phase_r == P_IDLE) assert ((i_state == S_IDLE) || (i_state == S_DONE));
      if (phase_r == P_STOP) assert (limit_r == AGE_W'(STOP_CYCLES));
      if (phase_r == P_DRAIN)
        assert ((limit_r == AGE_W'(DRAIN_CYCLES) + chunks_r) && (chunks_r >= 1) && (chunks_r <= 4));
      if ((phase_r == P_DRAIN) || (phase_r == P_STOP))
        assert (32'(i_drain) == ((age_r > 5) ? 4 : 32'(age_r) - 1));
      if (phase_r == P_FIRST) assert ((age_r >= 1) && (age_r <= 3));
      assert (started_r <= nodes_r);
      if ((phase_r == P_FIRST) || (phase_r == P_NODE)) begin
        assert (32'(started_r) + 32'(i_nodes_left) == 32'(nodes_r));
      end
      if (phase_r == P_NODE) begin
        assert (limit_r == node_period(i_node_r, i_job_r.n_log, i_job_r.list_code));
        assert (chunks_r == event_chunks(i_node_r));
        assert (node_legal(i_node_r, i_job_r.n_log));
      end
      if ((phase_r == P_NODE) && (i_state == S_STEP)) begin
        assert (age_r + walk_left(i_parent, i_beat, i_gap, i_node_r) ==
                walk_cycles(i_node_r, i_job_r.n_log));
      end
      if ((phase_r == P_NODE) && (i_state == S_NODE)) begin
        assert (age_r >= walk_cycles(i_node_r, i_job_r.n_log));
      end
    end
  end

endmodule

// Core with free inputs
module cmr_progress_formal
  import cmr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input job_t i_job,
    input slot_cfg_t [1:0] i_ctx_cfg,
    input logic [1:0] i_ctx_aborted,
    input llr_t [LLR_WORD-1:0] i_llr_data0,
    input llr_t [LLR_WORD-1:0] i_llr_data1,
    input node_t [1:0][NODE_MAX-1:0] i_nodes,
    input logic [1:0][NODE_IDX_W-1:0] i_node_count,
    input logic [1:0][K_MAX-1:0][CRC_W-1:0] i_crc_col,
    input logic [1:0][K_MAX-1:0][7:0] i_pi,
    input logic [1:0][CRC_W-1:0] i_crc_init,
    input logic i_res_ready
);

  logic                       o_ready;
  logic                       o_llr_buf;
  logic      [LLR_ADDR_W-1:0] o_llr_addr0;
  logic      [LLR_ADDR_W-1:0] o_llr_addr1;
  logic                       o_llr_release;
  logic                       o_res_valid;
  core_res_t                  o_res;

  cmr_scl_core u_core (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_job        (i_job),
      .o_ready      (o_ready),
      .i_ctx_cfg    (i_ctx_cfg),
      .i_ctx_aborted(i_ctx_aborted),
      .o_llr_buf    (o_llr_buf),
      .o_llr_addr0  (o_llr_addr0),
      .o_llr_addr1  (o_llr_addr1),
      .i_llr_data0  (i_llr_data0),
      .i_llr_data1  (i_llr_data1),
      .o_llr_release(o_llr_release),
      .i_nodes      (i_nodes),
      .i_node_count (i_node_count),
      .i_crc_col    (i_crc_col),
      .i_pi         (i_pi),
      .i_crc_init   (i_crc_init),
      .o_res_valid  (o_res_valid),
      .i_res_ready  (i_res_ready),
      .o_res        (o_res)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Environment of the core: a start only when ready, a legal job and node count
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_start) begin
      assume (o_ready);
      assume ((i_job.n_log >= n_log_t'(NLOG_MIN)) && (i_job.n_log <= n_log_t'(NLOG_MAX)));
      assume (i_job.list_code != LIST_RSVD);
      assume (i_node_count[i_job.buf_sel] != '0);
      assume (32'(i_node_count[i_job.buf_sel]) <= NODE_MAX);
    end
  end

endmodule

bind cmr_scl_ctrl cmr_progress_formal_check u_progress_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_job_begin (i_start && o_ready),
    .i_job       (i_job),
    .i_node_count(i_node_count),
    .i_job_r     (job_r),
    .i_node_start(o_node_start),
    .i_node      (fetch_r),
    .i_node_done (i_node_done),
    .i_aborted   (i_aborted),
    .i_flush     (o_flush),
    .i_finish    (o_finish),
    .i_state     (state_r),
    .i_drain     (drain_r),
    .i_parent    (parent_r),
    .i_beat      (beat_r),
    .i_gap       (gap_r),
    .i_node_r    (node_r),
    .i_nodes_left(nodes_left_r)
);
