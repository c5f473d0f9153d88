// Cover points of UCI jobs in rate recovery, present in the base-station build only
module cmr_rate_uci_cover
  import cmr_pkg::*;
#(
    parameter bit UCI_EN = 1'b0
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_start,
    input logic                  i_ready,
    input job_t                  i_job,
    input logic                  i_uci,
    input logic                  i_acc_valid,
    input logic   [LLR_WORD-1:0] i_acc_en,
    input llr_t   [LLR_WORD-1:0] i_acc_old,
    input ch_sb_t [LLR_WORD-1:0] i_acc_value
);

  localparam int unsigned PROD_W = 16;
  localparam int unsigned SUM_W = LLR_W + 1;

  typedef logic signed [SUM_W-1:0] sum_t;

  if (UCI_EN) begin : g_uci
    logic start;
    logic [PROD_W-1:0] code_len;
    logic [PROD_W-1:0] e;
    logic [PROD_W-1:0] e_x7;
    logic [PROD_W-1:0] k_x16;
    logic saturated;

    assign start = i_start && i_ready && i_job.uci;
    assign code_len = PROD_W'(1) << i_job.n_log;
    assign e = PROD_W'(i_job.e);
    assign e_x7 = 7 * e;
    assign k_x16 = PROD_W'(i_job.k) << 4;

    // Repetition, puncturing and shortening
    cp_uci_rate_repeat :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (e > code_len));
    cp_uci_rate_puncture :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start && (e < code_len) && (k_x16 <= e_x7));
    cp_uci_rate_shorten :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start && (e < code_len) && (k_x16 > e_x7));

    // Mother code lengths
    cp_uci_n32 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_job.n_log == n_log_t'(5)));
    cp_uci_n64 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_job.n_log == n_log_t'(6)));
    cp_uci_n128 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_job.n_log == n_log_t'(7)));
    cp_uci_n256 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_job.n_log == n_log_t'(8)));
    cp_uci_n512 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_job.n_log == n_log_t'(9)));

    // Codes with PC bits, without and with the minimum-weight one
    cp_uci_pc_wm0 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start && (i_job.n_pc != '0) && !i_job.n_pc_wm);
    cp_uci_pc_wm1 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        start && (i_job.n_pc != '0) && i_job.n_pc_wm);

    // Combining that saturates an LLR of a UCI job
    always_comb begin
      saturated = 1'b0;
      for (int lane = 0; lane < LLR_WORD; lane++) begin
        sum_t sum;
        sum = sum_t'(i_acc_old[lane]) + sum_t'(i_acc_value[lane]);
        if (i_acc_en[lane] && ((sum > sum_t'(LLR_MAX)) || (sum < -sum_t'(LLR_MAX))))
          saturated = 1'b1;
      end
    end

    cp_uci_combine_saturate :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_uci && i_acc_valid && saturated);
  end

endmodule

bind cmr_rate_recovery cmr_rate_uci_cover #(
    .UCI_EN(UCI_EN)
) u_uci_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_start    (i_start),
    .i_ready    (o_ready),
    .i_job      (i_job),
    .i_uci      (uci_r),
    .i_acc_valid(acc_valid_r),
    .i_acc_en   (acc_en_r),
    .i_acc_old  (u_llr_buf.acc_old),
    .i_acc_value(acc_value_r)
);
