// Code constructor
//
// We build the frozen mask, node list, CRC interleaver table, CRC columns and
// initial syndrome of one job into the buffer named by its token, and for a
// PBCH job its known bits and flip pattern. The known bits are set up first,
// the information scan and the CRC table then start together, and the node
// list is written from the finished frozen mask. An aborted context ends the
// job at once, and o_done is still pulsed. The base-station build (UCI_EN) adds
// UCI jobs, whose PC positions become leaves of their own and get class masks
// in o_pc while the node list is written.
module cmr_code_constructor
  import cmr_pkg::*;
#(
    parameter bit UCI_EN = 1'b0
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_start,
    // Only the code fields of the token are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                                       i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       o_ready,
    output logic                                       o_done,
    input  logic      [1:0]                            i_ctx_aborted,
    // Only the PBCH fields of the snapshot are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_cfg_t [1:0]                            i_ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [1:0][      NMAX-1:0]            o_frozen,
    output node_t     [1:0][  NODE_MAX-1:0]            o_nodes,
    output logic      [1:0][NODE_IDX_W-1:0]            o_node_count,
    output logic      [1:0][     K_MAX-1:0][CRC_W-1:0] o_crc_col,
    output logic      [1:0][     K_MAX-1:0][      7:0] o_pi,
    output logic      [1:0][     CRC_W-1:0]            o_crc_init,
    output logic      [1:0][      NMAX-1:0]            o_flip,
    output pbch_buf_t [1:0]                            o_pbch,
    output pc_table_t [1:0]                            o_pc
);

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_LAUNCH = 3'd1,
    ST_SCAN   = 3'd2,
    ST_EMIT   = 3'd3,
    ST_FINISH = 3'd4
  } state_e;

  state_e          state_r;
  state_e          state_nxt;
  logic            ctx_r;
  logic            buf_sel_r;
  pay_len_t        a_r;
  k_len_t          k_r;
  e_len_t          e_r;
  n_log_t          n_log_r;
  logic            pbch_r;
  logic            uci_r;
  logic      [1:0] n_pc_r;
  logic            n_pc_wm_r;
  crc_kind_e       crc_kind_r;
  logic            crc_done_r;
  logic            known_done_r;
  logic            pc_done_r;
  logic            done_nxt;
  logic            aborted;
  logic            scan_start;
  logic            emit_start;
  logic            cancel;

  logic            scan_done;
  logic            emit_done;
  logic            crc_done;
  logic            known_done;

  assign aborted = i_ctx_aborted[ctx_r];

  always_comb begin
    state_nxt = state_r;
    done_nxt = 1'b0;
    cancel = 1'b0;
    scan_start = 1'b0;
    emit_start = 1'b0;
    unique case (state_r)
      ST_IDLE: begin
        if (i_start) state_nxt = ST_LAUNCH;
      end
      ST_LAUNCH: begin
        scan_start = 1'b1;
        state_nxt  = ST_SCAN;
      end
      ST_SCAN: begin
        if (scan_done) begin
          emit_start = 1'b1;
          state_nxt  = ST_EMIT;
        end
      end
      ST_EMIT: begin
        if (emit_done) state_nxt = ST_FINISH;
      end
      ST_FINISH: begin
        if (crc_done_r && known_done_r && pc_done_r) begin
          done_nxt  = 1'b1;
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase

    // Abort ends the job in any busy state
    if (state_r != ST_IDLE && aborted) begin
      cancel = 1'b1;
      scan_start = 1'b0;
      emit_start = 1'b0;
      done_nxt = 1'b1;
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      crc_done_r <= 1'b0;
      known_done_r <= 1'b0;
      o_done <= 1'b0;
    end else begin
      state_r <= state_nxt;
      o_done  <= done_nxt;
      if (scan_start || cancel) crc_done_r <= 1'b0;
      else if (crc_done) crc_done_r <= 1'b1;
      if (scan_start || cancel) known_done_r <= 1'b0;
      else if (known_done) known_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      ctx_r <= i_job.ctx;
      buf_sel_r <= i_job.buf_sel;
      a_r <= i_job.a;
      k_r <= i_job.k;
      e_r <= i_job.e;
      n_log_r <= i_job.n_log;
      pbch_r <= i_job.pbch;
    end
  end

  // UCI fields, zero in the phone build
  if (UCI_EN) begin : g_uci_job
    always_ff @(posedge i_clk) begin
      if (state_r == ST_IDLE && i_start) begin
        uci_r <= i_job.uci;
        n_pc_r <= i_job.n_pc;
        n_pc_wm_r <= i_job.n_pc_wm;
        crc_kind_r <= i_job.crc_kind;
      end
    end
  end else begin : g_no_uci_job
    assign uci_r = 1'b0;
    assign n_pc_r = '0;
    assign n_pc_wm_r = 1'b0;
    assign crc_kind_r = CRC_24;
  end

  assign o_ready = state_r == ST_IDLE;

  // Known bits and flip pattern
  logic [PBCH_A-1:0] known_pos;
  logic [  NMAX-1:0] known_u;
  logic              init_load;
  logic [ CRC_W-1:0] init;

  cmr_code_pbch u_pbch (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (state_r == ST_IDLE && i_start),
      .i_cancel   (cancel),
      .i_buf_sel  (i_job.buf_sel),
      .i_pbch     (i_job.pbch),
      .i_cfg      (i_ctx_cfg[i_job.ctx].pbch),
      .o_done     (known_done),
      .o_known_pos(known_pos),
      .o_known_u  (known_u),
      .o_init_load(init_load),
      .o_init     (init),
      .o_flip     (o_flip),
      .o_pbch     (o_pbch)
  );

  // Information set
  logic [NMAX-1:0] pc_mask;

  cmr_code_info_scan #(
      .UCI_EN(UCI_EN)
  ) u_info_scan (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (scan_start),
      .i_cancel     (cancel),
      .i_buf_sel    (buf_sel_r),
      .i_k          (k_r),
      .i_e          (e_r),
      .i_n_log      (n_log_r),
      .i_keep_frozen(known_u),
      .i_uci        (uci_r),
      .i_n_pc       (n_pc_r),
      .i_n_pc_wm    (n_pc_wm_r),
      .o_done       (scan_done),
      .o_frozen     (o_frozen),
      .o_pc         (pc_mask)
  );

  // Tree of the job's buffer
  logic       [NMAX-1:0]      node_start;
  node_type_e [NMAX-1:0]      node_kind;
  logic       [NMAX-1:0][3:0] node_size_log;

  cmr_code_tree #(
      .UCI_EN(UCI_EN)
  ) u_tree (
      .i_frozen  (o_frozen[buf_sel_r]),
      .i_pc      (pc_mask),
      .i_n_log   (n_log_r),
      .o_start   (node_start),
      .o_kind    (node_kind),
      .o_size_log(node_size_log)
  );

  cmr_code_node_emit u_node_emit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (emit_start),
      .i_cancel       (cancel),
      .i_buf_sel      (buf_sel_r),
      .i_n_log        (n_log_r),
      .i_frozen       (o_frozen[buf_sel_r]),
      .i_node_start   (node_start),
      .i_node_kind    (node_kind),
      .i_node_size_log(node_size_log),
      .o_done         (emit_done),
      .o_nodes        (o_nodes),
      .o_node_count   (o_node_count)
  );

  // PC class masks
  if (UCI_EN) begin : g_pc_table
    logic pc_done;

    cmr_code_pc_table u_pc_table (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_clear  (scan_start),
        .i_start  (emit_start),
        .i_cancel (cancel),
        .i_buf_sel(buf_sel_r),
        .i_run    (n_pc_r != '0),
        .i_n_log  (n_log_r),
        .i_frozen (o_frozen[buf_sel_r]),
        .i_pc     (pc_mask),
        .o_done   (pc_done),
        .o_pc     (o_pc)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) pc_done_r <= 1'b0;
      else if (scan_start || cancel) pc_done_r <= 1'b0;
      else if (pc_done) pc_done_r <= 1'b1;
    end
  end else begin : g_no_pc_table
    assign pc_done_r = 1'b1;
    assign o_pc = '0;
  end

  // CRC tables
  cmr_code_crc_table #(
      .UCI_EN(UCI_EN)
  ) u_crc_table (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (scan_start),
      .i_cancel   (cancel),
      .i_buf_sel  (buf_sel_r),
      .i_a        (a_r),
      .i_k        (k_r),
      .i_pbch     (pbch_r),
      .i_uci      (uci_r),
      .i_crc_kind (crc_kind_r),
      .i_known_pos(known_pos),
      .i_init_load(init_load),
      .i_init     (init),
      .o_done     (crc_done),
      .o_pi       (o_pi),
      .o_crc_col  (o_crc_col),
      .o_crc_init (o_crc_init)
  );

`ifndef SYNTHESIS
  property p_start_when_ready;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_ready;
  endproperty
  a_start_when_ready :
  assert property (p_start_when_ready);

  property p_done_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done;
  endproperty
  a_done_pulse :
  assert property (p_done_pulse);

  property p_done_once;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_ready;
  endproperty
  a_done_once :
  assert property (p_done_once);

  property p_n_log_rule;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_job.n_log == n_log_of(
        i_job.k, i_job.e, (UCI_EN && i_job.uci) ? UCI_NLOG_MAX : NLOG_MAX
    );
  endproperty
  a_n_log_rule :
  assert property (p_n_log_rule);

  property p_pbch_code;
    @(posedge i_clk) disable iff (!i_rst_n) (i_start && i_job.pbch) |-> i_job.a == pay_len_t'(PBCH_A) && i_job.k == k_len_t'(PBCH_K) && i_job.e == e_len_t'(PBCH_E) && i_job.n_log == n_log_t'(PBCH_NLOG);
  endproperty
  a_pbch_code :
  assert property (p_pbch_code);

  property p_emit_after_scan;
    @(posedge i_clk) disable iff (!i_rst_n) emit_done |-> state_r == ST_EMIT;
  endproperty
  a_emit_after_scan :
  assert property (p_emit_after_scan);

  // The CRC table clears its initial syndrome when it starts, so the PBCH value
  // from the known bits must be loaded after that start, in the same job.
  property p_init_after_table_start;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && $past(
        i_rst_n, 2
    ) && init_load |-> $past(
        scan_start, 2
    ) && !scan_start;
  endproperty
  a_init_after_table_start :
  assert property (p_init_after_table_start);

  // An out-of-range UCI never reaches the constructor
  property p_uci_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_start && i_job.uci |-> !i_job.out_of_range && !i_job.pbch && i_job.n_log <= n_log_t'(NLOG_MAX);
  endproperty
  a_uci_in_range :
  assert property (p_uci_in_range);
`endif

endmodule
