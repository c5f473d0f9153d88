// Rate recovery of one job at a time into one of two channel LLR buffers. The
// job's E soft bits stream in from the soft-bit buffer at eight per cycle, are
// descrambled and clamped, and each lane is added with saturation into the LLR
// of its mother-code position. Positions follow counters over the interleaved
// sequence, and for N of 256 and 512 every interleaved word maps to one
// natural-order word, so the deinterleaving costs nothing. Smaller codes are
// built in interleaved order and deinterleaved in one extra cycle. With
// UCI_EN a UCI job's soft bits first pass the staging memory, which undoes the
// channel interleaver and hands them over in e order. The buffers also give
// the screen a read port and the confidence sum M of each buffer.
module cmr_rate_recovery
  import cmr_pkg::*;
  import cmr_const_pkg::*;
#(
    parameter bit UCI_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job token
    input  logic       i_start,
    input  job_t       i_job,
    output logic       o_ready,
    output logic       o_done,
    input  logic [1:0] i_ctx_aborted,

    // Soft-bit read stream
    output logic                     o_sb_rd_start,
    output logic                     o_sb_rd_ctx,
    output logic   [   SB_IDX_W-1:0] o_sb_rd_first,
    output e_len_t                   o_sb_rd_count,
    output logic                     o_sb_rd_cancel,
    input  logic                     i_sb_rd_idle,
    input  logic                     i_sb_rd_valid,
    output logic                     o_sb_rd_ready,
    input  ch_sb_t [SB_PER_BEAT-1:0] i_sb_rd_data,
    input  logic                     i_sb_rd_last,

    // Channel LLR buffer read ports
    input  logic                  i_llr_buf,
    input  logic [LLR_ADDR_W-1:0] i_llr_addr0,
    input  logic [LLR_ADDR_W-1:0] i_llr_addr1,
    output llr_t [  LLR_WORD-1:0] o_llr_data0,
    output llr_t [  LLR_WORD-1:0] o_llr_data1,

    // Screen read port and confidence sums of the two buffers
    input  logic                                         i_scr_llr_buf,
    input  logic      [SCR_RD_WORDS-1:0][LLR_ADDR_W-1:0] i_scr_llr_addr,
    output llr_t      [SCR_RD_WORDS-1:0][  LLR_WORD-1:0] o_scr_llr_data,
    output scr_conf_t [             1:0]                 o_conf
);

  typedef enum logic [2:0] {
    ST_IDLE = 3'd0,
    ST_INIT = 3'd1,
    ST_RUN  = 3'd2,
    ST_TAIL = 3'd3,
    ST_PERM = 3'd4
  } state_e;

  localparam int unsigned POS_W = NLOG_MAX;
  localparam int unsigned LANE_W = $clog2(SB_PER_BEAT);
  localparam int unsigned YWORD_W = POS_W - LANE_W;
  localparam int unsigned N_W = NLOG_MAX + 1;
  localparam int unsigned PROD_W = 16;
  localparam n_log_t NLOG_FOLD = n_log_t'(8);
  localparam ch_sb_t CH_MIN = ch_sb_t'(-(1 << (CH_W - 1)));
  localparam ch_sb_t CH_CLAMP = ch_sb_t'(-((1 << (CH_W - 1)) - 1));

  state_e state_r;
  state_e state_nxt;
  logic done_r;

  // Job
  logic ctx_r;
  logic sel_r;
  n_log_t n_log_r;
  e_len_t e_r;
  logic [SB_IDX_W-1:0] first_r;
  logic shorten_r;
  logic [POS_W-1:0] ypos_r;
  e_len_t left_r;

  // Mode and offset of a new job
  logic [N_W-1:0] code_len;
  logic repeat_mode;
  logic puncture_mode;
  logic [PROD_W-1:0] k_x16;
  logic [PROD_W-1:0] e_x7;
  logic [POS_W-1:0] start_pos;

  assign code_len = N_W'(1) << i_job.n_log;
  assign repeat_mode = (PROD_W'(i_job.e) >= PROD_W'(code_len));
  assign k_x16 = PROD_W'(i_job.k) << 4;
  assign e_x7 = (PROD_W'(i_job.e) << 3) - PROD_W'(i_job.e);
  assign puncture_mode = !repeat_mode && (k_x16 <= e_x7);
  assign start_pos = puncture_mode ? POS_W'(code_len - N_W'(i_job.e)) : '0;

  // Soft bits of the job, from the read stream or from the staging memory
  logic uci_start;
  logic uci_r;
  logic beat_valid;
  logic beat_last;
  ch_sb_t [SB_PER_BEAT-1:0] beat_data;
  logic stage_in_ready;
  logic stage_out_valid;
  logic stage_out_last;
  ch_sb_t [SB_PER_BEAT-1:0] stage_out_data;

  assign beat_valid = uci_r ? stage_out_valid : i_sb_rd_valid;
  assign beat_last  = uci_r ? stage_out_last : i_sb_rd_last;
  assign beat_data  = uci_r ? stage_out_data : i_sb_rd_data;

  // Control
  logic accept;
  logic aborted;

  assign accept  = (state_r == ST_RUN) && beat_valid;
  assign aborted = i_ctx_aborted[ctx_r];

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: if (i_start) state_nxt = ST_INIT;
      ST_INIT: state_nxt = ST_RUN;
      ST_RUN: begin
        if (accept && beat_last) state_nxt = ST_TAIL;
        else if (aborted) state_nxt = ST_IDLE;
      end
      ST_TAIL: state_nxt = (n_log_r < NLOG_FOLD) ? ST_PERM : ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= (state_r != ST_IDLE) && (state_nxt == ST_IDLE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= 1'b0;
      sel_r <= 1'b0;
      n_log_r <= n_log_t'(NLOG_MAX);
      e_r <= '0;
      first_r <= '0;
      shorten_r <= 1'b0;
      ypos_r <= '0;
      left_r <= '0;
    end else if (state_r == ST_IDLE) begin
      if (i_start) begin
        ctx_r <= i_job.ctx;
        sel_r <= i_job.buf_sel;
        n_log_r <= i_job.n_log;
        e_r <= i_job.e;
        first_r <= uci_start ? i_job.first_sb : SB_IDX_W'(i_job.cce) * SB_IDX_W'(SB_PER_CCE);
        shorten_r <= !repeat_mode && !puncture_mode;
        ypos_r <= start_pos;
        left_r <= i_job.e;
      end
    end else if (accept) begin
      ypos_r <= (ypos_r + POS_W'(SB_PER_BEAT)) & POS_W'((N_W'(1) << n_log_r) - N_W'(1));
      left_r <= (left_r > e_len_t'(SB_PER_BEAT)) ? left_r - e_len_t'(SB_PER_BEAT) : '0;
    end
  end

  assign o_ready = (state_r == ST_IDLE);
  assign o_done = done_r;
  assign o_sb_rd_start = (state_r == ST_INIT);
  assign o_sb_rd_ctx = ctx_r;
  assign o_sb_rd_first = first_r;
  assign o_sb_rd_count = e_r;
  assign o_sb_rd_cancel = (state_r == ST_RUN) && aborted && !(accept && beat_last);
  assign o_sb_rd_ready = (state_r == ST_RUN) && (!uci_r || stage_in_ready);

  // Staging memory of UCI jobs
  if (UCI_EN) begin : g_uci
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) uci_r <= 1'b0;
      else if ((state_r == ST_IDLE) && i_start) uci_r <= i_job.uci;
    end

    assign uci_start = i_job.uci;

    cmr_rate_staging u_staging (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    ((state_r == ST_IDLE) && i_start && i_job.uci),
        .i_e        (i_job.e),
        .i_flush    (uci_r && (state_r == ST_RUN) && (state_nxt == ST_IDLE)),
        .i_in_valid (uci_r && (state_r == ST_RUN) && i_sb_rd_valid),
        .o_in_ready (stage_in_ready),
        .i_in_data  (i_sb_rd_data),
        .o_out_valid(stage_out_valid),
        .o_out_data (stage_out_data),
        .o_out_last (stage_out_last)
    );
  end else begin : g_no_uci
    assign uci_r = 1'b0;
    assign uci_start = 1'b0;
    assign stage_in_ready = 1'b0;
    assign stage_out_valid = 1'b0;
    assign stage_out_last = 1'b0;
    assign stage_out_data = '0;
  end

  // Descrambling
  logic [SB_PER_BEAT-1:0] chips;

  cmr_rate_gold u_gold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load ((state_r == ST_IDLE) && i_start),
      .i_cinit(i_job.cinit),
      .i_pbch (i_job.pbch),
      .i_v    (i_job.v),
      .i_step (accept),
      .o_chips(chips)
  );

  // Clamp, and negate unless the job is a UCI, which arrives descrambled
  ch_sb_t [SB_PER_BEAT-1:0] value;

  for (genvar lane = 0; lane < SB_PER_BEAT; lane++) begin : g_value
    ch_sb_t clamped;
    assign clamped = (beat_data[lane] == CH_MIN) ? CH_CLAMP : beat_data[lane];
    assign value[lane] = (chips[lane] && !uci_r) ? -clamped : clamped;
  end

  // Lane targets: lanes before the rotation spill into the next interleaved word
  logic [LANE_W-1:0] rotation;
  logic [LLR_WORD-1:0] rotation_mask;
  logic [YWORD_W-1:0] yword;
  logic [YWORD_W-1:0] yword_next;
  logic [LLR_WORD-1:0][LLR_ADDR_W-1:0] lane_addr;
  logic [LLR_WORD-1:0] lane_en;
  ch_sb_t [LLR_WORD-1:0] lane_value;

  function automatic logic [LLR_ADDR_W-1:0] natural_word(logic [YWORD_W-1:0] word, n_log_t n_log);
    if (n_log == n_log_t'(9)) return {CMR_SBI_PERM[word[YWORD_W-1:1]], word[0]};
    else if (n_log == n_log_t'(8)) return {1'b0, CMR_SBI_PERM[word[YWORD_W-2:0]]};
    else return word;
  endfunction

  assign rotation = ypos_r[LANE_W-1:0];
  assign rotation_mask = {LLR_WORD{1'b1}} << rotation;
  assign yword = ypos_r[POS_W-1:LANE_W];
  assign yword_next = (yword + YWORD_W'(1)) & YWORD_W'(((N_W'(1) << n_log_r) >> LANE_W) - N_W'(1));

  for (genvar lane = 0; lane < LLR_WORD; lane++) begin : g_lane
    logic [LANE_W-1:0] source;
    assign source = LANE_W'(lane) - rotation;
    assign lane_value[lane] = value[source];
    assign lane_en[lane] = (e_len_t'(source) < left_r);
    assign lane_addr[lane] = natural_word(rotation_mask[lane] ? yword : yword_next, n_log_r);
  end

  logic acc_valid_r;
  logic [LLR_WORD-1:0] acc_en_r;
  logic [LLR_WORD-1:0][LLR_ADDR_W-1:0] acc_addr_r;
  ch_sb_t [LLR_WORD-1:0] acc_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
      acc_en_r <= '0;
    end else begin
      acc_valid_r <= accept;
      acc_en_r <= lane_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      acc_addr_r  <= lane_addr;
      acc_value_r <= lane_value;
    end
  end

  // Fill pattern: shortened positions are the interleaved positions from E on
  logic [YWORD_W-1:0] e_word;
  logic [LANE_W-1:0] e_lane;
  logic [LLR_WORDS-1:0][LLR_WORD-1:0] short_y;
  logic [LLR_WORDS-1:0][LLR_WORD-1:0] fill;
  logic e_high;
  logic [LLR_WORDS-1:0] word_above;
  logic [LLR_WORDS-1:0] word_at;
  logic [LLR_WORD-1:0] lane_from;

  assign e_word = YWORD_W'(e_r >> LANE_W);
  assign e_lane = e_r[LANE_W-1:0];
  assign e_high = (e_r >= e_len_t'(NMAX));
  assign word_above = LLR_WORDS'({(LLR_WORDS + 1) {1'b1}} << ((YWORD_W + 1)'(e_word) + 1'b1));
  assign word_at = LLR_WORDS'(1) << e_word;
  assign lane_from = {LLR_WORD{1'b1}} << e_lane;

  for (genvar word = 0; word < LLR_WORDS; word++) begin : g_fill
    localparam int unsigned YWORD9 = 2 * int'(CMR_SBI_INV[word/2]) + (word % 2);
    localparam int unsigned YWORD8 = (word < 32) ? int'(CMR_SBI_INV[word%32]) : word;
    for (genvar lane = 0; lane < LLR_WORD; lane++) begin : g_lane
      assign short_y[word][lane] = shorten_r && !e_high &&
          (word_above[word] || (word_at[word] && lane_from[lane]));
    end
    always_comb begin
      if (n_log_r == n_log_t'(9)) fill[word] = short_y[YWORD9];
      else if (n_log_r == n_log_t'(8)) fill[word] = short_y[YWORD8];
      else fill[word] = short_y[word];
    end
  end

  cmr_rate_llr_buf u_llr_buf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sel       (sel_r),
      .i_n_log     (n_log_r),
      .i_init      (state_r == ST_INIT),
      .i_fill      (fill),
      .i_acc_valid (acc_valid_r),
      .i_acc_en    (acc_en_r),
      .i_acc_addr  (acc_addr_r),
      .i_acc_value (acc_value_r),
      .i_next_valid(accept),
      .i_next_addr (lane_addr),
      .i_permute   (state_r == ST_PERM),
      .i_rd_buf    (i_llr_buf),
      .i_rd_addr0  (i_llr_addr0),
      .i_rd_addr1  (i_llr_addr1),
      .o_rd_data0  (o_llr_data0),
      .o_rd_data1  (o_llr_data1),
      .i_scr_buf   (i_scr_llr_buf),
      .i_scr_addr  (i_scr_llr_addr),
      .o_scr_data  (o_scr_llr_data),
      .o_conf      (o_conf)
  );

  // Only the candidate and code fields of the token matter here
  logic unused_job;
  assign unused_job = ^{i_job.job, i_job.desc, i_job.css, i_job.al, i_job.size_idx, i_job.a,
                        i_job.rnti_mask, i_job.list_code, i_job.et_en, i_job.uci, i_job.first_sb,
                        i_job.crc_kind, i_job.n_pc, i_job.n_pc_wm, i_job.out_of_range,
                        i_job.uci_a, i_job.screen};

  // Assertions
  a_start_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_ready);
  a_read_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sb_rd_start |-> i_sb_rd_idle);
  a_job_code_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (i_job.n_log >= n_log_t'(NLOG_MIN)) && (i_job.n_log <= n_log_t'(NLOG_MAX))
      && (i_job.e != '0) && (i_job.e <= e_len_t'(uci_start ? UCI_E_MAX : E_MAX)));
  a_last_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (beat_last == (left_r <= e_len_t'(SB_PER_BEAT))));
  a_done_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> !o_done);
  a_pbch_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_job.pbch |-> (i_job.e == e_len_t'(PBCH_E))
      && (i_job.n_log == n_log_t'(PBCH_NLOG)) && (i_job.k == k_len_t'(PBCH_K)));

endmodule
