// Proof harness of expansion in the base-station build: UCI jobs, PDCCH jobs and PBCH jobs
module cmr_fv_expand_uci
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
#(
    parameter  int unsigned LIST_LEN   = 4,
    parameter  int unsigned DESC_LEN   = 1,
    // Four UCI descriptors in three groups (0, 1 and 7) and two PBCH
    // descriptors can be VALID, the rest of both tables is empty
    localparam int unsigned UCI_PICKS  = 4,
    localparam int unsigned PBCH_PICKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,
    input logic [UCI_PICKS-1:0] i_uci_valid,
    input logic [DESC_LEN-1:0] i_desc_valid,
    input logic [DESC_LEN-1:0] i_desc_css,
    input logic [DESC_LEN-1:0][1:0] i_desc_cce,
    input logic [DESC_LEN-1:0][NUM_SIZE-1:0] i_desc_sizes,
    input logic [NUM_SIZE-1:0][1:0] i_size_pick,
    input logic [PBCH_PICKS-1:0] i_pbch_valid
);

  localparam int unsigned UCI_AT[UCI_PICKS] = '{0, 1, 6, 29};
  localparam int unsigned AGE_W = 4;
  localparam int unsigned CNT_W = 3;
  localparam bit HARNESS_UCI_EN = 1'b1;

  // Tables
  uci_bank_t uci;
  desc_t [NUM_DESC-1:0] desc;
  pay_len_t [NUM_SIZE-1:0] size;
  logic [NUM_SEED-1:0][CINIT_W-1:0] cinit;
  pbch_desc_t [NUM_PBCH-1:0] pbch_desc;
  pbch_cfg_t pbch_cfg;

  always_comb begin
    uci = '0;
    for (int p = 0; p < UCI_PICKS; p++) begin
      uci[UCI_AT[p]].valid = i_uci_valid[p];
      uci[UCI_AT[p]].start = UCI_START_W'(64 * p);
      uci[UCI_AT[p]].e = UCI_E_W'(216);
      uci[UCI_AT[p]].a = UCI_A_W'(19);
    end
    desc = '0;
    for (int d = 0; d < DESC_LEN; d++) begin
      desc[d].valid = i_desc_valid[d];
      desc[d].css = i_desc_css[d];
      desc[d].cce = cce_t'(i_desc_cce[d]);
      desc[d].al = al_code_t'(1);
      desc[d].size_mask = i_desc_sizes[d];
      desc[d].rnti_mask = rnti_mask_t'(1);
    end
    for (int s = 0; s < NUM_SIZE; s++) begin
      size[s] = size_of_pick(i_size_pick[s]);
    end
    cinit = '0;
    pbch_desc = '0;
    pbch_cfg = '0;
    pbch_cfg.lmax = LMAX_8;
    for (int i = 0; i < PBCH_PICKS; i++) begin
      pbch_desc[i].valid = i_pbch_valid[i];
      pbch_desc[i].cce   = cce_t'(8 * i);
    end
  end

  // The full list holds 32 UCI and four PBCH jobs with room to spare, so the
  // reduced list must hold the UCI and PBCH jobs of a walk as well
  logic [CNT_W-1:0] uci_total;
  logic [CNT_W-1:0] pbch_total;

  always_comb begin
    uci_total = '0;
    for (int p = 0; p < UCI_PICKS; p++) begin
      uci_total = uci_total + CNT_W'(i_uci_valid[p]);
    end
    pbch_total = '0;
    for (int i = 0; i < PBCH_PICKS; i++) begin
      pbch_total = pbch_total + CNT_W'(i_pbch_valid[i]);
    end
  end

  a_fits :
  assume property (@(posedge i_clk)
    (JOB_CNT_W + 1)'(uci_total) + (JOB_CNT_W + 1)'(pbch_total) <= (JOB_CNT_W + 1)'(LIST_LEN));

  `include "cmr_fv_expand_env.svh"

  // UCI flags of the list entries
  logic [1:0][LIST_LEN-1:0] flag;
  logic [1:0][LIST_LEN-1:0] flag_r;
  uci_entry_t [1:0][LIST_LEN-1:0] uci_jobs_r;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int j = 0; j < LIST_LEN; j++) begin
        flag[c][j] = uci_jobs[c][j].uci;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    flag_r <= flag;
    for (int c = 0; c < 2; c++) begin
      uci_jobs_r[c] <= uci_jobs[c][LIST_LEN-1:0];
    end
  end

  // The bank holds still from the first cycle of the walk, in which the UCI
  // pass takes its groups
  a_bank_stable :
  assume property (@(posedge i_clk) !step || !running || u_expand.first_r || ((i_uci_valid == $past(
      i_uci_valid
  )) && (i_desc_valid == $past(
      i_desc_valid
  )) && (i_desc_css == $past(
      i_desc_css
  )) && (i_desc_cce == $past(
      i_desc_cce
  )) && (i_desc_sizes == $past(
      i_desc_sizes
  )) && (i_size_pick == $past(
      i_size_pick
  )) && (i_pbch_valid == $past(
      i_pbch_valid
  ))));

  // Tables of each context's walk
  logic [1:0][ UCI_PICKS-1:0] walk_uci_r;
  logic [1:0][PBCH_PICKS-1:0] walk_pbch_r;

  always_ff @(posedge i_clk) begin
    if (running) begin
      walk_uci_r[u_expand.ctx_r]  <= i_uci_valid;
      walk_pbch_r[u_expand.ctx_r] <= i_pbch_valid;
    end
  end

  // UCI jobs of each walk in descriptor order, the groups they take and the PBCH count
  logic [1:0][CNT_W-1:0] walk_uci_cnt;
  logic [1:0][CNT_W-1:0] walk_pbch_cnt;
  logic [1:0][CNT_W-1:0] walk_groups;
  logic [1:0][UCI_PICKS-1:0][UCI_IDX_W-1:0] walk_idx;

  always_comb begin
    walk_idx = '0;
    for (int c = 0; c < 2; c++) begin
      walk_uci_cnt[c] = '0;
      for (int p = 0; p < UCI_PICKS; p++) begin
        if (walk_uci_r[c][p]) begin
          walk_idx[c][walk_uci_cnt[c][1:0]] = UCI_IDX_W'(UCI_AT[p]);
          walk_uci_cnt[c] = walk_uci_cnt[c] + CNT_W'(1);
        end
      end
      walk_groups[c] = CNT_W'(walk_uci_r[c][0] || walk_uci_r[c][1]) +
                       CNT_W'(walk_uci_r[c][2]) + CNT_W'(walk_uci_r[c][3]);
      walk_pbch_cnt[c] = '0;
      for (int i = 0; i < PBCH_PICKS; i++) begin
        walk_pbch_cnt[c] = walk_pbch_cnt[c] + CNT_W'(walk_pbch_r[c][i]);
      end
    end
  end

  // Properties, per context
  for (genvar c = 0; c < 2; c++) begin : g_ctx
    logic opened_now;
    logic walked;
    logic final_list;
    logic [AGE_W-1:0] done_age;
    logic [JOB_CNT_W:0] uci_end;
    logic [JOB_CNT_W:0] pbch_start;

    assign opened_now = open_r && (open_ctx_prev_r == 1'(c));
    assign walked = step && opened_r[c] && (age_r[c] >= AGE_W'(2));
    assign final_list = walked && done[c];
    assign done_age = AGE_W'(2 * DESC_LEN + 3) + AGE_W'(walk_groups[c]);
    assign uci_end = (JOB_CNT_W + 1)'(walk_uci_cnt[c]);
    assign pbch_start = (JOB_CNT_W + 1)'(count[c]) - (JOB_CNT_W + 1)'(walk_pbch_cnt[c]);

    // The list is final 2 x DESC_LEN + G + 3 cycles after the open
    f_uci_done_time :
    assert property (@(posedge i_clk) !walked || (done[c] == (age_r[c] >= done_age)));

    // A full list has skipped no UCI or PBCH job
    f_uci_count :
    assert property (@(posedge i_clk)
      !final_list ||
      ((JOB_CNT_W + 1)'(count[c]) >= uci_end + (JOB_CNT_W + 1)'(walk_pbch_cnt[c])));

    for (genvar j = 0; j < LIST_LEN; j++) begin : g_entry
      logic in_list;
      logic is_uci;
      logic is_pbch;
      assign in_list = JOB_CNT_W'(j) < count[c];
      assign is_uci  = (JOB_CNT_W + 1)'(j) < uci_end;
      assign is_pbch = (JOB_CNT_W + 1)'(j) >= pbch_start;

      // UCI jobs first in descriptor order, then PDCCH jobs, then PBCH jobs. An
      // entry is UCI or not from the cycle it enters the list.
      f_uci_kind :
      assert property (@(posedge i_clk) !walked || !in_list || (flag[c][j] == is_uci));

      f_uci_entry :
      assert property (@(posedge i_clk)
        !walked || !in_list || !is_uci ||
        (!jobs[c][j].pbch && (jobs[c][j].desc == desc_idx_t'(walk_idx[c][j%UCI_PICKS]))));

      f_uci_pbch_kind :
      assert property (@(posedge i_clk) !final_list || !in_list || (jobs[c][j].pbch == is_pbch));

      // A UCI job does not change once it is in the list, so the core may start
      // it before expansion ends
      f_uci_final :
      assert property (@(posedge i_clk)
        !step || opened_now || !(JOB_CNT_W'(j) < count_r[c]) || !flag_r[c][j] ||
        (flag[c][j] && (jobs[c][j] == jobs_r[c][j]) && (uci_jobs[c][j] == uci_jobs_r[c][j])));
    end
  end

  // The walk takes 2 x DESC_LEN + G cycles after the open
  logic last_ctx;
  assign last_ctx = !open_ctx_r;

  f_uci_running :
  assert property (@(posedge i_clk)
    !i_rst_n || !opened_r[last_ctx] || (age_r[last_ctx] < AGE_W'(2)) ||
    (running == (age_r[last_ctx] <= AGE_W'(2 * DESC_LEN) + AGE_W'(walk_groups[last_ctx]))));

  logic unused;
  assign unused = ^{skipped, skip_event};

endmodule
