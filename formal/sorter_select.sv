// Formal harness of the path sorter: survivors against a selection by counting

// Checks, bound into the sorter. The order of the candidates is computed from
// the inputs and compared with the stage-1 registers, and one cycle later the
// survivors are checked against that order. Splitting the proof at the pipeline
// register lets induction use the first check as a lemma for the second.
module cmr_sorter_formal_check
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
    input logic                                i_s1_valid,
    input logic       [2*LMAX-1:0]             i_s1_compete,
    input logic       [2*LMAX-1:0][CMET_W-1:0] i_s1_cmet,
    input logic       [2*LMAX-1:0][2*LMAX-1:0] i_s1_ahead,
    input logic                                i_out_valid,
    input logic       [  LMAX-1:0]             i_surv_valid,
    input logic       [  LMAX-1:0][CAND_W-1:0] i_surv_cand,
    input logic       [  LMAX-1:0][  PM_W-1:0] i_surv_metric,
    input logic       [CMET_W-1:0]             i_best_metric
);

  localparam int unsigned NUM_CAND = 2 * LMAX;
  localparam logic [CMET_W-1:0] PM_SAT = CMET_W'((1 << PM_W) - 1);

  // Inputs one cycle back
  logic [1:0] valid_r;
  list_code_e list_code_r;
  logic [LMAX-1:0][PM_W-1:0] metric_r;
  logic [LMAX-1:0] occupied_r;
  logic [NUM_CAND-1:0] cand_valid_r;
  logic [NUM_CAND-1:0][PEN_W-1:0] penalty_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[0], i_valid};
    end
    list_code_r <= i_list_code;
    metric_r <= i_metric;
    occupied_r <= i_occupied;
    cand_valid_r <= i_cand_valid;
    penalty_r <= i_penalty;
  end

  // Competing candidates and their metrics
  logic [NUM_CAND-1:0] compete;
  logic [NUM_CAND-1:0][CMET_W-1:0] cand_metric;

  always_comb begin
    for (int c = 0; c < NUM_CAND; c++) begin
      compete[c] = cand_valid_r[c] && occupied_r[c/2] && (c / 2 < list_size(list_code_r));
      cand_metric[c] = CMET_W'(metric_r[c/2]) + CMET_W'(penalty_r[c]);
    end
  end

  // Which candidate beats which, on the stage-1 metrics once they are checked
  // against the sums above
  logic [NUM_CAND-1:0][NUM_CAND-1:0] beats;

  always_comb begin
    for (int j = 0; j < NUM_CAND; j++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        beats[j][c] = i_s1_compete[j] && ((i_s1_cmet[j] < i_s1_cmet[c]) ||
                                          ((i_s1_cmet[j] == i_s1_cmet[c]) && (j < c)));
      end
    end
  end

  // Stage-1 registers one cycle later. Once they are checked against the
  // order above, the survivors are checked against a ranking of them.
  int unsigned list_d;
  logic [NUM_CAND-1:0] compete_r;
  logic [NUM_CAND-1:0][CMET_W-1:0] cand_metric_r;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] beats_r;

  always_ff @(posedge i_clk) begin
    list_d <= list_size(list_code_r);
    compete_r <= i_s1_compete;
    cand_metric_r <= i_s1_cmet;
    beats_r <= i_s1_ahead;
  end

  // Expected selection: a candidate's rank is the number of candidates that
  // beat it (at most 15), and survivor r is the candidate of rank r when r is below L. The
  // order is strict and total, so every rank below the number of competing
  // candidates is taken by exactly one candidate. We gather the expected values
  // with an OR over the candidates of each rank and let slot r be valid when
  // rank r is taken, which keeps that counting argument out of the solver.
  logic [NUM_CAND-1:0][CAND_W-1:0] beaten_by;
  logic [LMAX-1:0] rank_taken;
  logic [CMET_W-1:0] best;
  logic [LMAX-1:0] expect_valid;
  logic [LMAX-1:0][CAND_W-1:0] expect_cand;
  logic [LMAX-1:0][PM_W-1:0] expect_metric;

  always_comb begin
    for (int c = 0; c < NUM_CAND; c++) begin
      beaten_by[c] = '0;
      for (int j = 0; j < NUM_CAND; j++) begin
        if (j != c) beaten_by[c] = beaten_by[c] + CAND_W'(beats_r[j][c]);
      end
    end

    best = '0;
    for (int c = 0; c < NUM_CAND; c++) begin
      if (compete_r[c] && (beaten_by[c] == '0)) best = best | cand_metric_r[c];
    end

    expect_cand = '0;
    expect_metric = '0;
    rank_taken = '0;
    for (int r = 0; r < LMAX; r++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        if (compete_r[c] && (beaten_by[c] == CAND_W'(r))) begin
          rank_taken[r] = 1'b1;
          expect_cand[r] = expect_cand[r] | CAND_W'(c);
          expect_metric[r] = expect_metric[r] | ((cand_metric_r[c] - best > PM_SAT) ?
              PM_W'(PM_SAT) : PM_W'(cand_metric_r[c] - best));
        end
      end
      expect_valid[r] = (r < list_d) && rank_taken[r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      // Stage 1 holds the order of the previous cycle's inputs
      assert (i_s1_valid == valid_r[0]);
      if (i_s1_valid) begin
        assert (i_s1_compete == compete);
        assert (i_s1_cmet == cand_metric);
        assert (i_s1_ahead == beats);
      end

      // Survivors two cycles after the inputs
      assert (i_out_valid == valid_r[1]);
      if (i_out_valid) begin
        assert (i_surv_valid == expect_valid);
        if (rank_taken[0]) assert (i_best_metric == best);
        for (int r = 0; r < LMAX; r++) begin
          if (expect_valid[r]) begin
            assert (i_surv_cand[r] == expect_cand[r]);
            assert (i_surv_metric[r] == expect_metric[r]);
          end
        end
      end
    end
  end

endmodule

// Sorter with free inputs at one list size
module cmr_sorter_formal
  import cmr_pkg::*;
#(
    parameter int unsigned LIST = 8
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_valid,
    input logic [  LMAX-1:0][ PM_W-1:0] i_metric,
    input logic [  LMAX-1:0]            i_occupied,
    input logic [2*LMAX-1:0]            i_cand_valid,
    input logic [2*LMAX-1:0][PEN_W-1:0] i_penalty
);

  localparam list_code_e LIST_CODE = (LIST == 2) ? LIST_2 : (LIST == 4) ? LIST_4 : LIST_8;

  logic                          o_valid;
  logic [  LMAX-1:0]             o_surv_valid;
  logic [  LMAX-1:0][CAND_W-1:0] o_surv_cand;
  logic [  LMAX-1:0][  PM_W-1:0] o_surv_metric;
  logic [CMET_W-1:0]             o_best_metric;

  cmr_path_sorter u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_list_code  (LIST_CODE),
      .i_metric     (i_metric),
      .i_occupied   (i_occupied),
      .i_cand_valid (i_cand_valid),
      .i_penalty    (i_penalty),
      .o_valid      (o_valid),
      .o_surv_valid (o_surv_valid),
      .o_surv_cand  (o_surv_cand),
      .o_surv_metric(o_surv_metric),
      .o_best_metric(o_best_metric)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

endmodule

bind cmr_path_sorter cmr_sorter_formal_check u_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_valid      (i_valid),
    .i_list_code  (i_list_code),
    .i_metric     (i_metric),
    .i_occupied   (i_occupied),
    .i_cand_valid (i_cand_valid),
    .i_penalty    (i_penalty),
    .i_s1_valid   (s1_valid_r),
    .i_s1_compete (s1_compete_r),
    .i_s1_cmet    (s1_cmet_r),
    .i_s1_ahead   (s1_ahead_r),
    .i_out_valid  (o_valid),
    .i_surv_valid (o_surv_valid),
    .i_surv_cand  (o_surv_cand),
    .i_surv_metric(o_surv_metric),
    .i_best_metric(o_best_metric)
);
