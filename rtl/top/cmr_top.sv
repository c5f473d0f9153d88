// Cormorant-SCL instance. Jobs flow in order from the scheduler through rate
// recovery and code construction (one job ahead, double-buffered) into the SC
// pre-screen and the SCL core, and the result unit turns every job and slot
// into records on the output stream. The whole instance is one clock and one
// synchronous reset.
module cmr_top
  import cmr_pkg::*;
#(
    parameter bit UCI_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 registers
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    input logic i_slot_strobe,

    // Soft-bit input stream
    input  logic               i_sb_tvalid,
    output logic               o_sb_tready,
    input  logic [       63:0] i_sb_tdata,
    input  logic [TUSER_W-1:0] i_sb_tuser,
    input  logic               i_sb_tlast,

    // Result output stream
    output logic             o_res_tvalid,
    input  logic             i_res_tready,
    output logic [RES_W-1:0] o_res_tdata,
    output logic             o_res_tlast,

    output logic o_irq
);

  // Configuration and slot control
  bank_t active_bank;
  uci_bank_t active_uci;
  gen_t active_generation;
  logic abort_req;
  logic slot_accept;
  logic open_ctx;
  slot_seq_t strobe_seq;
  slot_seq_t slot_seq;
  slot_cfg_t [1:0] ctx_cfg;
  logic [1:0] ctx_aborted;
  logic [1:0] ctx_busy;
  logic abort_busy;
  logic [1:0] ctx_free;
  overrun_t [1:0] overrun;

  // Soft-bit buffer status and read stream
  logic [1:0] sb_frozen;
  logic [1:0] sb_short;
  logic [1:0][BEAT_PTR_W-1:0] sb_written;
  logic disc_open;
  logic disc_drop;
  logic sb_rd_start;
  logic sb_rd_ctx;
  logic [SB_IDX_W-1:0] sb_rd_first;
  e_len_t sb_rd_count;
  logic sb_rd_cancel;
  logic sb_rd_idle;
  logic sb_rd_valid;
  logic sb_rd_ready;
  ch_sb_t [SB_PER_BEAT-1:0] sb_rd_data;
  logic sb_rd_last;

  // Job pipeline
  logic prep_start;
  job_t prep_job;
  logic rr_ready;
  logic rr_done;
  logic cc_ready;
  logic cc_done;
  logic core_start;
  job_t core_job;
  logic core_ready;
  logic core_cancel;
  logic core_llr_release;

  // SC pre-screen
  logic scr_start;
  job_t scr_job;
  logic scr_ready;
  logic verdict_valid;
  verdict_t verdict;
  logic rel_valid;
  verdict_rel_t rel;

  // Channel LLR buffers
  logic llr_buf;
  logic [LLR_ADDR_W-1:0] llr_addr0;
  logic [LLR_ADDR_W-1:0] llr_addr1;
  llr_t [LLR_WORD-1:0] llr_data0;
  llr_t [LLR_WORD-1:0] llr_data1;
  logic scr_llr_buf;
  logic [SCR_RD_WORDS-1:0][LLR_ADDR_W-1:0] scr_llr_addr;
  llr_t [SCR_RD_WORDS-1:0][LLR_WORD-1:0] scr_llr_data;
  scr_conf_t [1:0] rr_conf;

  // Code tables
  logic [1:0][NMAX-1:0] cc_frozen;
  node_t [1:0][NODE_MAX-1:0] cc_nodes;
  logic [1:0][NODE_IDX_W-1:0] cc_node_count;
  logic [1:0][K_MAX-1:0][CRC_W-1:0] cc_crc_col;
  logic [1:0][K_MAX-1:0][7:0] cc_pi;
  logic [1:0][CRC_W-1:0] cc_crc_init;
  logic [1:0][NMAX-1:0] cc_flip;
  pbch_buf_t [1:0] cc_pbch;
  pc_table_t [1:0] cc_pc;

  // Results
  logic core_res_valid;
  logic core_res_ready;
  core_res_t core_res;
  logic close_valid;
  logic close_ready;
  close_t close_token;
  close_dec_t close_dec;
  logic res_cc_release;

  // Events
  event_t sched_events;
  event_t result_events;
  event_t all_events;

  assign all_events = sched_events | result_events;

  cmr_regs #(
      .UCI_EN(UCI_EN)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .i_slot_strobe(i_slot_strobe),
      .i_slot_accept(slot_accept),
      .o_active     (active_bank),
      .o_active_uci (active_uci),
      .o_generation (active_generation),
      .o_abort_req  (abort_req),
      .i_abort_busy (abort_busy),
      .i_ctx_busy   (ctx_busy),
      .i_slot_seq   (slot_seq),
      .i_events     (all_events),
      .o_irq        (o_irq)
  );

  cmr_sched #(
      .UCI_EN(UCI_EN)
  ) u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slot_strobe     (i_slot_strobe),
      .o_slot_accept     (slot_accept),
      .o_open_ctx        (open_ctx),
      .o_strobe_seq      (strobe_seq),
      .o_slot_seq        (slot_seq),
      .i_active          (active_bank),
      .i_active_uci      (active_uci),
      .i_generation      (active_generation),
      .i_abort_req       (abort_req),
      .o_ctx_cfg         (ctx_cfg),
      .o_ctx_aborted     (ctx_aborted),
      .o_ctx_busy        (ctx_busy),
      .o_abort_busy      (abort_busy),
      .i_sb_frozen       (sb_frozen),
      .i_sb_short        (sb_short),
      .i_disc_open       (disc_open),
      .i_disc_drop       (disc_drop),
      .o_prep_start      (prep_start),
      .o_prep_job        (prep_job),
      .i_rr_ready        (rr_ready),
      .i_rr_done         (rr_done),
      .i_cc_ready        (cc_ready),
      .i_cc_done         (cc_done),
      .o_scr_start       (scr_start),
      .o_scr_job         (scr_job),
      .i_scr_ready       (scr_ready),
      .i_verdict_valid   (verdict_valid),
      .i_verdict         (verdict),
      .o_verdict_valid   (rel_valid),
      .o_verdict         (rel),
      .o_core_start      (core_start),
      .o_core_job        (core_job),
      .i_core_ready      (core_ready),
      .o_core_cancel     (core_cancel),
      .i_core_res_valid  (core_res_valid),
      .i_core_llr_release(core_llr_release),
      .o_close_valid     (close_valid),
      .i_close_ready     (close_ready),
      .o_close           (close_token),
      .o_close_dec       (close_dec),
      .i_res_cc_release  (res_cc_release),
      .i_ctx_free        (ctx_free),
      .o_overrun         (overrun),
      .o_events          (sched_events)
  );

  cmr_softbit_buf u_softbit_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sb_tvalid  (i_sb_tvalid),
      .o_sb_tready  (o_sb_tready),
      .i_sb_tdata   (i_sb_tdata),
      .i_sb_tuser   (i_sb_tuser),
      .i_sb_tlast   (i_sb_tlast),
      .i_slot_strobe(i_slot_strobe),
      .i_slot_accept(slot_accept),
      .i_open_ctx   (open_ctx),
      .i_strobe_seq (strobe_seq),
      .o_frozen     (sb_frozen),
      .o_short      (sb_short),
      .o_written    (sb_written),
      .o_disc_open  (disc_open),
      .o_disc_drop  (disc_drop),
      .i_rd_start   (sb_rd_start),
      .i_rd_ctx     (sb_rd_ctx),
      .i_rd_first   (sb_rd_first),
      .i_rd_count   (sb_rd_count),
      .i_rd_cancel  (sb_rd_cancel),
      .o_rd_idle    (sb_rd_idle),
      .o_rd_valid   (sb_rd_valid),
      .i_rd_ready   (sb_rd_ready),
      .o_rd_data    (sb_rd_data),
      .o_rd_last    (sb_rd_last)
  );

  cmr_rate_recovery #(
      .UCI_EN(UCI_EN)
  ) u_rate_recovery (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (prep_start),
      .i_job         (prep_job),
      .o_ready       (rr_ready),
      .o_done        (rr_done),
      .i_ctx_aborted (ctx_aborted),
      .o_sb_rd_start (sb_rd_start),
      .o_sb_rd_ctx   (sb_rd_ctx),
      .o_sb_rd_first (sb_rd_first),
      .o_sb_rd_count (sb_rd_count),
      .o_sb_rd_cancel(sb_rd_cancel),
      .i_sb_rd_idle  (sb_rd_idle),
      .i_sb_rd_valid (sb_rd_valid),
      .o_sb_rd_ready (sb_rd_ready),
      .i_sb_rd_data  (sb_rd_data),
      .i_sb_rd_last  (sb_rd_last),
      .i_llr_buf     (llr_buf),
      .i_llr_addr0   (llr_addr0),
      .i_llr_addr1   (llr_addr1),
      .o_llr_data0   (llr_data0),
      .o_llr_data1   (llr_data1),
      .i_scr_llr_buf (scr_llr_buf),
      .i_scr_llr_addr(scr_llr_addr),
      .o_scr_llr_data(scr_llr_data),
      .o_conf        (rr_conf)
  );

  cmr_code_constructor #(
      .UCI_EN(UCI_EN)
  ) u_code_constructor (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (prep_start),
      .i_job        (prep_job),
      .o_ready      (cc_ready),
      .o_done       (cc_done),
      .i_ctx_aborted(ctx_aborted),
      .i_ctx_cfg    (ctx_cfg),
      .o_frozen     (cc_frozen),
      .o_nodes      (cc_nodes),
      .o_node_count (cc_node_count),
      .o_crc_col    (cc_crc_col),
      .o_pi         (cc_pi),
      .o_crc_init   (cc_crc_init),
      .o_flip       (cc_flip),
      .o_pbch       (cc_pbch),
      .o_pc         (cc_pc)
  );

  cmr_screen u_screen (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (scr_start),
      .i_job          (scr_job),
      .o_ready        (scr_ready),
      .i_ctx_cfg      (ctx_cfg),
      .i_ctx_aborted  (ctx_aborted),
      .o_llr_buf      (scr_llr_buf),
      .o_llr_addr     (scr_llr_addr),
      .i_llr_data     (scr_llr_data),
      .i_conf         (rr_conf),
      .i_nodes        (cc_nodes),
      .i_node_count   (cc_node_count),
      .o_verdict_valid(verdict_valid),
      .o_verdict      (verdict)
  );

  cmr_scl_core #(
      .UCI_EN(UCI_EN)
  ) u_scl_core (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (core_start),
      .i_job        (core_job),
      .o_ready      (core_ready),
      .i_ctx_cfg    (ctx_cfg),
      .i_ctx_aborted(ctx_aborted),
      .o_llr_buf    (llr_buf),
      .o_llr_addr0  (llr_addr0),
      .o_llr_addr1  (llr_addr1),
      .i_llr_data0  (llr_data0),
      .i_llr_data1  (llr_data1),
      .o_llr_release(core_llr_release),
      .i_cancel     (core_cancel),
      .i_nodes      (cc_nodes),
      .i_node_count (cc_node_count),
      .i_crc_col    (cc_crc_col),
      .i_pi         (cc_pi),
      .i_crc_init   (cc_crc_init),
      .i_flip       (cc_flip),
      .i_pc         (cc_pc),
      .o_res_valid  (core_res_valid),
      .i_res_ready  (core_res_ready),
      .o_res        (core_res)
  );

  cmr_result #(
      .UCI_EN(UCI_EN)
  ) u_result (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_close_valid  (close_valid),
      .o_close_ready  (close_ready),
      .i_close        (close_token),
      .i_close_dec    (close_dec),
      .i_core_valid   (core_res_valid),
      .o_core_ready   (core_res_ready),
      .i_core_res     (core_res),
      .i_verdict_valid(rel_valid),
      .i_verdict      (rel),
      .i_pi           (cc_pi),
      .i_pbch         (cc_pbch),
      .o_cc_release   (res_cc_release),
      .i_ctx_aborted  (ctx_aborted),
      .i_ctx_cfg      (ctx_cfg),
      .i_overrun      (overrun),
      .o_ctx_free     (ctx_free),
      .i_sb_written   (sb_written),
      .o_res_tvalid   (o_res_tvalid),
      .i_res_tready   (i_res_tready),
      .o_res_tdata    (o_res_tdata),
      .o_res_tlast    (o_res_tlast),
      .o_events       (result_events)
  );

  // cc_frozen is kept on the constructor's ports for its unit tests
  logic unused_frozen;
  assign unused_frozen = ^cc_frozen;


`ifndef SYNTHESIS
  // The result unit forms INCOMPLETE from the written length when it takes the
  // core result. By then the job's last beat has been written or its bank frozen.
  logic [BEAT_PTR_W-1:0] core_last_beat;
  assign core_last_beat = core_res.job.uci ?
      BEAT_PTR_W'(((SB_IDX_W + 1)'(core_res.job.first_sb) + (SB_IDX_W + 1)'(core_res.job.e) -
                   (SB_IDX_W + 1)'(1)) >> 3) :
      last_beat_of(
      core_res.job.cce, core_res.job.al
  );

  a_incomplete_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   core_res_valid && core_res_ready && !core_res.aborted &&
                   !ctx_aborted[core_res.job.ctx] |->
                   (core_last_beat < sb_written[core_res.job.ctx]) || sb_frozen[core_res.job.ctx]);
`endif

endmodule
