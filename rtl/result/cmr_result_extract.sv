// Output path and payload of one decoded job. The core result is taken in one
// cycle, and only the winning path (best stored metric among occupied, alive
// slots, ties to the lower slot) is kept. We then walk the constructor's pi
// table PI_PER_CYCLE entries per cycle and scatter each information bit to its
// payload position, release the code tables and hold the result until taken.
// A PBCH result takes two more cycles: the known bits are laid over the
// CRC-input bits and v' is read from them, then the first scrambling and the
// payload interleaving are undone. A job whose last soft-bit beat lies past
// its bank's written length is flagged incomplete, and such a PBCH block or
// UCI is never found. A UCI result reports the absolute metric in 16 bits. A
// cancelled core result has no occupied slot, so it goes the way of a NO_DCI,
// and so does a job that the core never started, taken from its token alone.
module cmr_result_extract
  import cmr_pkg::*;
  import cmr_pbch_pkg::*;
  import cmr_pbch_chip_pkg::*;
#(
    parameter logic UCI_EN = 1'b0,
    localparam int unsigned PAY_BEATS = REC_MAX_BEATS - 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Core result
    input  logic      i_core_valid,
    output logic      o_core_ready,
    input  core_res_t i_core_res,
    // A job that the core never started, taken with i_core_valid as an empty
    // result. The core result's fields are not read then.
    input  logic      i_token,
    input  job_t      i_token_job,

    // Code tables and slot configuration
    input  logic      [1:0][     K_MAX-1:0][7:0] i_pi,
    input  pbch_buf_t [1:0]                      i_pbch,
    input  slot_cfg_t [1:0]                      i_ctx_cfg,
    input  logic      [1:0][BEAT_PTR_W-1:0]      i_written,
    output logic                                 o_cc_release,

    // Finished result
    output logic                                o_done,
    input  logic                                i_take,
    output job_t                                o_job,
    output logic                                o_aborted,
    output logic                                o_cancelled,
    output logic                                o_found,
    output logic                                o_incomplete,
    output logic  [             3:0]            o_rnti_index,
    output rnti_t                               o_rnti,
    output logic  [METRIC_OUT_W-1:0]            o_metric,
    output logic  [       CYC_W-1:0]            o_cycles,
    output logic  [   PAY_BEATS-1:0][RES_W-1:0] o_payload,
    output logic  [      PBCH_A-1:0]            o_pbch_mask
);

  localparam int unsigned PI_PER_CYCLE = 16;
  localparam int unsigned NUM_CHUNK = (K_MAX + PI_PER_CYCLE - 1) / PI_PER_CYCLE;
  localparam int unsigned CHUNK_W = $clog2(NUM_CHUNK);
  localparam int unsigned SUM_W = OFFSET_W + 1;
  localparam int unsigned KNOWN_CNT_W = $clog2(PBCH_A + 1);
  localparam int unsigned RNTI_IDX_W = $clog2(NUM_RNTI);
  localparam logic [3:0] NO_RNTI_INDEX = 4'hF;

  // A UCI in range has at most K_MAX - 11 payload bits, more than a DCI
  localparam int unsigned UCI_PAY_MAX = K_MAX - CRC11_W;
  localparam int unsigned PAY_MAX = UCI_EN ? UCI_PAY_MAX : A_MAX;

  typedef enum logic [2:0] {
    ST_IDLE       = 3'd0,
    ST_SUM        = 3'd1,
    ST_SCATTER    = 3'd2,
    ST_KNOWN      = 3'd3,
    ST_UNSCRAMBLE = 3'd4,
    ST_DONE       = 3'd5
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // Winner of the accept cycle
  logic [LMAX-1:0] cand;
  logic [LMAX-1:0] win;
  logic [K_MAX-1:0] win_info;
  logic [PM_W-1:0] win_metric;
  rnti_mask_t win_mask;
  logic [PAY_MAX-1:0] a_mask_nxt;
  logic [PBCH_A-1:0] accept_known_pos;
  logic [PBCH_A-1:0] accept_mask;
  logic [KNOWN_CNT_W-1:0] known_count;
  k_len_t k_used_nxt;

  job_t job_r;
  logic aborted_r;
  logic cancelled_r;
  logic found_r;
  logic [CYC_W-1:0] cycles_r;
  logic [OFFSET_W-1:0] offset_r;
  logic [PM_W-1:0] metric_r;
  rnti_mask_t mask_r;
  logic [K_MAX-1:0] info_r;
  logic [PAY_MAX-1:0] a_mask_r;
  k_len_t k_used_r;
  logic [PBCH_A-1:0] pbch_mask_r;
  logic [BEAT_PTR_W-1:0] last_beat_r;

  // UCI jobs
  logic accept_uci;
  logic [BEAT_PTR_W-1:0] accept_last_beat;
  logic job_uci;
  logic [METRIC_OUT_W-1:0] metric_abs;

  // Sums of the SUM cycle
  logic [SUM_W-1:0] metric_sum;
  logic [3:0] ridx;
  logic [METRIC_OUT_W-1:0] metric_out_r;
  logic [3:0] ridx_r;
  rnti_t rnti_r;
  logic incomplete;
  logic drop_block;
  logic incomplete_r;

  // Scatter
  logic [CHUNK_W-1:0] chunk_r;
  logic [CHUNK_W-1:0] chunk_count;
  logic chunk_last;
  logic [PI_PER_CYCLE-1:0][7:0] pi_chunk;
  logic [PI_PER_CYCLE-1:0] k_ok;
  logic [PAY_MAX-1:0][PI_PER_CYCLE-1:0] hit;
  logic [PAY_MAX-1:0] place;
  logic [PAY_MAX-1:0] payload_r;
  logic release_r;

  // PBCH restore
  pbch_buf_t job_pbch;
  logic [PBCH_A-1:0] crc_in;
  logic [1:0] vprime_nxt;
  logic [1:0] vprime_r;
  logic scr_sel;
  logic [PBCH_A-1:0] chip;
  logic [PBCH_A-1:0] unscrambled;
  logic [PBCH_A-1:0] pbch_payload;

  logic accept;
  logic core_accept;
  job_t accept_job;

  assign accept = (state_r == ST_IDLE) && i_core_valid;
  assign core_accept = accept && !i_token;

  // The token's job is picked after the path selection, so that the selection
  // still starts from the core result's registers
  assign accept_job = i_token ? i_token_job : i_core_res.job;

  // Path selection, slot s wins over t on a smaller metric or on a tie with s < t
  always_comb begin
    cand = i_core_res.occupied & i_core_res.alive;
    for (int s = 0; s < LMAX; s++) begin
      win[s] = cand[s];
      for (int t = 0; t < LMAX; t++) begin
        if (t < s) begin
          if (cand[t] && (i_core_res.metric[t] <= i_core_res.metric[s])) win[s] = 1'b0;
        end else if (t > s) begin
          if (cand[t] && (i_core_res.metric[t] < i_core_res.metric[s])) win[s] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    win_info   = '0;
    win_metric = '0;
    win_mask   = '0;
    for (int s = 0; s < LMAX; s++) begin
      if (win[s]) begin
        win_info   = win_info | i_core_res.info[s];
        win_metric = win_metric | i_core_res.metric[s];
        win_mask   = win_mask | i_core_res.rnti_mask[s];
      end
    end
  end

  // Payload positions to fill and decided bits to read. A PBCH path decides
  // only the bits that are not known, so its pi table is that much shorter.
  assign accept_known_pos = i_pbch[i_core_res.job.buf_sel].known_pos;
  assign accept_mask = i_pbch[i_core_res.job.buf_sel].mask;

  always_comb begin
    known_count = '0;
    for (int m = 0; m < PBCH_A; m++) begin
      known_count = known_count + KNOWN_CNT_W'(accept_known_pos[m]);
    end
    for (int i = 0; i < PAY_MAX; i++) begin
      a_mask_nxt[i] = (i < int'(i_core_res.job.a));
      if (i_core_res.job.pbch && (i < PBCH_A)) a_mask_nxt[i] = !accept_known_pos[i];
    end
    if (i_core_res.job.pbch) k_used_nxt = i_core_res.job.k - k_len_t'(known_count);
    else k_used_nxt = i_core_res.job.k;
  end

  // Metric and RNTI index
  assign metric_sum = SUM_W'(offset_r) + SUM_W'(metric_r);

  always_comb begin
    ridx = NO_RNTI_INDEX;
    for (int r = NUM_RNTI - 1; r >= 0; r--) begin
      if (mask_r[r]) ridx = 4'(r);
    end
  end

  // UCI last beat and absolute metric
  if (UCI_EN) begin : g_uci
    logic [SB_IDX_W:0] uci_last_sb;

    assign accept_uci = i_core_res.job.uci && !i_token;
    assign uci_last_sb = (SB_IDX_W + 1)'(i_core_res.job.first_sb) +
        (SB_IDX_W + 1)'(i_core_res.job.e) - (SB_IDX_W + 1)'(1);
    assign job_uci = job_r.uci;

    // offset holds the sum that metric_base saturates, so sat16(offset + metric)
    // equals sat16(metric_base + metric) and needs no second adder
    assign metric_abs = (metric_sum[SUM_W-1:METRIC_ABS_W] != '0) ? METRIC_OUT_W'({METRIC_ABS_W{1'b1}}) :
        METRIC_OUT_W'(metric_sum[METRIC_ABS_W-1:0]);

    always_comb begin
      accept_last_beat = last_beat_of(accept_job.cce, accept_job.al);
      if (accept_uci) accept_last_beat = BEAT_PTR_W'(uci_last_sb >> 3);
    end
  end else begin : g_no_uci
    assign accept_uci = 1'b0;
    assign job_uci = 1'b0;
    assign metric_abs = '0;
    assign accept_last_beat = last_beat_of(accept_job.cce, accept_job.al);
  end

  // Incomplete soft bits. The job's soft bits have all been read by now, so its
  // bank's length already covers its last beat or is frozen.
  assign incomplete = (last_beat_r >= i_written[job_r.ctx]);
  assign drop_block = (job_r.pbch || job_uci) && incomplete;

  // pi entries of the current chunk
  always_comb begin
    for (int j = 0; j < PI_PER_CYCLE; j++) begin
      pi_chunk[j] = '0;
      k_ok[j] = 1'b0;
      for (int c = 0; c < NUM_CHUNK; c++) begin
        if ((chunk_r == CHUNK_W'(c)) && (c * PI_PER_CYCLE + j < K_MAX)) begin
          pi_chunk[j] = i_pi[job_r.buf_sel][c*PI_PER_CYCLE+j];
          k_ok[j] = ((c * PI_PER_CYCLE + j) < int'(k_used_r));
        end
      end
    end
  end

  // Payload bit i takes information bit k when pi[k] = i
  always_comb begin
    for (int i = 0; i < PAY_MAX; i++) begin
      for (int j = 0; j < PI_PER_CYCLE; j++) begin
        hit[i][j] = k_ok[j] && (pi_chunk[j] == 8'(i));
      end
      place[i] = a_mask_r[i] && |(hit[i] & info_r[PI_PER_CYCLE-1:0]);
    end
  end

  // Chunks for the decided bits
  assign chunk_count = CHUNK_W'((int'(k_used_r) + PI_PER_CYCLE - 1) / PI_PER_CYCLE);
  assign chunk_last = (chunk_r + 1'b1 >= chunk_count);

  // Known bits over the CRC-input bits, and v' from the unscrambled a_25, a_26
  assign job_pbch = i_pbch[job_r.buf_sel];

  always_comb begin
    crc_in = payload_r[PBCH_A-1:0] | (job_pbch.known_bits & job_pbch.known_pos);
    vprime_nxt = {
      crc_in[PBCH_G_PERM[PBCH_SFN_THIRD_LSB]], crc_in[PBCH_G_PERM[PBCH_SFN_SECOND_LSB]]
    };
  end

  // First descrambling on the registered v'
  assign scr_sel = (job_pbch.lmax == LMAX_64);

  always_comb begin
    for (int m = 0; m < PBCH_A; m++) begin
      chip[m] = scrambling_chip(job_pbch.chips, scr_sel, vprime_r, PBCH_POS_W'(m));
    end
    unscrambled = payload_r[PBCH_A-1:0] ^ chip;
    for (int i = 0; i < PBCH_A; i++) pbch_payload[i] = unscrambled[PBCH_G_PERM[i]];
  end

  // Sequence
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: if (i_core_valid) state_nxt = ST_SUM;
      ST_SUM: state_nxt = (found_r && !drop_block) ? ST_SCATTER : ST_DONE;
      ST_SCATTER: if (chunk_last) state_nxt = job_r.pbch ? ST_KNOWN : ST_DONE;
      ST_KNOWN: state_nxt = ST_UNSCRAMBLE;
      ST_UNSCRAMBLE: state_nxt = ST_DONE;
      ST_DONE: if (i_take) state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      release_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      release_r <= (state_r != ST_DONE) && (state_nxt == ST_DONE);
    end
  end

  // Datapath
  always_ff @(posedge i_clk) begin
    if (accept) begin
      job_r <= accept_job;
      aborted_r <= i_core_res.aborted && !i_token;
      cancelled_r <= i_core_res.cancelled || i_token;
      found_r <= !i_core_res.aborted && |cand && !i_token;
      cycles_r <= i_token ? '0 : i_core_res.cycles;
      offset_r <= i_core_res.offset;
      metric_r <= win_metric;
      mask_r <= win_mask;
      info_r <= win_info;
      a_mask_r <= a_mask_nxt;
      k_used_r <= k_used_nxt;
      pbch_mask_r <= (i_core_res.job.pbch && !i_token) ? accept_mask : '0;
      last_beat_r <= accept_last_beat;
      payload_r <= '0;
      chunk_r <= '0;
    end
    if (state_r == ST_SUM) begin
      if (job_uci) metric_out_r <= metric_abs;
      else
        metric_out_r <= metric_sum[SUM_W-1:METRIC_OUT_W] != '0 ? '1 : metric_sum[METRIC_OUT_W-1:0];
      ridx_r <= ridx;
      rnti_r <= i_ctx_cfg[job_r.ctx].rnti[ridx[RNTI_IDX_W-1:0]];
      incomplete_r <= incomplete && !aborted_r;
      if (drop_block) found_r <= 1'b0;
    end
    if (state_r == ST_SCATTER) begin
      payload_r <= payload_r | place;
      info_r <= info_r >> PI_PER_CYCLE;
      chunk_r <= chunk_r + 1'b1;
    end
    if (state_r == ST_KNOWN) begin
      payload_r[PBCH_A-1:0] <= crc_in;
      vprime_r <= vprime_nxt;
    end
    if (state_r == ST_UNSCRAMBLE) payload_r[PBCH_A-1:0] <= pbch_payload;
  end

  // Outputs
  assign o_core_ready = (state_r == ST_IDLE);
  assign o_cc_release = release_r;
  assign o_done = (state_r == ST_DONE);
  assign o_job = job_r;
  assign o_aborted = aborted_r;
  assign o_cancelled = cancelled_r;
  assign o_found = found_r;
  assign o_incomplete = incomplete_r;
  assign o_rnti_index = ridx_r;
  assign o_rnti = rnti_r;
  assign o_metric = metric_out_r;
  assign o_cycles = cycles_r;
  assign o_pbch_mask = pbch_mask_r;

  // Payload bit a_i goes to beat i/64, bit 63 - i mod 64
  always_comb begin
    o_payload = '0;
    for (int i = 0; i < PAY_MAX; i++) begin
      o_payload[i/RES_W][RES_W-1-(i%RES_W)] = payload_r[i];
    end
  end

  // Fields of the core result that selection does not use, and the mask that
  // is read at accept
  logic unused_core;
  assign unused_core = ^{i_core_res.early_term, job_pbch.mask, i_core_res.metric_base, accept_uci};

`ifndef SYNTHESIS
  logic [PAY_MAX-1:0] written_r;
  logic [PAY_MAX-1:0] written_now;
  logic [PI_PER_CYCLE-1:0] pi_in_range;
  logic [PBCH_A-1:0] mask_through_g;

  always_comb begin
    for (int i = 0; i < PAY_MAX; i++) written_now[i] = a_mask_r[i] && |hit[i];
    for (int j = 0; j < PI_PER_CYCLE; j++) pi_in_range[j] = !k_ok[j] || (pi_chunk[j] < job_r.k);
    mask_through_g = '0;
    for (int i = 0; i < PBCH_A; i++) mask_through_g[PBCH_G_PERM[i]] = accept_mask[i];
  end

  always_ff @(posedge i_clk) begin
    if (accept) written_r <= '0;
    else if (state_r == ST_SCATTER) written_r <= written_r | written_now;
  end

  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> $onehot0(win));
  a_winner_has_rnti :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   core_accept && |cand |-> (win_mask != '0));
  a_pi_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_SCATTER |-> &pi_in_range);
  a_pi_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_SCATTER |-> (written_r & written_now) == '0);
  a_payload_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_SCATTER && chunk_last |=> (written_r == a_mask_r));
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cc_release |-> o_done);
  a_pbch_known_is_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   core_accept && i_core_res.job.pbch |-> (accept_known_pos == mask_through_g));
  a_pbch_bits_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   core_accept && i_core_res.job.pbch |->
                   (i_pbch[i_core_res.job.buf_sel].known_bits & ~accept_known_pos) == '0);
  a_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && !accept_uci |=>
                   (8 * int'(last_beat_r) <= 108 * (int'(job_r.cce) + (1 << job_r.al)) - 1)
                   && (108 * (int'(job_r.cce) + (1 << job_r.al)) - 1 < 8 * int'(last_beat_r) + 8));
  a_uci_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && accept_uci |=>
                   (8 * int'(last_beat_r) <= int'(job_r.first_sb) + int'(job_r.e) - 1)
                   && (int'(job_r.first_sb) + int'(job_r.e) - 1 < 8 * int'(last_beat_r) + 8));
  a_incomplete_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DONE |-> (incomplete_r == (incomplete && !aborted_r)));
  a_incomplete_block_not_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DONE && job_r.pbch && incomplete_r |-> !found_r);
  a_token_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && i_token |-> !i_token_job.pbch && !i_token_job.uci);
  a_uci_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && accept_uci |-> !i_core_res.job.out_of_range &&
                   (i_core_res.job.a <= pay_len_t'(PAY_MAX)) && !i_core_res.job.pbch);
  a_uci_metric_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && accept_uci && !i_core_res.aborted |->
                   i_core_res.metric_base == ((i_core_res.offset >> METRIC_ABS_W) != '0 ?
                   {METRIC_ABS_W{1'b1}} : i_core_res.offset[METRIC_ABS_W-1:0]));
  a_incomplete_uci_not_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DONE && job_uci && incomplete_r |-> !found_r);
  a_pbch_buffer_lmax :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   core_accept && i_core_res.job.pbch |->
                   (i_pbch[i_core_res.job.buf_sel].lmax == i_ctx_cfg[i_core_res.job.ctx].pbch.lmax));
`endif

endmodule
