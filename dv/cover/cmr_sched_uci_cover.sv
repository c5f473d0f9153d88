// Cover points of the UCI pass of expansion, bound into the base-station build only
module cmr_sched_uci_cover
  import cmr_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_running,
    input logic            i_first,
    input uci_bank_t       i_uci,
    input logic            i_valid,
    input logic      [3:0] i_live,
    input logic      [4:0] i_bad_rank0,
    input logic      [4:0] i_bad_rank1,
    input logic      [4:0] i_bad_rank2,
    input logic      [4:0] i_bad_rank3,
    input n_log_t          i_n_log_rank0,
    input n_log_t          i_n_log_rank1,
    input n_log_t          i_n_log_rank2,
    input n_log_t          i_n_log_rank3
);

  localparam int unsigned RANKS = 4;

  // Reasons in the order of the range tests
  localparam int unsigned BAD_A_LOW = 0;
  localparam int unsigned BAD_K_HIGH = 1;
  localparam int unsigned BAD_K_PC_OVER_E = 2;
  localparam int unsigned BAD_E_HIGH = 3;
  localparam int unsigned BAD_PAST_BANK = 4;

  // VALID descriptors of the table as the pass begins
  logic pass_start;
  int unsigned valid_count;

  assign pass_start = i_running && i_first;

  always_comb begin
    valid_count = 0;
    for (int i = 0; i < NUM_UCI; i++) valid_count += int'(i_uci[i].valid);
  end

  cp_uci_table_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pass_start && (valid_count == 0));
  cp_uci_table_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pass_start && (valid_count == 1));
  cp_uci_table_several :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_start && (valid_count > 1) && (valid_count < NUM_UCI));
  cp_uci_table_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pass_start && (valid_count == NUM_UCI));

  // Out-of-range reasons of the live ranks leaving the pass. A rank may hold
  // more than one reason.
  logic [RANKS-1:0][4:0] bad;
  logic [RANKS-1:0] n_high;
  logic [4:0] reason;
  logic reason_n_high;

  assign bad = {i_bad_rank3, i_bad_rank2, i_bad_rank1, i_bad_rank0};
  assign n_high = {
    i_n_log_rank3 > n_log_t'(NLOG_MAX),
    i_n_log_rank2 > n_log_t'(NLOG_MAX),
    i_n_log_rank1 > n_log_t'(NLOG_MAX),
    i_n_log_rank0 > n_log_t'(NLOG_MAX)
  };

  always_comb begin
    reason = '0;
    reason_n_high = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      if (i_valid && i_live[r]) begin
        reason = reason | bad[r];
        reason_n_high = reason_n_high || n_high[r];
      end
    end
  end

  cp_uci_range_a_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason[BAD_A_LOW]);
  cp_uci_range_k_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason[BAD_K_HIGH]);
  cp_uci_range_n_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason_n_high);
  cp_uci_range_k_pc_over_e :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason[BAD_K_PC_OVER_E]);
  cp_uci_range_e_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason[BAD_E_HIGH]);
  cp_uci_range_past_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reason[BAD_PAST_BANK]);

endmodule

bind cmr_sched_uci cmr_sched_uci_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_running    (i_running),
    .i_first      (i_first),
    .i_uci        (i_uci),
    .i_valid      (s2_valid_r),
    .i_live       (s2_live_r),
    .i_bad_rank0  (s2_calc_r[0].bad),
    .i_bad_rank1  (s2_calc_r[1].bad),
    .i_bad_rank2  (s2_calc_r[2].bad),
    .i_bad_rank3  (s2_calc_r[3].bad),
    .i_n_log_rank0(s2_calc_r[0].n_log),
    .i_n_log_rank1(s2_calc_r[1].n_log),
    .i_n_log_rank2(s2_calc_r[2].n_log),
    .i_n_log_rank3(s2_calc_r[3].n_log)
);
