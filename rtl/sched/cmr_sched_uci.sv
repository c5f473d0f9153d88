// UCI pass of expansion, built only in the base-station build. Each cycle of
// the pass takes the lowest group of four UCI descriptors that holds a VALID
// one, so a group without one costs no cycle. Stage 0 picks the group and packs
// its VALID descriptors by rank, stage 1 works out K, the PC bits, N and the
// out-of-range tests, and stage 2 gives the entries to the list writes of
// expansion in the same cycle as a descriptor's stage 2 there.
module cmr_sched_uci
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_running,
    input  logic                       i_first,
    input  uci_bank_t                  i_uci,
    output logic                       o_pass,
    output logic                       o_valid,
    output logic       [UCI_GROUP-1:0] o_live,
    output logic       [          2:0] o_count,
    output job_entry_t [UCI_GROUP-1:0] o_job,
    output uci_entry_t [UCI_GROUP-1:0] o_uci
);

  localparam int unsigned GROUP_IDX_W = $clog2(UCI_GROUPS);
  localparam int unsigned RANK_W = $clog2(UCI_GROUP);
  localparam int unsigned WIDE_K_W = UCI_A_W + 1;
  localparam int unsigned END_W = SB_IDX_W + 1;
  localparam int unsigned CRC6_A_MAX = UCI_A_CRC11 - 1;
  localparam int unsigned UCI_K_MAX = K_MAX;
  localparam int unsigned NUM_TESTS = 5;

  typedef logic [UCI_GROUPS-1:0] group_vec_t;
  typedef logic [WIDE_K_W-1:0] wide_k_t;

  // Descriptor of a rank, as read
  typedef struct packed {
    logic [UCI_IDX_W-1:0]   idx;
    logic [UCI_START_W-1:0] start;
    logic [UCI_E_W-1:0]     e;
    logic [UCI_A_W-1:0]     a;
  } raw_t;

  // Descriptor of a rank with its derived fields and range tests
  typedef struct packed {
    logic [UCI_IDX_W-1:0]   idx;
    logic [UCI_START_W-1:0] start;
    logic [UCI_E_W-1:0]     e;
    logic [UCI_A_W-1:0]     a;
    k_len_t                 k;
    logic                   crc6;
    logic                   pc;
    logic                   pc_wm;
    n_log_t                 n_log;
    logic [NUM_TESTS-1:0]   bad;
  } calc_t;

  // Group walk
  group_vec_t group_valid;
  group_vec_t pend;
  group_vec_t pick;
  group_vec_t left_r;
  logic pass;
  logic [GROUP_IDX_W-1:0] group_idx;
  uci_desc_t [UCI_GROUP-1:0] group;

  // Stage 0 packing
  raw_t [UCI_GROUP-1:0] s0_raw;
  logic [UCI_GROUP-1:0] s0_live;

  // Stage 1
  logic s1_valid_r;
  logic [UCI_GROUP-1:0] s1_live_r;
  raw_t [UCI_GROUP-1:0] s1_raw_r;
  calc_t [UCI_GROUP-1:0] s1_calc;

  // Stage 2
  logic s2_valid_r;
  logic [UCI_GROUP-1:0] s2_live_r;
  calc_t [UCI_GROUP-1:0] s2_calc_r;

  // Group walk: the groups left are taken from the table in the first cycle
  always_comb begin
    for (int g = 0; g < UCI_GROUPS; g++) begin
      group_valid[g] = 1'b0;
      for (int i = 0; i < UCI_GROUP; i++) begin
        group_valid[g] = group_valid[g] | i_uci[UCI_GROUP*g+i].valid;
      end
    end
    pend = i_first ? group_valid : left_r;
    pass = i_running && (pend != '0);
    pick = pend & (~pend + group_vec_t'(1));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else if (i_running) begin
      left_r <= pend & ~pick;
    end else begin
      left_r <= '0;
    end
  end

  // Stage 0: group read and packing by rank
  always_comb begin
    logic [RANK_W:0] rank;
    group_idx = '0;
    group = '0;
    for (int g = 0; g < UCI_GROUPS; g++) begin
      if (pick[g]) begin
        group_idx = GROUP_IDX_W'(g);
        group = i_uci[UCI_GROUP*g+:UCI_GROUP];
      end
    end
    rank   = '0;
    s0_raw = '0;
    for (int i = 0; i < UCI_GROUP; i++) begin
      if (group[i].valid) begin
        s0_raw[rank[RANK_W-1:0]].idx = {group_idx, RANK_W'(i)};
        s0_raw[rank[RANK_W-1:0]].start = group[i].start;
        s0_raw[rank[RANK_W-1:0]].e = group[i].e;
        s0_raw[rank[RANK_W-1:0]].a = group[i].a;
        rank = rank + (RANK_W + 1)'(1);
      end
    end
    for (int r = 0; r < UCI_GROUP; r++) begin
      s0_live[r] = pass && (rank > (RANK_W + 1)'(r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_live_r  <= '0;
    end else begin
      s1_valid_r <= pass;
      s1_live_r  <= s0_live;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_raw_r <= s0_raw;
  end

  // Stage 1: K, PC bits, N and the range tests. N is only used in range, where
  // K fits its 8 bits.
  always_comb begin
    for (int r = 0; r < UCI_GROUP; r++) begin
      wide_k_t k_wide;
      logic [END_W-1:0] sb_end;
      logic [END_W-1:0] e_plus;
      logic [END_W-1:0] k_need;
      logic [END_W-1:0] k_margin;
      logic crc6;
      logic pc;
      crc6 = (s1_raw_r[r].a <= UCI_A_W'(CRC6_A_MAX));
      k_wide = wide_k_t'(s1_raw_r[r].a) + (crc6 ? wide_k_t'(CRC6_W) : wide_k_t'(CRC11_W));
      pc = (k_wide >= wide_k_t'(PC_K_MIN)) && (k_wide <= wide_k_t'(PC_K_MAX));
      sb_end = (END_W'(s1_raw_r[r].start) << 2) + END_W'(s1_raw_r[r].e);
      k_need = END_W'(k_wide) + (pc ? END_W'(PC_MAX) : END_W'(0));
      // E - K + 3 > 192 without a subtraction
      e_plus = END_W'(s1_raw_r[r].e) + END_W'(PC_MAX);
      k_margin = END_W'(k_wide) + END_W'(PC_WM_MARGIN);
      s1_calc[r].idx = s1_raw_r[r].idx;
      s1_calc[r].start = s1_raw_r[r].start;
      s1_calc[r].e = s1_raw_r[r].e;
      s1_calc[r].a = s1_raw_r[r].a;
      s1_calc[r].k = k_len_t'(k_wide);
      s1_calc[r].crc6 = crc6;
      s1_calc[r].pc = pc;
      s1_calc[r].pc_wm = pc && (e_plus > k_margin);
      s1_calc[r].n_log = n_log_of(k_len_t'(k_wide), s1_raw_r[r].e, UCI_NLOG_MAX);
      s1_calc[r].bad[0] = (s1_raw_r[r].a < UCI_A_W'(UCI_A_MIN));
      s1_calc[r].bad[1] = (k_wide > wide_k_t'(UCI_K_MAX));
      s1_calc[r].bad[2] = (k_need > END_W'(s1_raw_r[r].e));
      s1_calc[r].bad[3] = (s1_raw_r[r].e > UCI_E_W'(UCI_E_MAX));
      s1_calc[r].bad[4] = (sb_end > END_W'(MAX_SB));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_live_r  <= '0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_live_r  <= s1_live_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_calc_r <= s1_calc;
  end

  // Stage 2: list entries. An out-of-range job keeps its descriptor fields
  // for the record, and A, K and the PC bits are zero. Its n_log is that of
  // K = 0, the smallest code.
  always_comb begin
    o_count = '0;
    for (int r = 0; r < UCI_GROUP; r++) begin
      logic range_bad;
      range_bad = (|s2_calc_r[r].bad) || (s2_calc_r[r].n_log > n_log_t'(NLOG_MAX));
      o_job[r] = '0;
      o_job[r].desc = desc_idx_t'(s2_calc_r[r].idx);
      o_job[r].rnti_mask = rnti_mask_t'(1);
      o_uci[r] = '0;
      o_uci[r].uci = 1'b1;
      o_uci[r].first_sb = SB_IDX_W'(s2_calc_r[r].start) << 2;
      o_uci[r].e = e_len_t'(s2_calc_r[r].e);
      o_uci[r].crc_kind = s2_calc_r[r].crc6 ? CRC_6 : CRC_11;
      o_uci[r].out_of_range = range_bad;
      o_uci[r].uci_a = s2_calc_r[r].a;
      o_job[r].n_log = n_log_t'(NLOG_MIN);
      if (!range_bad) begin
        o_job[r].a = pay_len_t'(s2_calc_r[r].a);
        o_job[r].n_log = s2_calc_r[r].n_log;
        o_uci[r].k = s2_calc_r[r].k;
        o_uci[r].n_pc = s2_calc_r[r].pc ? 2'(PC_MAX) : 2'd0;
        o_uci[r].n_pc_wm = s2_calc_r[r].pc_wm;
      end
      if (s2_live_r[r]) begin
        o_count = o_count + 3'd1;
      end
    end
  end

  assign o_pass  = pass;
  assign o_valid = s2_valid_r;
  assign o_live  = s2_live_r;

`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick))
  else $error("more than one UCI group picked");

  a_live_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (s2_live_r[0] && ((s2_live_r & (s2_live_r + UCI_GROUP'(1))) == '0)))
  else $error("UCI ranks not packed from rank 0");

  a_live_only_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !s2_valid_r |-> s2_live_r == '0)
  else $error("UCI rank live outside the pass");
`endif

endmodule
