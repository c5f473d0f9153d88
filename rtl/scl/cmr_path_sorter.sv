// Path sorter: picks L survivors out of 2L candidates on (metric, candidate index).
// Stage 1 adds each penalty to its parent metric, compares every pair of
// candidates, keeping which of each pair goes first, and marks the best candidate,
// the competing one that nothing goes before, in two halves. Stage 2 counts the
// candidates ahead of each one to get its rank and places rank r in survivor slot r.
// In parallel with the count it selects the best metric with the registered mark and
// subtracts it from every candidate, so that stored metrics stay within 12 bits. Each slot
// also brings a tag, which its survivors carry out beside their candidate index,
// and survivor r's candidate also leaves as a one-hot word, the compaction's own
// select, so that the next round can pick the survivor's penalty without a decode.
module cmr_path_sorter
  import cmr_pkg::*;
#(
    // Narrower metrics serve the formal proof only. Every build keeps the defaults.
    parameter int unsigned METRIC_W = PM_W,
    parameter int unsigned PENALTY_W = PEN_W,
    parameter int unsigned SUM_W = CMET_W
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    input  list_code_e                             i_list_code,
    input  logic       [  LMAX-1:0][ METRIC_W-1:0] i_metric,
    input  logic       [  LMAX-1:0]                i_occupied,
    input  logic       [2*LMAX-1:0]                i_cand_valid,
    input  logic       [2*LMAX-1:0][PENALTY_W-1:0] i_penalty,
    input  logic       [  LMAX-1:0][   SLOT_W-1:0] i_tag,
    output logic                                   o_valid,
    output logic       [  LMAX-1:0]                o_surv_valid,
    output logic       [  LMAX-1:0][   CAND_W-1:0] o_surv_cand,
    output logic       [  LMAX-1:0][ METRIC_W-1:0] o_surv_metric,
    output logic       [  LMAX-1:0][   SLOT_W-1:0] o_surv_tag,
    output logic       [  LMAX-1:0][   2*LMAX-1:0] o_surv_take,
    output logic       [ SUM_W-1:0]                o_best_metric
);

  localparam int unsigned NUM_CAND = 2 * LMAX;
  localparam int unsigned RANK_W = CAND_W;
  localparam int unsigned HI_W = SUM_W - METRIC_W;
  localparam logic [METRIC_W-1:0] PM_SAT = '1;

  typedef logic [SUM_W-1:0] cmet_t;

  // Parallel-prefix adder: a + b + cin, modulo 2^SUM_W
  function automatic cmet_t fast_add(cmet_t a, cmet_t b, logic cin);
    cmet_t g;
    cmet_t p;
    cmet_t gn;
    cmet_t pn;
    cmet_t sum;
    g = a & b;
    p = a ^ b;
    for (int d = 1; d < SUM_W; d = d * 2) begin
      for (int i = 0; i < SUM_W; i++) begin
        if (i >= d) begin
          gn[i] = g[i] | (p[i] & g[i-d]);
          pn[i] = p[i] & p[i-d];
        end else begin
          gn[i] = g[i];
          pn[i] = p[i];
        end
      end
      g = gn;
      p = pn;
    end
    sum = a ^ b;
    for (int i = 0; i < SUM_W; i++) begin
      if (i == 0) sum[i] = sum[i] ^ cin;
      else sum[i] = sum[i] ^ (g[i-1] | (p[i-1] & cin));
    end
    return sum;
  endfunction

  // Stage 1: candidate metrics and compare matrix
  logic [NUM_CAND-1:0] s1_compete_nxt;
  cmet_t [NUM_CAND-1:0] s1_cmet_nxt;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] s1_le_nxt;
  logic [LMAX-1:0] s1_slot_ok_nxt;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] s1_ahead_nxt;
  logic [1:0][NUM_CAND-1:0] s1_best_nxt;

  logic s1_valid_r;
  logic [NUM_CAND-1:0] s1_compete_r;
  cmet_t [NUM_CAND-1:0] s1_cmet_r;
  logic [LMAX-1:0] s1_slot_ok_r;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] s1_ahead_r;
  logic [1:0][NUM_CAND-1:0] s1_best_r;
  logic [LMAX-1:0][SLOT_W-1:0] s1_tag_r;

  // Stage 2: ranks, compaction and normalization
  logic [NUM_CAND-1:0][NUM_CAND-1:0] ahead;
  logic [NUM_CAND-1:0][RANK_W-1:0] rank;
  logic [NUM_CAND-1:0] is_best;
  cmet_t best;
  logic [HI_W-1:0] best_hi;
  logic [NUM_CAND-1:0][HI_W:0] cand_hi_less;
  cmet_t [NUM_CAND-1:0] low_sum;
  logic [NUM_CAND-1:0][METRIC_W:0] low_diff;
  logic [NUM_CAND-1:0] in_range;
  logic [NUM_CAND-1:0][METRIC_W-1:0] norm;
  logic [LMAX-1:0][NUM_CAND-1:0] take;

  logic [LMAX-1:0] surv_valid_nxt;
  logic [LMAX-1:0][CAND_W-1:0] surv_cand_nxt;
  logic [LMAX-1:0][METRIC_W-1:0] surv_metric_nxt;
  logic [LMAX-1:0][SLOT_W-1:0] surv_tag_nxt;

  logic o_valid_r;
  logic [LMAX-1:0] surv_valid_r;
  logic [LMAX-1:0][CAND_W-1:0] surv_cand_r;
  logic [LMAX-1:0][METRIC_W-1:0] surv_metric_r;
  logic [LMAX-1:0][SLOT_W-1:0] surv_tag_r;
  logic [LMAX-1:0][NUM_CAND-1:0] surv_take_r;
  cmet_t best_r;

  // Slots inside the list size
  always_comb begin
    for (int s = 0; s < LMAX; s++) begin
      s1_slot_ok_nxt[s] = (s < list_size(i_list_code));
    end
  end

  // Candidate metrics
  always_comb begin
    for (int c = 0; c < NUM_CAND; c++) begin
      s1_compete_nxt[c] = i_cand_valid[c] && i_occupied[c/2] && s1_slot_ok_nxt[c/2];
      s1_cmet_nxt[c] = fast_add(SUM_W'(i_metric[c/2]), SUM_W'(i_penalty[c]), 1'b0);
    end
  end

  // Upper triangle only: for a < b, a goes first when its metric is not larger.
  always_comb begin
    s1_le_nxt = '0;
    for (int a = 0; a < NUM_CAND; a++) begin
      for (int b = a + 1; b < NUM_CAND; b++) begin
        s1_le_nxt[a][b] = (s1_cmet_nxt[a] <= s1_cmet_nxt[b]);
      end
    end
  end

  // s1_ahead_nxt[j][c]: candidate j competes and goes before candidate c
  always_comb begin
    s1_ahead_nxt = '0;
    for (int j = 0; j < NUM_CAND; j++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        if (j < c) begin
          s1_ahead_nxt[j][c] = s1_compete_nxt[j] && s1_le_nxt[j][c];
        end else if (j > c) begin
          s1_ahead_nxt[j][c] = s1_compete_nxt[j] && !s1_le_nxt[c][j];
        end
      end
    end
  end

  // Best candidate: competing, and no candidate goes before it. Half h of the
  // mark looks at candidates 16h to 16h + 15 only, and stage 2 ANDs the two
  // halves, because one 31-input reduction behind the compare became the
  // longest path of stage 1.
  always_comb begin
    for (int c = 0; c < NUM_CAND; c++) begin
      s1_best_nxt[0][c] = s1_compete_nxt[c];
      s1_best_nxt[1][c] = s1_compete_nxt[c];
      for (int j = 0; j < NUM_CAND; j++) begin
        if (s1_ahead_nxt[j][c]) begin
          s1_best_nxt[j/LMAX][c] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_compete_r <= s1_compete_nxt;
      s1_cmet_r <= s1_cmet_nxt;
      s1_slot_ok_r <= s1_slot_ok_nxt;
      s1_ahead_r <= s1_ahead_nxt;
      s1_best_r <= s1_best_nxt;
      s1_tag_r <= i_tag;
    end
  end

  assign ahead = s1_ahead_r;

  // Ranks
  always_comb begin
    for (int c = 0; c < NUM_CAND; c++) begin
      rank[c] = '0;
      for (int j = 0; j < NUM_CAND; j++) begin
        rank[c] = rank[c] + RANK_W'(ahead[j][c]);
      end
    end
  end

  // Best candidate metric
  always_comb begin
    best = '0;
    for (int c = 0; c < NUM_CAND; c++) begin
      is_best[c] = s1_best_r[0][c] && s1_best_r[1][c];
      best = best | (is_best[c] ? s1_cmet_r[c] : '0);
    end
  end

  // Normalized metrics, saturated to 12 bits. We subtract the low 12 bits
  // only and find the saturation from the upper bits and the low carry: the
  // difference is below 4096 exactly when the upper bits are equal with a carry
  // out of the low part, or differ by one without it. This keeps the 17-bit
  // carry chain out of the path behind the best metric. The low subtraction
  // goes through the prefix adder, zero-extended so that bit 12 is its carry,
  // because a plain + was built as a ripple chain behind the best select.
  // The test for a difference of one takes one off each candidate's upper
  // bits, which are registered, rather than adding one to the best's, whose
  // carry chain was the longest part of this stage. The extra top bit keeps a
  // candidate with zero upper bits from matching.
  always_comb begin
    best_hi = best[SUM_W-1:METRIC_W];
    for (int c = 0; c < NUM_CAND; c++) begin
      cand_hi_less[c] = {1'b0, s1_cmet_r[c][SUM_W-1:METRIC_W]} - 1'b1;
      low_sum[c] = fast_add({{HI_W{1'b0}}, s1_cmet_r[c][METRIC_W-1:0]},
                            {{HI_W{1'b0}}, ~best[METRIC_W-1:0]}, 1'b1);
      low_diff[c] = low_sum[c][METRIC_W:0];
      in_range[c] = (s1_cmet_r[c][SUM_W-1:METRIC_W] == best_hi) ? low_diff[c][METRIC_W] :
          (cand_hi_less[c] == {1'b0, best_hi}) && !low_diff[c][METRIC_W];
      norm[c] = in_range[c] ? low_diff[c][METRIC_W-1:0] : PM_SAT;
    end
  end

  // Compaction into rank order
  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      surv_cand_nxt[r]   = '0;
      surv_metric_nxt[r] = '0;
      surv_tag_nxt[r]    = '0;
      for (int c = 0; c < NUM_CAND; c++) begin
        take[r][c] = s1_compete_r[c] && (rank[c] == RANK_W'(r)) && s1_slot_ok_r[r];
        surv_cand_nxt[r] = surv_cand_nxt[r] | (take[r][c] ? CAND_W'(c) : '0);
        surv_metric_nxt[r] = surv_metric_nxt[r] | (take[r][c] ? norm[c] : '0);
        surv_tag_nxt[r] = surv_tag_nxt[r] | (take[r][c] ? s1_tag_r[c/2] : '0);
      end
      surv_valid_nxt[r] = |take[r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid_r <= 1'b0;
    end else begin
      o_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      surv_valid_r <= surv_valid_nxt;
      surv_cand_r <= surv_cand_nxt;
      surv_metric_r <= surv_metric_nxt;
      surv_tag_r <= surv_tag_nxt;
      surv_take_r <= take;
      best_r <= best;
    end
  end

  assign o_valid = o_valid_r;
  assign o_surv_valid = surv_valid_r;
  assign o_surv_cand = surv_cand_r;
  assign o_surv_metric = surv_metric_r;
  assign o_surv_tag = surv_tag_r;
  assign o_surv_take = surv_take_r;
  assign o_best_metric = best_r;

  // Parameter check: sums must be exact
  if (SUM_W <= METRIC_W || SUM_W <= PENALTY_W) begin : g_sum_width_check
    $error("cmr_path_sorter: SUM_W must exceed METRIC_W and PENALTY_W");
  end

`ifndef SYNTHESIS
  // Reference copies for the checks below
  logic [NUM_CAND-1:0] chk_compete_nxt;
  logic [NUM_CAND-1:0] chk_compete_r;
  cmet_t [NUM_CAND-1:0] chk_cmet_r;
  logic [LMAX-1:0][SLOT_W-1:0] chk_tag_r;
  int unsigned chk_expect_nxt;
  int unsigned chk_expect_r;
  logic chk_order_ok;
  logic chk_distinct_ok;
  logic chk_competing_ok;
  logic chk_tag_ok;

  always_comb begin
    chk_compete_nxt = s1_compete_r;
    chk_expect_nxt  = $countones(s1_compete_r);
    if (chk_expect_nxt > $countones(s1_slot_ok_r)) begin
      chk_expect_nxt = $countones(s1_slot_ok_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      chk_compete_r <= chk_compete_nxt;
      chk_cmet_r <= s1_cmet_r;
      chk_tag_r <= s1_tag_r;
      chk_expect_r <= chk_expect_nxt;
    end
  end

  always_comb begin
    chk_order_ok = 1'b1;
    chk_distinct_ok = 1'b1;
    chk_competing_ok = 1'b1;
    chk_tag_ok = 1'b1;
    for (int r = 0; r < LMAX; r++) begin
      if (o_surv_valid[r] && !chk_compete_r[o_surv_cand[r]]) begin
        chk_competing_ok = 1'b0;
      end
      if (o_surv_valid[r] && (o_surv_tag[r] != chk_tag_r[o_surv_cand[r][CAND_W-1:1]])) begin
        chk_tag_ok = 1'b0;
      end
      if (r > 0 && o_surv_valid[r]) begin
        if (!o_surv_valid[r-1]) begin
          chk_order_ok = 1'b0;
        end else if (chk_cmet_r[o_surv_cand[r-1]] > chk_cmet_r[o_surv_cand[r]]) begin
          chk_order_ok = 1'b0;
        end else if ((chk_cmet_r[o_surv_cand[r-1]] == chk_cmet_r[o_surv_cand[r]]) &&
                     (o_surv_cand[r-1] >= o_surv_cand[r])) begin
          chk_order_ok = 1'b0;
        end
      end
      for (int q = 0; q < r; q++) begin
        if (o_surv_valid[r] && o_surv_valid[q] && (o_surv_cand[r] == o_surv_cand[q])) begin
          chk_distinct_ok = 1'b0;
        end
      end
    end
  end

  // Order matrix: at most one of each pair goes first, no candidate before itself
  logic chk_ahead_ok;
  always_comb begin
    chk_ahead_ok = 1'b1;
    for (int j = 0; j < NUM_CAND; j++) begin
      if (s1_ahead_r[j][j]) chk_ahead_ok = 1'b0;
      for (int c = 0; c < NUM_CAND; c++) begin
        if (s1_ahead_r[j][c] && s1_ahead_r[c][j]) chk_ahead_ok = 1'b0;
      end
    end
  end

  a_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> chk_ahead_ok);

  // Best mark against the registered order matrix
  logic [NUM_CAND-1:0] chk_unbeaten;
  always_comb begin
    for (int c = 0; c < NUM_CAND; c++) begin
      chk_unbeaten[c] = s1_compete_r[c];
      for (int j = 0; j < NUM_CAND; j++) begin
        if (s1_ahead_r[j][c]) chk_unbeaten[c] = 1'b0;
      end
    end
  end

  a_best_matrix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s1_valid_r |-> (is_best == chk_unbeaten));

  // Fixed two-cycle latency
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && s1_valid_r |=> o_valid);
  a_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(s1_valid_r));

  // Survivor set
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> ($countones(
      o_surv_valid
  ) == chk_expect_r));
  a_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> chk_distinct_ok);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> chk_order_ok);
  a_competing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> chk_competing_ok);
  a_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> chk_tag_ok);

  // One best candidate, and one when any competes
  a_best_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> $onehot0(is_best));
  a_best_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s1_valid_r && (s1_compete_r != '0) |-> (is_best != '0));

  // Normalization
  a_best_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_surv_valid[0] |-> (o_surv_metric[0] == '0));
  a_best_metric :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_surv_valid[0] |-> (o_best_metric == chk_cmet_r[o_surv_cand[0]]));
`endif

endmodule
