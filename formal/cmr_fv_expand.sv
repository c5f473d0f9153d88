// Proof harness of the expansion contract that the scheduler proof relies on
module cmr_fv_expand
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
#(
    parameter int unsigned LIST_LEN = 4,
    parameter int unsigned DESC_LEN = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,
    input logic [DESC_LEN-1:0] i_desc_valid,
    input logic [DESC_LEN-1:0] i_desc_css,
    input logic [DESC_LEN-1:0] i_desc_seed,
    input logic [DESC_LEN-1:0][1:0] i_desc_cce,
    input al_code_t [DESC_LEN-1:0] i_desc_al,
    input logic [DESC_LEN-1:0][NUM_SIZE-1:0] i_desc_sizes,
    input logic [DESC_LEN-1:0][1:0] i_desc_rnti,
    input logic [NUM_SIZE-1:0][1:0] i_size_pick,
    input logic [NUM_SEED-1:0] i_cinit,
    input logic [NUM_PBCH-1:0] i_pbch_valid,
    input logic [NUM_PBCH-1:0] i_pbch_cce,
    input logic [NUM_PBCH-1:0][2:0] i_pbch_v,
    input logic [1:0] i_pbch_nid,
    input lmax_code_e i_pbch_lmax
);

  localparam int unsigned AGE_DONE = 2 * DESC_LEN + 3;
  localparam int unsigned AGE_W = 4;
  localparam bit HARNESS_UCI_EN = 1'b0;

  // Descriptors, sizes and seeds from a small set
  desc_t [NUM_DESC-1:0] desc;
  pay_len_t [NUM_SIZE-1:0] size;
  logic [NUM_SEED-1:0][CINIT_W-1:0] cinit;

  always_comb begin
    desc = '0;
    for (int d = 0; d < DESC_LEN; d++) begin
      desc[d].valid = i_desc_valid[d];
      desc[d].css = i_desc_css[d];
      desc[d].seed_sel = i_desc_seed[d];
      desc[d].cce = cce_t'(i_desc_cce[d]);
      desc[d].al = i_desc_al[d];
      desc[d].size_mask = i_desc_sizes[d];
      desc[d].rnti_mask = rnti_mask_t'(i_desc_rnti[d]);
    end
    for (int s = 0; s < NUM_SIZE; s++) begin
      size[s] = size_of_pick(i_size_pick[s]);
    end
    for (int s = 0; s < NUM_SEED; s++) begin
      cinit[s] = CINIT_W'(i_cinit[s]);
    end
  end

  // PBCH descriptors and cell, held for the walk as the register file holds its bank
  pbch_desc_t [NUM_PBCH-1:0] pbch_desc;
  pbch_cfg_t pbch_cfg;

  always_comb begin
    pbch_desc = '0;
    pbch_cfg  = '0;
    for (int i = 0; i < NUM_PBCH; i++) begin
      pbch_desc[i].valid = i_pbch_valid[i];
      pbch_desc[i].cce = cce_t'(i_pbch_cce[i]) << 3;
      pbch_desc[i].v = i_pbch_v[i];
    end
    pbch_cfg.n_id = NID_W'(i_pbch_nid);
    pbch_cfg.lmax = i_pbch_lmax;
  end

  // No UCI descriptors in the phone build
  uci_bank_t uci;

  assign uci = '0;

  `include "cmr_fv_expand_env.svh"

  // Previous cycle, beyond the shared registers
  logic [1:0] done_r;

  always_ff @(posedge i_clk) begin
    done_r <= done;
  end

  a_pbch_stable :
  assume property (@(posedge i_clk)
    !step || !running || !u_expand.s1_valid_r ||
    ((i_pbch_valid == $past(
      i_pbch_valid
  )) && (i_pbch_cce == $past(
      i_pbch_cce
  )) && (i_pbch_v == $past(
      i_pbch_v
  )) && (i_pbch_nid == $past(
      i_pbch_nid
  )) && (i_pbch_lmax == $past(
      i_pbch_lmax
  ))));

  // PBCH jobs each context must end with, from the bank of its walk
  localparam int unsigned PBCH_CNT_W = $clog2(NUM_PBCH + 1);

  pbch_desc_t [1:0][NUM_PBCH-1:0] walk_desc_r;
  pbch_cfg_t [1:0] walk_cfg_r;
  logic [1:0][PBCH_CNT_W-1:0] walk_cnt;
  job_entry_t [1:0][NUM_PBCH-1:0] walk_entry;

  always_ff @(posedge i_clk) begin
    if (running) begin
      walk_desc_r[u_expand.ctx_r] <= pbch_desc;
      walk_cfg_r[u_expand.ctx_r]  <= pbch_cfg;
    end
  end

  always_comb begin
    walk_entry = '0;
    for (int c = 0; c < 2; c++) begin
      walk_cnt[c] = '0;
      for (int i = 0; i < NUM_PBCH; i++) begin
        if (walk_desc_r[c][i].valid) begin
          walk_entry[c][walk_cnt[c][1:0]].desc = desc_idx_t'(i);
          walk_entry[c][walk_cnt[c][1:0]].cce = walk_desc_r[c][i].cce;
          walk_entry[c][walk_cnt[c][1:0]].v = walk_desc_r[c][i].v &
              ((walk_cfg_r[c].lmax == LMAX_4) ? 3'b011 : 3'b111);
          walk_cnt[c] = walk_cnt[c] + PBCH_CNT_W'(1);
        end
      end
      for (int r = 0; r < NUM_PBCH; r++) begin
        walk_entry[c][r].al = al_code_t'(PBCH_AL_CODE);
        walk_entry[c][r].a = pay_len_t'(PBCH_A);
        walk_entry[c][r].n_log = n_log_t'(PBCH_NLOG);
        walk_entry[c][r].cinit = CINIT_W'(walk_cfg_r[c].n_id);
        walk_entry[c][r].rnti_mask = rnti_mask_t'(1);
        walk_entry[c][r].pbch = 1'b1;
      end
    end
  end

  // Contract, per context
  for (genvar c = 0; c < 2; c++) begin : g_ctx
    logic opened_now;
    assign opened_now = open_r && (open_ctx_prev_r == 1'(c));

    // PDCCH jobs stay below the PBCH reservation during the walk
    f_pbch_reserved :
    assert property (@(posedge i_clk)
      !step || !opened_r[c] || done[c] || (age_r[c] < AGE_W'(3)) ||
      ((JOB_CNT_W + 1)'(count[c]) + (JOB_CNT_W + 1)'(walk_cnt[c]) <=
       (JOB_CNT_W + 1)'(LIST_LEN)));

    // A finished list ends with every PBCH job, in descriptor order, after every
    // PDCCH job
    f_pbch_count :
    assert property (@(posedge i_clk)
      !step || !opened_r[c] || !done[c] || (count[c] >= job_cnt_t'(walk_cnt[c])));

    for (genvar j = 0; j < LIST_LEN; j++) begin : g_entry
      logic in_list;
      logic is_pbch;
      logic [JOB_CNT_W:0] rank;
      assign in_list = JOB_CNT_W'(j) < count[c];
      assign is_pbch = (JOB_CNT_W + 1)'(j) + (JOB_CNT_W + 1)'(walk_cnt[c]) >=
                       (JOB_CNT_W + 1)'(count[c]);
      assign rank = (JOB_CNT_W + 1)'(j) + (JOB_CNT_W + 1)'(walk_cnt[c]) -
                    (JOB_CNT_W + 1)'(count[c]);

      f_pbch_kind :
      assert property (@(posedge i_clk)
        !step || !opened_r[c] || !done[c] || !in_list || (jobs[c][j].pbch == is_pbch));

      f_pbch_entry :
      assert property (@(posedge i_clk)
        !step || !opened_r[c] || !done[c] || !in_list || !is_pbch ||
        (jobs[c][j] == walk_entry[c][rank[1:0]]));
    end

    // Done falls at the open and rises a fixed time after it
    f_done_time :
    assert property (@(posedge i_clk)
      !i_rst_n || !opened_r[c] || (done[c] == (age_r[c] >= AGE_W'(AGE_DONE))));

    f_stage2_window :
    assert property (@(posedge i_clk)
      !i_rst_n || !u_expand.s2_valid_r || (u_expand.s2_ctx_r != 1'(c)) ||
      (opened_r[c] && !done[c]));

    // A finished list no longer changes
    f_list_final :
    assert property (@(posedge i_clk) !step || opened_now || !done_r[c] || (jobs[c] == jobs_r[c]));
  end

  // The walk takes 2 x DESC_LEN cycles after the open
  f_running :
  assert property (@(posedge i_clk)
    !i_rst_n || (running == (opened_r[!open_ctx_r] && (age_r[!open_ctx_r] >= AGE_W'(1)) &&
                             (age_r[!open_ctx_r] <= AGE_W'(2 * DESC_LEN)))));

  logic unused;
  assign unused = ^{skipped, skip_event};

endmodule
