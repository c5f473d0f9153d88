// Proof harness of the SCL core's tracker events: spaced out enough for the tracker to keep up
module cmr_tracker_spacing_fv
  import cmr_pkg::*;
#(
    parameter int unsigned SPACING = 6,
    parameter bit          CLOSEST = 1'b0,
    parameter bit          UCI_EN  = 1'b0
) (
    input logic                                                i_clk,
    input logic                                                i_rst_n,
    input logic                                                i_start,
    input job_t                                                i_job,
    input slot_cfg_t [         1:0]                            i_ctx_cfg,
    input logic      [         1:0]                            i_ctx_aborted,
    input llr_t      [LLR_WORD-1:0]                            i_llr_data0,
    input llr_t      [LLR_WORD-1:0]                            i_llr_data1,
    input node_t     [         1:0][  NODE_MAX-1:0]            i_nodes,
    input logic      [         1:0][NODE_IDX_W-1:0]            i_node_count,
    input logic      [         1:0][     K_MAX-1:0][CRC_W-1:0] i_crc_col,
    input logic      [         1:0][     K_MAX-1:0][      7:0] i_pi,
    input logic      [         1:0][     CRC_W-1:0]            i_crc_init,
    input logic                                                i_res_ready
);

  localparam int unsigned GAP_MAX = SPACING + 1;
  localparam int unsigned GAP_W = $clog2(GAP_MAX + 1);

  logic                       ready;
  logic                       llr_buf;
  logic      [LLR_ADDR_W-1:0] llr_addr0;
  logic      [LLR_ADDR_W-1:0] llr_addr1;
  logic                       llr_release;
  logic                       res_valid;
  core_res_t                  res;

  // No sign flips. The channel words are free inputs already, so a flip only
  // maps one free value onto another, and free flip bits made the proof about
  // ten times slower.
  logic      [1:0][NMAX-1:0]  no_flip;

  assign no_flip = '0;

  cmr_scl_core #(
      .UCI_EN(UCI_EN)
  ) u_core (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_job        (i_job),
      .o_ready      (ready),
      .i_ctx_cfg    (i_ctx_cfg),
      .i_ctx_aborted(i_ctx_aborted),
      .o_llr_buf    (llr_buf),
      .o_llr_addr0  (llr_addr0),
      .o_llr_addr1  (llr_addr1),
      .i_llr_data0  (i_llr_data0),
      .i_llr_data1  (i_llr_data1),
      .o_llr_release(llr_release),
      .i_nodes      (i_nodes),
      .i_node_count (i_node_count),
      .i_crc_col    (i_crc_col),
      .i_pi         (i_pi),
      .i_crc_init   (i_crc_init),
      .i_flip       (no_flip),
      .i_pc         ('0),
      .o_res_valid  (res_valid),
      .i_res_ready  (i_res_ready),
      .o_res        (res)
  );

  // Core signals under check
  logic       node_event;
  logic       tracker_event;
  logic [5:0] tracker_nbits;
  logic       tracker_start;

  assign node_event    = u_core.ev_out_valid;
  assign tracker_event = u_core.ev_valid_r;
  assign tracker_nbits = u_core.ev_nbits_r;
  assign tracker_start = u_core.tracker_start_r;

  // Reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Node kinds and sizes as the code constructor lists them
  function automatic logic node_ok(node_t node);
    case (node.kind)
      NODE_R1:  return node.size_log <= 4'd5;
      NODE_REP: return (node.size_log >= 4'd1) && (node.size_log <= 4'd5);
      NODE_SPC: return (node.size_log >= 4'd2) && (node.size_log <= 4'd5);
      default:  return node.size_log <= 4'(NLOG_MAX);
    endcase
  endfunction

  always_comb begin
    if (init_r) assume (!i_rst_n);
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < NODE_MAX; i++) assume (node_ok(i_nodes[b][i]));
    end
  end

  // Cycles since the last event, held at GAP_MAX
  logic [GAP_W-1:0] node_gap_r;
  logic [GAP_W-1:0] tracker_gap_r;
  logic reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_gap_r <= GAP_W'(GAP_MAX);
      tracker_gap_r <= GAP_W'(GAP_MAX);
    end else begin
      if (node_event) node_gap_r <= GAP_W'(1);
      else if (node_gap_r != GAP_W'(GAP_MAX)) node_gap_r <= node_gap_r + 1'b1;
      if (tracker_event) tracker_gap_r <= GAP_W'(1);
      else if (tracker_gap_r != GAP_W'(GAP_MAX)) tracker_gap_r <= tracker_gap_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    reset_r <= !i_rst_n;
  end

  // Node events spaced out, and the tracker offered them as its proof assumes
  if (!CLOSEST) begin : g_prove
    always_ff @(posedge i_clk) begin
      if (i_rst_n && node_event) assert (node_gap_r >= GAP_W'(SPACING));
      if (i_rst_n && tracker_event) begin
        assert (tracker_gap_r >= GAP_W'(SPACING));
        assert (!reset_r);
        assert (!tracker_start);
        assert (tracker_nbits <= 6'(SPECIAL_MAX));
      end
    end

    // Lemmas. With them the five assertions above are inductive, and the SMT
    // engine proves all of them by induction over a few cycles. We count the
    // cycles since the last node start and since the last node end, and bound
    // how far a node can have come since its start. The bounds hold for SPACING 6.
    localparam logic [2:0] STATE_IDLE = 3'd0;
    localparam logic [2:0] STATE_FIRST = 3'd1;
    localparam logic [2:0] STATE_STEP = 3'd2;
    localparam logic [2:0] STATE_NODE = 3'd3;
    localparam logic [2:0] STATE_DRAIN = 3'd4;
    localparam logic [2:0] STATE_DONE = 3'd5;

    logic             node_start;
    logic             node_done;
    logic             node_busy;
    logic             capture;
    logic             sum_valid;
    logic             order_valid;
    logic             rank_valid;
    logic             first_ready;
    logic             walk_last;
    logic             capture_last;
    logic             sum_last;
    logic             sorter_stage;
    logic             sorter_out;
    logic             update;
    logic [      2:0] state;
    logic [      2:0] drain;
    logic             tokens;
    logic [      6:0] chain;
    logic [GAP_W-1:0] start_gap_r;
    logic [GAP_W-1:0] done_gap_r;

    assign node_start = u_core.node_start;
    assign node_done = u_core.node_done;
    assign node_busy = u_core.u_node.busy_r;
    assign capture = u_core.capture_r;
    assign sum_valid = u_core.u_node.sum_valid_r;
    assign order_valid = u_core.u_node.order_valid_r;
    assign rank_valid = u_core.u_node.rank_valid_r;
    assign first_ready = u_core.u_node.first_ready_r;
    assign walk_last = u_core.beat_end_b && u_core.step_b_r.capture && u_core.step_b_r.last;
    assign capture_last = capture && u_core.capture_last_r;
    assign sum_last = sum_valid && u_core.u_node.sum_last_r;
    assign sorter_stage = u_core.u_sorter.s1_valid_r;
    assign sorter_out = u_core.surv_ready;
    assign update = u_core.u_info.update_r;
    assign state = u_core.u_ctrl.state_r;
    assign drain = u_core.u_ctrl.drain_r;

    // Any work of a node in flight
    assign tokens = u_core.step_b_r.valid || capture || sum_valid || order_valid || rank_valid ||
        first_ready || sorter_stage || sorter_out;

    // Steps of a node after its last beat, one at a time
    assign chain = {
      walk_last,
      capture_last,
      sum_last || order_valid,
      rank_valid,
      first_ready,
      node_busy && sorter_stage,
      node_busy && sorter_out
    };

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        start_gap_r <= GAP_W'(GAP_MAX);
        done_gap_r  <= GAP_W'(GAP_MAX);
      end else begin
        if (node_start) start_gap_r <= GAP_W'(1);
        else if (start_gap_r != GAP_W'(GAP_MAX)) start_gap_r <= start_gap_r + 1'b1;
        if (node_done) done_gap_r <= GAP_W'(1);
        else if (done_gap_r != GAP_W'(GAP_MAX)) done_gap_r <= done_gap_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rst_n) begin
        // Progress of a node from its start
        if (capture) assert (node_busy && (start_gap_r >= GAP_W'(2)));
        if (sum_valid || order_valid) assert (node_busy && (start_gap_r >= GAP_W'(3)));
        if (rank_valid || first_ready) assert (node_busy && (start_gap_r >= GAP_W'(4)));
        if (node_busy && sorter_stage) assert (start_gap_r >= GAP_W'(5));
        if (node_busy && sorter_out) assert (start_gap_r >= GAP_W'(6));
        if (node_busy) assert (done_gap_r >= start_gap_r);
        if (node_done) assert (done_gap_r >= GAP_W'(SPACING));

        // One step of the chain at a time, nothing behind it, and the walk waiting
        assert ((chain & (chain - 1'b1)) == '0);
        assert (!(sorter_stage && sorter_out));
        if (chain[4:0] != '0) begin
          assert (!u_core.step_b_r.valid && !capture && !(sum_valid && !sum_last));
        end
        if (capture_last) assert (!u_core.step_b_r.valid);
        if (chain != '0) assert (state == STATE_NODE);
        if (u_core.step_b_r.valid) assert (node_busy);
        if (state inside {STATE_STEP, STATE_NODE}) assert (node_busy);

        // Nothing in flight when a node starts, except the end of the last one
        if (node_start) begin
          assert (!u_core.step_b_r.valid && !capture && !sum_valid && !order_valid);
          assert (!rank_valid && !first_ready && !sorter_stage);
          assert (!sorter_out || node_done);
        end

        // Between jobs
        if (state inside {STATE_IDLE, STATE_FIRST, STATE_DONE}) assert (!node_busy && !tokens);
        if (state == STATE_DRAIN) begin
          assert (!node_busy && !u_core.step_b_r.valid && !capture);
          assert (!sum_valid && !order_valid && !rank_valid && !first_ready);
          if (drain >= 3'd1) assert (!sorter_stage);
          if (drain >= 3'd2) assert (!sorter_out);
        end

        // Events behind the node end
        if (update) assert (done_gap_r == GAP_W'(1));
        if (node_event) assert (done_gap_r == GAP_W'(2));
        if (tracker_event) assert (done_gap_r == GAP_W'(3));
        if (done_gap_r <= GAP_W'(2)) begin
          assert (node_gap_r >= done_gap_r + GAP_W'(4));
        end else begin
          assert ({1'b0, node_gap_r} + 4'd2 >= {1'b0, done_gap_r});
        end
        if (done_gap_r <= GAP_W'(3)) begin
          assert (tracker_gap_r >= done_gap_r + GAP_W'(3));
        end else begin
          assert ({1'b0, tracker_gap_r} + 4'd3 >= {1'b0, done_gap_r});
        end

        // Parity nodes of at most 32 positions, so events of at most 32 bits
        if (!init_r && (u_core.u_ctrl.fetch_r.kind == NODE_SPC)) begin
          assert (u_core.u_ctrl.fetch_r.size_log <= 4'd5);
        end
        if (u_core.u_ctrl.node_r.kind == NODE_SPC) assert (u_core.u_ctrl.node_r.size_log <= 4'd5);
        if (update && (u_core.u_info.kind_r == NODE_SPC)) begin
          assert (u_core.u_info.stage_r <= 4'd5);
        end
        if (node_event) assert (u_core.ev_out_nbits <= 6'(SPECIAL_MAX));
      end
    end
  end else begin : g_closest
    always_ff @(posedge i_clk) begin
      if (i_rst_n) cover (node_event && (node_gap_r == GAP_W'(SPACING)));
    end
  end

endmodule
