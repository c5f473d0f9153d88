// Selection checker of the path sorter, bound into every cmr_path_sorter
module cmr_path_sorter_sva
  import cmr_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_valid,
    input list_code_e                          i_list_code,
    input logic       [  LMAX-1:0][  PM_W-1:0] i_metric,
    input logic       [  LMAX-1:0]             i_occupied,
    input logic       [2*LMAX-1:0]             i_cand_valid,
    input logic       [2*LMAX-1:0][ PEN_W-1:0] i_penalty,
    input logic                                i_out_valid,
    input logic       [  LMAX-1:0]             i_surv_valid,
    input logic       [  LMAX-1:0][CAND_W-1:0] i_surv_cand,
    input logic       [  LMAX-1:0][  PM_W-1:0] i_surv_metric,
    input logic       [CMET_W-1:0]             i_best_metric,
    // Stage 2
    input logic                                i_s1_valid,
    input logic       [2*LMAX-1:0][CMET_W-1:0] i_s1_cmet,
    input logic       [CMET_W-1:0]             i_best,
    input logic       [2*LMAX-1:0][  PM_W-1:0] i_norm
);

  localparam int unsigned NUM_CAND = 2 * LMAX;
  localparam logic [CMET_W-1:0] PM_SAT = CMET_W'((1 << PM_W) - 1);

  // Inputs two cycles back
  logic [1:0] valid_r;
  list_code_e list_code_r[2];
  logic [1:0][LMAX-1:0][PM_W-1:0] metric_r;
  logic [1:0][LMAX-1:0] occupied_r;
  logic [1:0][NUM_CAND-1:0] cand_valid_r;
  logic [1:0][NUM_CAND-1:0][PEN_W-1:0] penalty_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[0], i_valid};
    end
    list_code_r[1] <= list_code_r[0];
    list_code_r[0] <= i_list_code;
    metric_r <= {metric_r[0], i_metric};
    occupied_r <= {occupied_r[0], i_occupied};
    cand_valid_r <= {cand_valid_r[0], i_cand_valid};
    penalty_r <= {penalty_r[0], i_penalty};
  end

  // Expected selection: a candidate's rank is the number of candidates that beat it
  int unsigned list;
  logic [NUM_CAND-1:0] compete;
  logic [NUM_CAND-1:0][CMET_W-1:0] cand_metric;
  int unsigned beaten_by[NUM_CAND];
  int unsigned competing;
  logic [CMET_W-1:0] best;
  logic [LMAX-1:0] expect_valid;
  logic [LMAX-1:0][CAND_W-1:0] expect_cand;
  logic [LMAX-1:0][PM_W-1:0] expect_metric;
  logic cand_ok;
  logic metric_ok;

  always_comb begin
    list = list_size(list_code_r[1]);
    competing = 0;
    for (int c = 0; c < NUM_CAND; c++) begin
      compete[c] = cand_valid_r[1][c] && occupied_r[1][c/2] && (c / 2 < list);
      cand_metric[c] = CMET_W'(metric_r[1][c/2]) + CMET_W'(penalty_r[1][c]);
      competing += int'(compete[c]);
    end

    for (int c = 0; c < NUM_CAND; c++) begin
      beaten_by[c] = 0;
      for (int j = 0; j < NUM_CAND; j++) begin
        if (compete[j] && ((cand_metric[j] < cand_metric[c]) ||
                           ((cand_metric[j] == cand_metric[c]) && (j < c)))) begin
          beaten_by[c]++;
        end
      end
    end

    best = '0;
    for (int c = 0; c < NUM_CAND; c++) begin
      if (compete[c] && (beaten_by[c] == 0)) best = cand_metric[c];
    end

    expect_cand   = '0;
    expect_metric = '0;
    for (int r = 0; r < LMAX; r++) begin
      expect_valid[r] = (r < list) && (r < competing);
      for (int c = 0; c < NUM_CAND; c++) begin
        if (compete[c] && (beaten_by[c] == r)) begin
          expect_cand[r] = CAND_W'(c);
          expect_metric[r] = (cand_metric[c] - best > PM_SAT) ? PM_W'(PM_SAT) :
              PM_W'(cand_metric[c] - best);
        end
      end
    end

    cand_ok   = 1'b1;
    metric_ok = 1'b1;
    for (int r = 0; r < LMAX; r++) begin
      if (expect_valid[r] && (i_surv_cand[r] != expect_cand[r])) cand_ok = 1'b0;
      if (expect_valid[r] && (i_surv_metric[r] != expect_metric[r])) metric_ok = 1'b0;
    end
  end

  // Output two cycles after every input
  a_sort_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid == valid_r[1]);

  // The L best candidates in rank order, normalized to the best
  a_sort_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_out_valid |-> (i_surv_valid == expect_valid));
  a_sort_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid |-> cand_ok);
  a_sort_metric :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid |-> metric_ok);
  a_sort_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_out_valid && (competing != 0) |-> (i_best_metric == best));

  // Stage 2 normalizes every candidate against its own best metric
  logic [CMET_W-1:0] distance;
  logic norm_ok;

  always_comb begin
    norm_ok = 1'b1;
    for (int c = 0; c < NUM_CAND; c++) begin
      distance = i_s1_cmet[c] - i_best;
      if (i_norm[c] != (((i_s1_cmet[c] < i_best) || (distance > PM_SAT)) ? PM_W'(PM_SAT) :
                        PM_W'(distance))) begin
        norm_ok = 1'b0;
      end
    end
  end

  a_sort_norm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s1_valid |-> norm_ok);

endmodule

bind cmr_path_sorter cmr_path_sorter_sva u_selection_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (i_valid),
    .i_list_code  (i_list_code),
    .i_metric     (i_metric),
    .i_occupied   (i_occupied),
    .i_cand_valid (i_cand_valid),
    .i_penalty    (i_penalty),
    .i_out_valid  (o_valid),
    .i_surv_valid (o_surv_valid),
    .i_surv_cand  (o_surv_cand),
    .i_surv_metric(o_surv_metric),
    .i_best_metric(o_best_metric),
    .i_s1_valid   (s1_valid_r),
    .i_s1_cmet    (s1_cmet_r),
    .i_best       (best),
    .i_norm       (norm)
);
