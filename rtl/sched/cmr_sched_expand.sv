// Expansion of the active descriptors into the job list of a slot context.
// One descriptor enters per cycle, CSS descriptors in the first pass and the
// others in the second, so a slot takes exactly 96 cycles. Stage 0 reads the
// descriptor and applies the skip rules, stage 1 compares its four pairs with
// the list and with the previous descriptor's new pairs and decides which pairs
// are new, and stage 2 appends the new pairs and merges the others.
// The valid PBCH descriptors keep the last entries free from the start and are
// written behind the last descriptor's appends in its own stage-2 cycle. In the
// base-station build a UCI pass of G cycles comes first and appends the UCI jobs
// through the same stage 2, which holds the descriptor walk for those cycles.
module cmr_sched_expand
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
#(
    parameter int unsigned LIST_LEN = MAX_JOBS,
    parameter int unsigned DESC_LEN = NUM_DESC,
    parameter bit          UCI_EN   = 1'b0
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_open,
    input  logic                                      i_open_ctx,
    input  desc_t      [NUM_DESC-1:0]                 i_desc,
    input  pay_len_t   [NUM_SIZE-1:0]                 i_size,
    input  logic       [NUM_SEED-1:0][   CINIT_W-1:0] i_cinit,
    input  pbch_desc_t [NUM_PBCH-1:0]                 i_pbch_desc,
    input  logic       [   NID_W-1:0]                 i_pbch_nid,
    input  lmax_code_e                                i_pbch_lmax,
    input  uci_bank_t                                 i_uci,
    output logic                                      o_running,
    output job_entry_t [         1:0][  LIST_LEN-1:0] o_jobs,
    output job_cnt_t   [         1:0]                 o_count,
    output logic       [         1:0]                 o_done,
    output logic       [         1:0][SKIP_CNT_W-1:0] o_skipped,
    output uci_entry_t [         1:0][   NUM_UCI-1:0] o_uci,
    output logic                                      o_skip_event
);

  localparam int unsigned LAST_DESC = DESC_LEN - 1;
  localparam int unsigned IDX_W = JOB_CNT_W + 1;

  localparam int unsigned PBCH_CNT_W = $clog2(NUM_PBCH + 1);
  localparam int unsigned RANK_W = $clog2(NUM_PBCH);
  localparam int unsigned UCI_LEN = (NUM_UCI < LIST_LEN) ? NUM_UCI : LIST_LEN;
  localparam int unsigned UCI_RANK_W = $clog2(UCI_GROUP);

  typedef logic [NUM_SIZE-1:0] pair_vec_t;
  typedef logic [CINIT_W-1:0] cinit_t;
  typedef logic [PBCH_CNT_W-1:0] pbch_cnt_t;

  // PBCH jobs, compacted in descriptor order and held for the walk
  typedef struct packed {
    logic [RANK_W-1:0] desc;
    cce_t              cce;
    logic [2:0]        v;
  } pbch_rank_t;

  pbch_cnt_t pbch_cnt;
  logic [NUM_PBCH:0] pbch_cnt_oh;
  pbch_rank_t [NUM_PBCH-1:0] pbch_rank;
  pbch_cnt_t pbch_cnt_r;
  logic [NUM_PBCH:0] pbch_cnt_oh_r;
  logic [NUM_PBCH-1:0] pbch_live_r;
  pbch_rank_t [NUM_PBCH-1:0] pbch_rank_r;
  logic [NID_W-1:0] pbch_nid_r;
  job_entry_t [NUM_PBCH-1:0] pbch_entry;

  // Descriptor walk
  logic running_r;
  logic ctx_r;
  logic pass_r;
  desc_idx_t desc_idx_r;
  logic first_r;

  // Stage 0
  desc_idx_t s0_read_idx;
  desc_t s0_desc;
  logic s0_in_pass;
  logic s0_range_bad;
  e_len_t s0_e;
  pair_vec_t s0_pair;
  pair_vec_t s0_skip;
  pay_len_t [NUM_SIZE-1:0] s0_a;
  pair_vec_t [NUM_SIZE-1:0] s0_dup_of;
  logic [7:0] s0_cce_end;
  logic [8:0] s0_k;

  // Stage 1 registers
  logic s1_valid_r;
  logic s1_ctx_r;
  logic s1_first_r;
  logic s1_last_r;
  desc_idx_t s1_desc_r;
  logic s1_css_r;
  cce_t s1_cce_r;
  al_code_t s1_al_r;
  cinit_t s1_cinit_r;
  rnti_mask_t s1_mask_r;
  pair_vec_t s1_pair_r;
  pair_vec_t s1_skip_r;
  pay_len_t [NUM_SIZE-1:0] s1_a_r;
  pair_vec_t [NUM_SIZE-1:0] s1_dup_of_r;

  // Stage 1 compare
  pair_vec_t s1_live;
  pair_vec_t s1_first;
  job_entry_t [LIST_LEN-1:0] s1_list;
  logic [LIST_LEN-1:0] s1_key_hit;
  logic [NUM_SIZE-1:0][LIST_LEN-1:0] s1_hit;
  logic [NUM_SIZE-1:0] s1_hit_any;
  logic s1_prev_key;
  pair_vec_t [NUM_SIZE-1:0] s1_prev_hit;
  pair_vec_t s1_new;
  pair_vec_t s1_rank_valid;
  logic [NUM_SIZE-1:0][1:0] s1_rank_pair;
  n_log_t [NUM_SIZE-1:0] s1_n_log;
  e_len_t s1_e;
  job_cnt_t s1_count;
  logic [LIST_LEN:0] s1_count_oh;
  pair_vec_t s1_full;

  // Stage 2 registers
  logic s2_valid_r;
  logic s2_ctx_r;
  logic s2_last_r;
  desc_idx_t s2_desc_r;
  logic s2_css_r;
  cce_t s2_cce_r;
  al_code_t s2_al_r;
  cinit_t s2_cinit_r;
  rnti_mask_t s2_mask_r;
  pair_vec_t s2_rule_skip_r;
  pair_vec_t s2_live_r;
  pair_vec_t s2_new_r;
  pair_vec_t s2_rank_valid_r;
  logic [NUM_SIZE-1:0][1:0] s2_rank_pair_r;
  pay_len_t [NUM_SIZE-1:0] s2_a_r;
  pair_vec_t [NUM_SIZE-1:0] s2_dup_of_r;
  logic [NUM_SIZE-1:0][LIST_LEN-1:0] s2_hit_r;
  pair_vec_t [NUM_SIZE-1:0] s2_prev_hit_r;
  n_log_t [NUM_SIZE-1:0] s2_n_log_r;
  job_cnt_t s2_count_r;
  logic [LIST_LEN:0] s2_count_oh_r;
  pair_vec_t s2_full_r;

  // Stage 2 merge and append
  job_cnt_t s2_count;
  pair_vec_t s2_append;
  pair_vec_t s2_limit;
  pair_vec_t s2_lost;
  pair_vec_t s2_drop;
  pair_vec_t s2_skip;
  logic [NUM_SIZE-1:0][IDX_W-1:0] s2_idx;
  pair_vec_t s2_room;
  pair_vec_t s2_rank_app;
  pair_vec_t s2_prev_target;
  logic [LIST_LEN-1:0] s2_or_en;
  logic [LIST_LEN-1:0] s2_app_en;
  logic [LIST_LEN-1:0][1:0] s2_app_pair;
  logic [2:0] s2_app_count;
  logic [2:0] s2_skip_count;
  logic [2:0] s2_skip_count_r;

  // Stage 2 PBCH writes behind the last descriptor
  logic [NUM_SIZE:0] s2_app_oh;
  logic [LIST_LEN:0] s2_end_oh;
  logic [LIST_LEN-1:0] s2_pbch_en;
  logic [LIST_LEN-1:0][PBCH_CNT_W-1:0] s2_pbch_rank;
  job_cnt_t s2_pbch_add;

  // Previous descriptor's appends
  pair_vec_t last_append_r;
  job_idx_t [NUM_SIZE-1:0] last_idx_r;

  // Job lists
  job_entry_t [1:0][LIST_LEN-1:0] jobs_r;
  job_cnt_t [1:0] count_r;
  logic [1:0] done_r;
  logic [1:0][SKIP_CNT_W-1:0] skipped_r;
  logic [SKIP_PEND_W-1:0] skip_pend_r;
  logic [SKIP_PEND_W:0] skip_pend_sum;

  // UCI pass
  logic uci_pass;
  logic uci_valid;
  logic [UCI_GROUP-1:0] uci_live;
  logic [2:0] uci_count;
  job_entry_t [UCI_GROUP-1:0] uci_job;
  uci_entry_t [UCI_GROUP-1:0] uci_new;
  job_cnt_t s2_uci_add;
  logic [LIST_LEN-1:0] s2_uci_en;
  logic [LIST_LEN-1:0][UCI_RANK_W-1:0] s2_uci_rank;
  logic [1:0][LIST_LEN-1:0] uci_flag;
  uci_entry_t [1:0][UCI_LEN-1:0] uci_r;

  // Descriptor walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      ctx_r <= 1'b0;
      pass_r <= 1'b0;
      desc_idx_r <= '0;
      first_r <= 1'b0;
    end else if (i_open) begin
      running_r <= 1'b1;
      ctx_r <= i_open_ctx;
      pass_r <= 1'b0;
      desc_idx_r <= '0;
      first_r <= 1'b1;
    end else if (running_r) begin
      first_r <= 1'b0;
      if (!uci_pass) begin
        if (desc_idx_r == desc_idx_t'(LAST_DESC)) begin
          desc_idx_r <= '0;
          pass_r <= 1'b1;
          if (pass_r) begin
            running_r <= 1'b0;
          end
        end else begin
          desc_idx_r <= desc_idx_r + desc_idx_t'(1);
        end
      end
    end
  end

  // UCI pass ahead of the descriptor walk
  if (UCI_EN) begin : g_uci
    cmr_sched_uci u_uci (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_running(running_r),
        .i_first  (first_r),
        .i_uci    (i_uci),
        .o_pass   (uci_pass),
        .o_valid  (uci_valid),
        .o_live   (uci_live),
        .o_count  (uci_count),
        .o_job    (uci_job),
        .o_uci    (uci_new)
    );
  end else begin : g_no_uci
    // The phone build ties the UCI table to zero
    logic unused_uci;
    assign unused_uci = ^i_uci;
    assign uci_pass = 1'b0;
    assign uci_valid = 1'b0;
    assign uci_live = '0;
    assign uci_count = '0;
    assign uci_job = '0;
    assign uci_new = '0;
  end

  // PBCH jobs of the active bank
  always_comb begin
    pbch_cnt  = '0;
    pbch_rank = '0;
    for (int i = 0; i < NUM_PBCH; i++) begin
      if (i_pbch_desc[i].valid) begin
        pbch_rank[pbch_cnt[RANK_W-1:0]].desc = RANK_W'(i);
        pbch_rank[pbch_cnt[RANK_W-1:0]].cce = i_pbch_desc[i].cce;
        pbch_rank[pbch_cnt[RANK_W-1:0]].v = i_pbch_desc[i].v;
        // Bit 2 of v is not sent at L_max 4
        if (i_pbch_lmax == LMAX_4) begin
          pbch_rank[pbch_cnt[RANK_W-1:0]].v[2] = 1'b0;
        end
        pbch_cnt = pbch_cnt + pbch_cnt_t'(1);
      end
    end
    for (int p = 0; p <= NUM_PBCH; p++) begin
      pbch_cnt_oh[p] = (pbch_cnt == pbch_cnt_t'(p));
    end
  end

  // Copied only during a walk. The next walk can start at s+98, while stage 2
  // of this one still reads the copy, and overwrites it at the end of that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pbch_cnt_r <= '0;
      pbch_cnt_oh_r <= (NUM_PBCH + 1)'(1);
      pbch_live_r <= '0;
    end else if (running_r) begin
      pbch_cnt_r <= pbch_cnt;
      pbch_cnt_oh_r <= pbch_cnt_oh;
      for (int r = 0; r < NUM_PBCH; r++) begin
        pbch_live_r[r] <= (pbch_cnt > pbch_cnt_t'(r));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (running_r) begin
      pbch_rank_r <= pbch_rank;
      pbch_nid_r  <= i_pbch_nid;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_PBCH; r++) begin
      pbch_entry[r].desc = desc_idx_t'(pbch_rank_r[r].desc);
      pbch_entry[r].css = 1'b0;
      pbch_entry[r].cce = pbch_rank_r[r].cce;
      pbch_entry[r].al = al_code_t'(PBCH_AL_CODE);
      pbch_entry[r].size_idx = '0;
      pbch_entry[r].a = pay_len_t'(PBCH_A);
      pbch_entry[r].n_log = n_log_t'(PBCH_NLOG);
      pbch_entry[r].cinit = CINIT_W'(pbch_nid_r);
      pbch_entry[r].rnti_mask = rnti_mask_t'(1);
      pbch_entry[r].pbch = 1'b1;
      pbch_entry[r].v = pbch_rank_r[r].v;
    end
  end

  // Stage 0: descriptor read and skip rules
  always_comb begin
    s0_read_idx = (desc_idx_r <= desc_idx_t'(LAST_DESC)) ? desc_idx_r : desc_idx_t'(0);
    s0_desc = i_desc[s0_read_idx];
    s0_in_pass = running_r && !uci_pass && s0_desc.valid && (s0_desc.css != pass_r);
    s0_cce_end = {1'b0, s0_desc.cce} + (8'd1 << s0_desc.al);
    s0_range_bad = (s0_desc.al > 3'd4) || (s0_cce_end > 8'(MAX_CCE));
    s0_e = e_len_t'(SB_PER_CCE) << s0_desc.al;
    s0_k = '0;
    for (int s = 0; s < NUM_SIZE; s++) begin
      s0_a[s] = i_size[s];
      s0_k = {1'b0, s0_a[s]} + 9'(CRC_W);
      s0_pair[s] = s0_in_pass && s0_desc.size_mask[s];
      s0_skip[s] = s0_range_bad || (s0_a[s] == '0) || (s0_desc.rnti_mask == '0) ||
                   (E_W'(s0_k) > s0_e);
    end
    for (int s = 0; s < NUM_SIZE; s++) begin
      for (int u = 0; u < NUM_SIZE; u++) begin
        s0_dup_of[s][u] = (u < s) && s0_desc.size_mask[u] && (s0_a[u] == s0_a[s]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_first_r <= 1'b0;
      s1_last_r  <= 1'b0;
      s1_pair_r  <= '0;
    end else begin
      s1_valid_r <= running_r;
      s1_first_r <= running_r && first_r;
      s1_last_r  <= running_r && pass_r && (desc_idx_r == desc_idx_t'(LAST_DESC));
      s1_pair_r  <= s0_pair;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_ctx_r <= ctx_r;
    s1_desc_r <= desc_idx_r;
    s1_css_r <= s0_desc.css;
    s1_cce_r <= s0_desc.cce;
    s1_al_r <= s0_desc.al;
    s1_cinit_r <= i_cinit[s0_desc.seed_sel];
    s1_mask_r <= s0_desc.rnti_mask;
    s1_skip_r <= s0_skip;
    s1_a_r <= s0_a;
    s1_dup_of_r <= s0_dup_of;
  end

  // Stage 1: compare against the list and the previous descriptor
  always_comb begin
    // Only the first pair of each A value is compared, its repeats follow it
    for (int s = 0; s < NUM_SIZE; s++) begin
      s1_live[s]  = s1_pair_r[s] && !s1_skip_r[s];
      s1_first[s] = s1_live[s] && !(|s1_dup_of_r[s]);
    end

    s1_list = jobs_r[s1_ctx_r];
    for (int j = 0; j < LIST_LEN; j++) begin
      s1_key_hit[j] = (JOB_CNT_W'(j) < count_r[s1_ctx_r]) && !uci_flag[s1_ctx_r][j] &&
                      (s1_list[j].cce == s1_cce_r) &&
                      (s1_list[j].al == s1_al_r) &&
                      (s1_list[j].cinit == s1_cinit_r);
    end
    for (int s = 0; s < NUM_SIZE; s++) begin
      for (int j = 0; j < LIST_LEN; j++) begin
        s1_hit[s][j] = s1_first[s] && s1_key_hit[j] && (s1_list[j].a == s1_a_r[s]);
      end
      s1_hit_any[s] = |s1_hit[s];
    end

    // A new pair of the descriptor in stage 2 is either appended or, with the
    // list full, skipped. Stage 2 tells which from last_append_r.
    s1_prev_key = s2_valid_r && !s1_first_r && (s2_ctx_r == s1_ctx_r) &&
                  (s2_cce_r == s1_cce_r) && (s2_al_r == s1_al_r) &&
                  (s2_cinit_r == s1_cinit_r);
    for (int s = 0; s < NUM_SIZE; s++) begin
      for (int t = 0; t < NUM_SIZE; t++) begin
        s1_prev_hit[s][t] = s1_first[s] && s1_prev_key && s2_new_r[t] && (s2_a_r[t] == s1_a_r[s]);
      end
      s1_new[s] = s1_first[s] && !s1_hit_any[s] && !(|s1_prev_hit[s]);
    end

    s1_e = e_len_t'(SB_PER_CCE) << s1_al_r;
    for (int s = 0; s < NUM_SIZE; s++) begin
      s1_n_log[s] = n_log_of(s1_a_r[s] + k_len_t'(CRC_W), s1_e, NLOG_MAX);
    end
  end

  // Stage 1: new pairs by rank, in size order
  always_comb begin
    logic [2:0] rank;
    rank = '0;
    s1_rank_pair = '0;
    for (int s = 0; s < NUM_SIZE; s++) begin
      if (s1_new[s]) begin
        s1_rank_pair[rank[1:0]] = 2'(s);
        rank = rank + 3'd1;
      end
    end
    for (int k = 0; k < NUM_SIZE; k++) begin
      s1_rank_valid[k] = (rank > 3'(k));
    end
  end

  // Stage 1: list length at stage 2, with the append in flight
  always_comb begin
    s1_count = count_r[s1_ctx_r];
    if (s2_valid_r && (s2_ctx_r == s1_ctx_r)) begin
      s1_count = s2_count + JOB_CNT_W'(s2_app_count) + s2_uci_add;
    end
    if (i_open && (i_open_ctx == s1_ctx_r)) begin
      s1_count = '0;
    end
    for (int j = 0; j <= LIST_LEN; j++) begin
      s1_count_oh[j] = (s1_count == JOB_CNT_W'(j));
    end

    // Pair k of this descriptor would reach the PBCH reservation
    for (int k = 0; k < NUM_SIZE; k++) begin
      s1_full[k] = 1'b0;
      for (int p = 0; p <= NUM_PBCH; p++) begin
        if ((LIST_LEN >= p + k) && pbch_cnt_oh_r[p] &&
            s1_count_oh[(LIST_LEN>=p+k)?(LIST_LEN-p-k) : 0]) begin
          s1_full[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_last_r <= 1'b0;
      s2_new_r <= '0;
      s2_rank_valid_r <= '0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_last_r <= s1_last_r;
      s2_new_r <= s1_new;
      s2_rank_valid_r <= s1_rank_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_ctx_r <= s1_ctx_r;
    s2_desc_r <= s1_desc_r;
    s2_css_r <= s1_css_r;
    s2_cce_r <= s1_cce_r;
    s2_al_r <= s1_al_r;
    s2_cinit_r <= s1_cinit_r;
    s2_mask_r <= s1_mask_r;
    s2_rule_skip_r <= s1_pair_r & s1_skip_r;
    s2_live_r <= s1_live;
    s2_a_r <= s1_a_r;
    s2_dup_of_r <= s1_dup_of_r;
    s2_hit_r <= s1_hit;
    s2_prev_hit_r <= s1_prev_hit;
    s2_rank_pair_r <= s1_rank_pair;
    s2_n_log_r <= s1_n_log;
    s2_count_r <= s1_count;
    s2_count_oh_r <= s1_count_oh;
    s2_full_r <= s1_full;
  end

  // Stage 2: merge or append in size order
  always_comb begin
    logic [2:0] pre;
    s2_count = s2_count_r;
    pre = '0;
    for (int s = 0; s < NUM_SIZE; s++) begin
      s2_idx[s]  = {1'b0, s2_count} + IDX_W'(pre);
      // Room for job count + pre below the PBCH reservation
      s2_room[s] = 1'b1;
      for (int k = 0; k < NUM_SIZE; k++) begin
        if ((3'(k) <= pre) && s2_full_r[k]) begin
          s2_room[s] = 1'b0;
        end
      end
      s2_append[s] = s2_new_r[s] && s2_room[s];
      s2_limit[s]  = s2_new_r[s] && !s2_append[s];
      if (s2_new_r[s]) begin
        pre = pre + 3'd1;
      end
    end

    // Rank k goes to entry count + k while that entry is below the reservation
    s2_app_count = '0;
    for (int k = 0; k < NUM_SIZE; k++) begin
      s2_rank_app[k] = s2_rank_valid_r[k];
      for (int q = 0; q <= k; q++) begin
        if (s2_full_r[q]) begin
          s2_rank_app[k] = 1'b0;
        end
      end
      if (s2_rank_app[k]) begin
        s2_app_count = s2_app_count + 3'd1;
      end
    end

    // A pair that matched a new pair of the previous descriptor which found the
    // list full is skipped as well. A repeated size value takes the outcome of
    // its first occurrence.
    s2_skip_count = '0;
    for (int s = 0; s < NUM_SIZE; s++) begin
      s2_lost[s] = |(s2_prev_hit_r[s] & ~last_append_r);
      s2_drop[s] = s2_limit[s] || s2_lost[s];
    end
    for (int s = 0; s < NUM_SIZE; s++) begin
      s2_skip[s] = s2_rule_skip_r[s] || s2_drop[s] || (s2_live_r[s] && |(s2_dup_of_r[s] & s2_drop));
      if (s2_skip[s]) begin
        s2_skip_count = s2_skip_count + 3'd1;
      end
    end

    for (int t = 0; t < NUM_SIZE; t++) begin
      s2_prev_target[t] = 1'b0;
      for (int s = 0; s < NUM_SIZE; s++) begin
        if (s2_prev_hit_r[s][t] && last_append_r[t]) begin
          s2_prev_target[t] = 1'b1;
        end
      end
    end

    for (int j = 0; j < LIST_LEN; j++) begin
      s2_or_en[j] = 1'b0;
      s2_app_en[j] = 1'b0;
      s2_app_pair[j] = '0;
      for (int s = 0; s < NUM_SIZE; s++) begin
        if (s2_hit_r[s][j]) begin
          s2_or_en[j] = 1'b1;
        end
        if (s2_prev_target[s] && (last_idx_r[s] == job_idx_t'(j))) begin
          s2_or_en[j] = 1'b1;
        end
      end
      for (int k = 0; k < NUM_SIZE; k++) begin
        if (s2_rank_app[k] && (j >= k) && s2_count_oh_r[(j>=k)?(j-k) : 0]) begin
          s2_app_en[j]   = 1'b1;
          s2_app_pair[j] = s2_rank_pair_r[k];
        end
      end
    end
  end

  // PBCH jobs right behind the last descriptor's appends
  always_comb begin
    // Ranks are appended from rank 0 up, so their flags are a thermometer code
    s2_app_oh[0] = !s2_rank_app[0];
    for (int m = 1; m < NUM_SIZE; m++) begin
      s2_app_oh[m] = s2_rank_app[m-1] && !s2_rank_app[m];
    end
    s2_app_oh[NUM_SIZE] = s2_rank_app[NUM_SIZE-1];
    for (int i = 0; i <= LIST_LEN; i++) begin
      s2_end_oh[i] = 1'b0;
      for (int m = 0; m <= NUM_SIZE; m++) begin
        if ((i >= m) && s2_app_oh[m] && s2_count_oh_r[(i>=m)?(i-m) : 0]) begin
          s2_end_oh[i] = 1'b1;
        end
      end
    end
    for (int j = 0; j < LIST_LEN; j++) begin
      s2_pbch_en[j]   = 1'b0;
      s2_pbch_rank[j] = '0;
      for (int r = 0; r < NUM_PBCH; r++) begin
        if (s2_last_r && pbch_live_r[r] && (j >= r) && s2_end_oh[(j>=r)?(j-r) : 0]) begin
          s2_pbch_en[j]   = 1'b1;
          s2_pbch_rank[j] = PBCH_CNT_W'(r);
        end
      end
    end
    s2_pbch_add = s2_last_r ? job_cnt_t'(pbch_cnt_r) : '0;
  end

  // UCI jobs of a group from the list end, rank by rank
  always_comb begin
    for (int j = 0; j < LIST_LEN; j++) begin
      s2_uci_en[j]   = 1'b0;
      s2_uci_rank[j] = '0;
      for (int r = 0; r < UCI_GROUP; r++) begin
        if ((j < UCI_LEN) && uci_valid && uci_live[r] && (j >= r) &&
            s2_count_oh_r[(j>=r)?(j-r) : 0]) begin
          s2_uci_en[j]   = 1'b1;
          s2_uci_rank[j] = UCI_RANK_W'(r);
        end
      end
    end
    s2_uci_add = uci_valid ? job_cnt_t'(uci_count) : '0;
  end

  // Job list writes
  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      for (int j = 0; j < LIST_LEN; j++) begin
        if (s2_app_en[j]) begin
          jobs_r[s2_ctx_r][j].desc <= s2_desc_r;
          jobs_r[s2_ctx_r][j].css <= s2_css_r;
          jobs_r[s2_ctx_r][j].cce <= s2_cce_r;
          jobs_r[s2_ctx_r][j].al <= s2_al_r;
          jobs_r[s2_ctx_r][j].size_idx <= s2_app_pair[j];
          jobs_r[s2_ctx_r][j].a <= s2_a_r[s2_app_pair[j]];
          jobs_r[s2_ctx_r][j].n_log <= s2_n_log_r[s2_app_pair[j]];
          jobs_r[s2_ctx_r][j].cinit <= s2_cinit_r;
          jobs_r[s2_ctx_r][j].rnti_mask <= s2_mask_r;
          jobs_r[s2_ctx_r][j].pbch <= 1'b0;
          jobs_r[s2_ctx_r][j].v <= '0;
        end else if (s2_pbch_en[j]) begin
          jobs_r[s2_ctx_r][j] <= pbch_entry[s2_pbch_rank[j][RANK_W-1:0]];
        end else if (s2_uci_en[j]) begin
          jobs_r[s2_ctx_r][j] <= uci_job[s2_uci_rank[j]];
        end else if (s2_or_en[j]) begin
          jobs_r[s2_ctx_r][j].rnti_mask <= jobs_r[s2_ctx_r][j].rnti_mask | s2_mask_r;
        end
      end
    end
  end

  // UCI fields of the first entries, and which entries hold UCI jobs
  if (UCI_EN) begin : g_uci_list
    always_ff @(posedge i_clk) begin
      if (s2_valid_r) begin
        for (int j = 0; j < UCI_LEN; j++) begin
          if (s2_uci_en[j]) begin
            uci_r[s2_ctx_r][j] <= uci_new[s2_uci_rank[j]];
          end else if (s2_app_en[j] || s2_pbch_en[j]) begin
            uci_r[s2_ctx_r][j].uci <= 1'b0;
          end
        end
      end
    end
  end else begin : g_no_uci_list
    logic unused_uci_new;
    assign unused_uci_new = ^uci_new;
    assign uci_r = '0;
  end

  always_comb begin
    uci_flag = '0;
    for (int c = 0; c < 2; c++) begin
      for (int j = 0; j < UCI_LEN; j++) begin
        uci_flag[c][j] = uci_r[c][j].uci;
      end
    end
  end

  // Counts, per context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      done_r <= '0;
      skipped_r <= '0;
      last_append_r <= '0;
      last_idx_r <= '0;
    end else begin
      if (s2_valid_r) begin
        count_r[s2_ctx_r]   <= s2_count + JOB_CNT_W'(s2_app_count) + s2_pbch_add + s2_uci_add;
        skipped_r[s2_ctx_r] <= skipped_r[s2_ctx_r] + SKIP_CNT_W'(s2_skip_count);
        if (s2_last_r) begin
          done_r[s2_ctx_r] <= 1'b1;
        end
        last_append_r <= s2_append;
        for (int s = 0; s < NUM_SIZE; s++) begin
          last_idx_r[s] <= s2_idx[s][JOB_CNT_W-1:0];
        end
      end else begin
        last_append_r <= '0;
      end
      if (i_open) begin
        count_r[i_open_ctx] <= '0;
        done_r[i_open_ctx] <= 1'b0;
        skipped_r[i_open_ctx] <= '0;
      end
    end
  end

  // Skip events, one per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_skip_count_r <= '0;
    end else begin
      s2_skip_count_r <= s2_valid_r ? s2_skip_count : 3'd0;
    end
  end

  always_comb begin
    skip_pend_sum = {1'b0, skip_pend_r} + (SKIP_PEND_W + 1)'(s2_skip_count_r);
    if (skip_pend_r != '0) begin
      skip_pend_sum = skip_pend_sum - (SKIP_PEND_W + 1)'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_pend_r <= '0;
    end else if (skip_pend_sum[SKIP_PEND_W]) begin
      skip_pend_r <= '1;
    end else begin
      skip_pend_r <= skip_pend_sum[SKIP_PEND_W-1:0];
    end
  end

  assign o_running = running_r;
  assign o_jobs = jobs_r;
  assign o_count = count_r;
  assign o_done = done_r;
  assign o_skipped = skipped_r;
  assign o_skip_event = (skip_pend_r != '0);
  always_comb begin
    o_uci = '0;
    for (int c = 0; c < 2; c++) begin
      o_uci[c][UCI_LEN-1:0] = uci_r[c];
    end
  end

`ifndef SYNTHESIS
  logic [IDX_W-1:0] pdcch_max;
  assign pdcch_max = IDX_W'(LIST_LEN) - IDX_W'(pbch_cnt_r);

  // Expansion length: 96 cycles and one per UCI group that holds a VALID descriptor
  int unsigned chk_run_r;
  int unsigned chk_uci_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_open) begin
      chk_run_r <= 0;
      chk_uci_r <= 0;
    end else if (running_r) begin
      chk_run_r <= chk_run_r + 1;
      chk_uci_r <= chk_uci_r + int'(uci_pass);
    end
  end

  a_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      running_r
  ) |-> (chk_run_r == 2 * DESC_LEN + chk_uci_r) && (chk_uci_r <= UCI_GROUPS))
  else $error("expansion did not take 96 + G cycles");

  a_uci_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    uci_pass |-> !pass_r && (desc_idx_r == '0) && (chk_run_r == chk_uci_r))
  else $error("UCI pass after the descriptor walk began");

  a_uci_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> ((s2_uci_en & (s2_app_en | s2_or_en | s2_pbch_en)) == '0))
  else $error("UCI entry written together with a PDCCH or PBCH job");

  a_uci_all_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> ($countones(
      s2_uci_en
  ) == int'(s2_uci_add)))
  else $error("UCI job lost");

  a_uci_never_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> ((s2_or_en & uci_flag[s2_ctx_r]) == '0))
  else $error("pair merged into a UCI job");

  a_open_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open |-> !running_r)
  else $error("slot opened while expansion runs");

  a_open_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_open && s2_valid_r |-> i_open_ctx != s2_ctx_r)
  else $error("slot opened in the context being expanded");

  a_count_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r[0] <= job_cnt_t'(LIST_LEN) && count_r[1] <= job_cnt_t'(LIST_LEN))
  else $error("job list past its length");

  a_skip_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !skip_pend_sum[SKIP_PEND_W])
  else $error("skip event backlog saturated");

  a_count_carried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (s2_count_r == count_r[s2_ctx_r]) &&
                   (s2_count_oh_r == ((LIST_LEN + 1)'(1) << s2_count_r)))
  else $error("carried job count out of step");

  for (genvar j = 0; j < LIST_LEN; j++) begin : g_app_en_chk
    a_app_en_decode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> s2_app_en[j] == |{s2_append[0] && (s2_idx[0] == IDX_W'(j)),
                                       s2_append[1] && (s2_idx[1] == IDX_W'(j)),
                                       s2_append[2] && (s2_idx[2] == IDX_W'(j)),
                                       s2_append[3] && (s2_idx[3] == IDX_W'(j))})
    else $error("job write enable decode differs");
  end

  a_append_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> ((!s2_append[0] || (s2_idx[0] < pdcch_max)) &&
                    (!s2_append[1] || (s2_idx[1] < pdcch_max)) &&
                    (!s2_append[2] || (s2_idx[2] < pdcch_max)) &&
                    (!s2_append[3] || (s2_idx[3] < pdcch_max)) &&
                    (!s2_limit[0] || (s2_idx[0] >= pdcch_max)) &&
                    (!s2_limit[1] || (s2_idx[1] >= pdcch_max)) &&
                    (!s2_limit[2] || (s2_idx[2] >= pdcch_max)) &&
                    (!s2_limit[3] || (s2_idx[3] >= pdcch_max))))
  else $error("append against the PBCH reservation differs");

  a_full_carried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> s2_full_r == {(IDX_W'(s2_count_r) + IDX_W'(3)) == pdcch_max,
                                 (IDX_W'(s2_count_r) + IDX_W'(2)) == pdcch_max,
                                 (IDX_W'(s2_count_r) + IDX_W'(1)) == pdcch_max,
                                 IDX_W'(s2_count_r) == pdcch_max})
  else $error("carried reservation flags out of step");

  // PBCH jobs: written once, behind every PDCCH job, in descriptor order
  a_pbch_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> ((s2_pbch_en & (s2_app_en | s2_or_en)) == '0))
  else $error("PBCH entry written together with a PDCCH pair");

  a_pbch_last_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && !s2_last_r |-> (s2_pbch_en == '0))
  else $error("PBCH entry written before the last descriptor");

  a_pbch_all_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r && s2_last_r |-> ($countones(
      s2_pbch_en
  ) == int'(pbch_cnt_r)))
  else $error("PBCH job lost");

  a_rank_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (int'(s2_app_count) == $countones(
      s2_append
  )))
  else $error("appends by rank and by pair differ");

  a_pdcch_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (IDX_W'(s2_count) + IDX_W'(s2_app_count) <= pdcch_max))
  else $error("PDCCH jobs reach into the PBCH reservation");

  a_single_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (s2_app_en & s2_or_en) == '0)
  else $error("job appended and merged in one cycle");
`endif

endmodule
