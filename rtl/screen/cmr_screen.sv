// SC pre-screen. It decodes a DCI job with one path over the job's node list
// and rejects the job when 256 P > T M. A beat goes through three stages: the
// walk plans it, the operands are read from the channel buffer or the LLR
// memory with the partial sums, and 16 PEs write the child's LLRs back and
// pass a node's own LLRs to the leaf unit, which keeps P. T times M is formed
// while the job runs, so the verdict is one compare after the last penalty.
module cmr_screen
  import cmr_pkg::*;
  import cmr_screen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic            i_start,
    input  job_t            i_job,
    output logic            o_ready,
    input  slot_cfg_t [1:0] i_ctx_cfg,
    input  logic      [1:0] i_ctx_aborted,

    // Channel LLR buffers, the screen's own read port
    output logic                                         o_llr_buf,
    output logic      [SCR_RD_WORDS-1:0][LLR_ADDR_W-1:0] o_llr_addr,
    input  llr_t      [SCR_RD_WORDS-1:0][  LLR_WORD-1:0] i_llr_data,
    input  scr_conf_t [             1:0]                 i_conf,

    // Code tables
    input node_t [1:0][  NODE_MAX-1:0] i_nodes,
    input logic  [1:0][NODE_IDX_W-1:0] i_node_count,

    // Verdict
    output logic     o_verdict_valid,
    output verdict_t o_verdict
);

  localparam int unsigned HALF_WORDS = SCR_RD_WORDS / 2;

  // Job
  logic start;
  logic busy_r;
  // Only the token fields of the verdict, the buffer and N are read
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  scr_thr_t thr_r;
  scr_conf_t conf_r;
  logic [SCR_PROD_W-1:0] limit_r;
  logic abort_r;
  logic finish;
  logic flush;

  // Beat pipeline
  scr_beat_t plan_beat;
  scr_beat_t read_r;
  scr_beat_t exec_r;
  logic [SCR_RD_WORDS-1:0][LLR_ADDR_W-1:0] llr_addr_r;
  scr_word_t mem_lo;
  scr_word_t mem_hi;
  scr_word_t chan_lo;
  scr_word_t chan_hi;
  logic [SCR_PE-1:0] psum_beta;
  scr_word_t operand_lo_r;
  scr_word_t operand_hi_r;
  logic [SCR_PE-1:0] operand_beta_r;
  scr_word_t pe_out;

  // Leaf unit
  logic beta_next;
  logic combine;
  logic [SCR_LEAF_MAX-1:0] leaf_beta;
  logic [SCR_STAGE_W-1:0] leaf_stage;
  logic [NLOG_MAX-1:0] leaf_start;
  scr_metric_t p;
  logic p_done;

  // Verdict
  logic verdict_valid_r;
  verdict_t verdict_r;

  assign start   = i_start && !busy_r;
  assign finish  = busy_r && (abort_r || p_done);
  assign flush   = finish;
  assign o_ready = !busy_r;

  // Job, threshold and confidence sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      if (start) busy_r <= 1'b1;
      else if (finish) busy_r <= 1'b0;
      abort_r <= busy_r && !finish && i_ctx_aborted[job_r.ctx];
    end
  end

  // AL codes past 16 never reach the screen. They read the largest
  // threshold so that the table read stays inside its five entries.
  scr_thr_t thr_in;
  assign thr_in = (i_job.al < al_code_t'(NUM_AL)) ?
      i_ctx_cfg[i_job.ctx].glob.screen_thr[i_job.al[2:0]] : '1;

  always_ff @(posedge i_clk) begin
    if (start) begin
      job_r  <= i_job;
      thr_r  <= thr_in;
      conf_r <= i_conf[i_job.buf_sel];
    end
    limit_r <= SCR_PROD_W'(thr_r) * SCR_PROD_W'(conf_r);
  end

  cmr_screen_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (start),
      .i_buf       (i_job.buf_sel),
      .i_n_log     (i_job.n_log),
      .i_flush     (flush),
      .i_nodes     (i_nodes),
      .i_node_count(i_node_count),
      .i_beta_next (beta_next),
      .o_beat      (plan_beat)
  );

  // Read stage: channel words of a root beat, lower half then upper half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) read_r <= '0;
    else read_r <= plan_beat;
  end

  always_ff @(posedge i_clk) begin
    if (plan_beat.valid && plan_beat.root) begin
      for (int w = 0; w < HALF_WORDS; w++) begin
        llr_addr_r[w] <= LLR_ADDR_W'(HALF_WORDS * plan_beat.beat + w);
        llr_addr_r[HALF_WORDS+w] <= LLR_ADDR_W'((1 << (job_r.n_log - 4)) +
                                                HALF_WORDS * plan_beat.beat + w);
      end
    end
  end

  assign o_llr_buf  = job_r.buf_sel;
  assign o_llr_addr = llr_addr_r;

  // A channel LLR of -128 is taken as -127
  always_comb begin
    for (int w = 0; w < HALF_WORDS; w++) begin
      for (int lane = 0; lane < LLR_WORD; lane++) begin
        llr_t lo;
        llr_t hi;
        lo = i_llr_data[w][lane];
        hi = i_llr_data[HALF_WORDS+w][lane];
        chan_lo[LLR_WORD*w+lane] = (lo == llr_t'(-LLR_MAX - 1)) ? -llr_t'(LLR_MAX) : lo;
        chan_hi[LLR_WORD*w+lane] = (hi == llr_t'(-LLR_MAX - 1)) ? -llr_t'(LLR_MAX) : hi;
      end
    end
  end

  cmr_screen_llr_mem u_llr_mem (
      .i_clk     (i_clk),
      .i_wr_en   (exec_r.valid),
      .i_wr_stage(exec_r.stage),
      .i_wr_beat (exec_r.beat),
      .i_wr_data (pe_out),
      .i_rd_stage(read_r.stage),
      .i_rd_beat (read_r.beat),
      .o_lo      (mem_lo),
      .o_hi      (mem_hi)
  );

  cmr_screen_psum u_psum (
      .i_clk       (i_clk),
      .i_combine   (combine),
      .i_leaf_beta (leaf_beta),
      .i_leaf_stage(leaf_stage),
      .i_leaf_start(leaf_start),
      .i_rd_stage  (read_r.stage),
      .i_rd_beat   (read_r.beat),
      .o_beta      (psum_beta)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) exec_r <= '0;
    else exec_r <= read_r;
  end

  always_ff @(posedge i_clk) begin
    if (read_r.valid) begin
      operand_lo_r   <= read_r.root ? chan_lo : mem_lo;
      operand_hi_r   <= read_r.root ? chan_hi : mem_hi;
      operand_beta_r <= psum_beta;
    end
  end

  // Execute stage
  cmr_screen_pe u_pe (
      .i_is_g(exec_r.is_g),
      .i_lo  (operand_lo_r),
      .i_hi  (operand_hi_r),
      .i_beta(operand_beta_r),
      .o_out (pe_out)
  );

  cmr_screen_leaf u_leaf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (start || flush),
      .i_beat      (exec_r),
      .i_alpha     (pe_out),
      .o_beta_next (beta_next),
      .o_combine   (combine),
      .o_leaf_beta (leaf_beta),
      .o_leaf_stage(leaf_stage),
      .o_leaf_start(leaf_start),
      .o_p         (p),
      .o_done      (p_done)
  );

  // Verdict; an aborted job passes with P and M of zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) verdict_valid_r <= 1'b0;
    else verdict_valid_r <= finish;
  end

  always_ff @(posedge i_clk) begin
    if (finish) begin
      verdict_r.ctx <= job_r.ctx;
      verdict_r.job <= job_r.job;
      verdict_r.reject <= !abort_r && ({p, 8'h00} > limit_r);
      verdict_r.p <= abort_r ? '0 : p;
      verdict_r.m <= abort_r ? '0 : conf_r;
    end
  end

  assign o_verdict_valid = verdict_valid_r;
  assign o_verdict = verdict_r;

`ifndef SYNTHESIS
  // Starts only when free
  a_start_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_ready)
  else $error("screen started while busy");

  // Every job ends with one verdict, within the longest job
  int unsigned busy_cycles;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy_r) busy_cycles <= 0;
    else busy_cycles <= busy_cycles + 1;
  end

  a_job_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_cycles < SCR_JOB_CYCLES_MAX)
  else $error("screen job without its verdict");

  a_verdict_ends_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_verdict_valid == $fell(
      busy_r
  ))
  else $error("verdict without the end of a job");

  a_verdict_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_verdict_valid |=> !o_verdict_valid)
  else $error("verdict held for two cycles");

  // The screen's jobs are DCI jobs
  a_dci_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> !i_job.pbch && !i_job.uci && (i_job.al < al_code_t'(NUM_AL)) &&
      (i_job.n_log >= n_log_t'(NLOG_MIN)) && (i_job.n_log <= n_log_t'(NLOG_MAX)))
  else $error("screen job that is not a DCI job");

  // A beat reads the channel only at the root
  a_root_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_r.valid |-> (read_r.root == (read_r.stage == SCR_STAGE_W'(job_r.n_log) - 4'd1)))
  else $error("root beat below the top stage");
`endif

endmodule
