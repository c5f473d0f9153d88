// Formal harness of the path sorter: survivors against a selection by counting

// Checks, bound into the sorter. The logic of each stage is checked within its
// cycle, in every state, against the expected values computed from the same
// stage inputs: stage 1 from the sorter's inputs, stage 2 from the stage-1
// registers. Stage 2 selects the best metric with the best mark that stage 1
// registers in two halves, so its check assumes the AND of the halves to be
// the mark that the registered compare matrix gives. The pipeline task
// assumes both stages, stage 2 only where that holds, and checks the stage-1
// registers, the mark among them, and the outputs against the expected values
// registered beside them. Chained, the checks give the survivors two cycles
// after the inputs as the selection below computes them from those inputs.
// Checked within one cycle, the solver compares two circuits over the same
// signals, which keeps 32 candidates within its reach. At the package widths
// the normalization of stage 2 is a lemma of its own task, which the stage-2
// task then assumes.
module cmr_sorter_formal_check
  import cmr_pkg::*;
#(
    parameter int unsigned METRIC_W = PM_W,
    parameter int unsigned PENALTY_W = PEN_W,
    parameter int unsigned SUM_W = CMET_W
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_valid,
    input list_code_e                             i_list_code,
    input logic       [  LMAX-1:0][ METRIC_W-1:0] i_metric,
    input logic       [  LMAX-1:0]                i_occupied,
    input logic       [2*LMAX-1:0]                i_cand_valid,
    input logic       [2*LMAX-1:0][PENALTY_W-1:0] i_penalty,
    input logic       [  LMAX-1:0][   SLOT_W-1:0] i_tag,
    // Stage 1 logic and registers
    input logic       [  LMAX-1:0]                i_s1_slot_ok_nxt,
    input logic       [2*LMAX-1:0]                i_s1_compete_nxt,
    input logic       [2*LMAX-1:0][    SUM_W-1:0] i_s1_cmet_nxt,
    input logic       [2*LMAX-1:0][   2*LMAX-1:0] i_s1_ahead_nxt,
    input logic       [       1:0][   2*LMAX-1:0] i_s1_best_nxt,
    input logic                                   i_s1_valid,
    input logic       [  LMAX-1:0]                i_s1_slot_ok,
    input logic       [2*LMAX-1:0]                i_s1_compete,
    input logic       [2*LMAX-1:0][    SUM_W-1:0] i_s1_cmet,
    input logic       [2*LMAX-1:0][   2*LMAX-1:0] i_s1_ahead,
    input logic       [       1:0][   2*LMAX-1:0] i_s1_best,
    input logic       [  LMAX-1:0][   SLOT_W-1:0] i_s1_tag,
    // Stage 2 logic and output registers
    input logic       [  LMAX-1:0]                i_surv_valid_nxt,
    input logic       [  LMAX-1:0][   CAND_W-1:0] i_surv_cand_nxt,
    input logic       [  LMAX-1:0][ METRIC_W-1:0] i_surv_metric_nxt,
    input logic       [  LMAX-1:0][   SLOT_W-1:0] i_surv_tag_nxt,
    input logic       [ SUM_W-1:0]                i_best_nxt,
    input logic       [2*LMAX-1:0][ METRIC_W-1:0] i_norm,
    input logic                                   i_out_valid,
    input logic       [  LMAX-1:0]                i_surv_valid,
    input logic       [  LMAX-1:0][   CAND_W-1:0] i_surv_cand,
    input logic       [  LMAX-1:0][ METRIC_W-1:0] i_surv_metric,
    input logic       [  LMAX-1:0][   SLOT_W-1:0] i_surv_tag,
    input logic       [ SUM_W-1:0]                i_best_metric
);

  localparam int unsigned NUM_CAND = 2 * LMAX;
  localparam logic [SUM_W-1:0] PM_SAT = SUM_W'((1 << METRIC_W) - 1);

  // Stage 1: slots inside the list size, competing candidates, their metrics
  // and the order on (metric, candidate index). The order is taken on the
  // sums of the sorter once they are checked against the sums here. No
  // candidate beats itself. Half h of the leading mark holds the competing
  // candidates that none of candidates 16h to 16h + 15 beats.
  logic [LMAX-1:0] slot_ok;
  logic [NUM_CAND-1:0] compete;
  logic [NUM_CAND-1:0][SUM_W-1:0] cand_metric;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] beats;
  logic [1:0][NUM_CAND-1:0] leading;

  always_comb begin
    for (int s = 0; s < LMAX; s++) begin
      slot_ok[s] = (s < list_size(i_list_code));
    end
    for (int c = 0; c < NUM_CAND; c++) begin
      compete[c] = i_cand_valid[c] && i_occupied[c/2] && slot_ok[c/2];
      cand_metric[c] = SUM_W'(i_metric[c/2]) + SUM_W'(i_penalty[c]);
    end
    for (int j = 0; j < NUM_CAND; j++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        beats[j][c] = i_s1_compete_nxt[j] && ((i_s1_cmet_nxt[j] < i_s1_cmet_nxt[c]) ||
                                              ((i_s1_cmet_nxt[j] == i_s1_cmet_nxt[c]) && (j < c)));
      end
    end
    for (int c = 0; c < NUM_CAND; c++) begin
      leading[0][c] = compete[c];
      leading[1][c] = compete[c];
      for (int j = 0; j < NUM_CAND; j++) begin
        if (beats[j][c]) leading[j/LMAX][c] = 1'b0;
      end
    end
  end

  // Stage 2 on the stage-1 registers: a candidate's rank is the number of
  // candidates that beat it (at most 31), and survivor r is the candidate of
  // rank r when r is below L. The best candidate is the competing one that
  // nothing beats. The order is strict and total, so every rank below the
  // number of competing candidates is taken by exactly one candidate. We
  // gather the expected values with an OR over the candidates of each rank and
  // let slot r be valid when rank r is taken, which keeps that counting
  // argument out of the solver. Absent survivors read zero.
  logic [NUM_CAND-1:0][CAND_W-1:0] beaten_by;
  logic [NUM_CAND-1:0] unbeaten;
  logic [SUM_W-1:0] best;
  logic [NUM_CAND-1:0][METRIC_W-1:0] expect_norm;
  logic [LMAX-1:0] expect_valid;
  logic [LMAX-1:0][CAND_W-1:0] expect_cand;
  logic [LMAX-1:0][METRIC_W-1:0] expect_metric;
  logic [LMAX-1:0][SLOT_W-1:0] expect_tag;
  logic [SUM_W-1:0] distance;

  always_comb begin
    for (int c = 0; c < NUM_CAND; c++) begin
      beaten_by[c] = '0;
      unbeaten[c]  = i_s1_compete[c];
      for (int j = 0; j < NUM_CAND; j++) begin
        beaten_by[c] = beaten_by[c] + CAND_W'(i_s1_ahead[j][c]);
        if (i_s1_ahead[j][c]) unbeaten[c] = 1'b0;
      end
    end

    best = '0;
    for (int c = 0; c < NUM_CAND; c++) begin
      if (unbeaten[c]) best = best | i_s1_cmet[c];
    end

    // Each candidate's distance from the sorter's own best metric, which the
    // stage-2 check compares with the best above. A candidate below the best,
    // which the order rules out, saturates too, so that the check holds in
    // every state.
    for (int c = 0; c < NUM_CAND; c++) begin
      distance = i_s1_cmet[c] - i_best_nxt;
      expect_norm[c] = (i_s1_cmet[c] < i_best_nxt || distance > PM_SAT) ? METRIC_W'(PM_SAT) :
          METRIC_W'(distance);
    end

    expect_valid = '0;
    expect_cand = '0;
    expect_metric = '0;
    expect_tag = '0;
    for (int r = 0; r < LMAX; r++) begin
      for (int c = 0; c < NUM_CAND; c++) begin
        if (i_s1_slot_ok[r] && i_s1_compete[c] && (beaten_by[c] == CAND_W'(r))) begin
          expect_valid[r] = 1'b1;
          expect_cand[r] = expect_cand[r] | CAND_W'(c);
          expect_metric[r] = expect_metric[r] | expect_norm[c];
          expect_tag[r] = expect_tag[r] | i_s1_tag[c/2];
        end
      end
    end
  end

  // Expected values registered beside the pipeline
  logic valid_r;
  logic [LMAX-1:0] slot_ok_r;
  logic [NUM_CAND-1:0] compete_r;
  logic [NUM_CAND-1:0][SUM_W-1:0] cand_metric_r;
  logic [NUM_CAND-1:0][NUM_CAND-1:0] beats_r;
  logic [1:0][NUM_CAND-1:0] leading_r;
  logic [LMAX-1:0][SLOT_W-1:0] tag_r;
  logic out_valid_r;
  logic [LMAX-1:0] expect_valid_r;
  logic [LMAX-1:0][CAND_W-1:0] expect_cand_r;
  logic [LMAX-1:0][METRIC_W-1:0] expect_metric_r;
  logic [LMAX-1:0][SLOT_W-1:0] expect_tag_r;
  logic [SUM_W-1:0] best_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
      out_valid_r <= i_s1_valid;
    end
    if (i_valid) begin
      slot_ok_r <= slot_ok;
      compete_r <= compete;
      cand_metric_r <= cand_metric;
      beats_r <= beats;
      leading_r <= leading;
      tag_r <= i_tag;
    end
    if (i_s1_valid) begin
      expect_valid_r <= expect_valid;
      expect_cand_r <= expect_cand;
      expect_metric_r <= expect_metric;
      expect_tag_r <= expect_tag;
      best_r <= best;
    end
  end

  // Stage logic, checked in every state
  always_comb begin
    if (i_rst_n) begin
`ifdef SORTER_CHECK_STAGE1
      assert (i_s1_slot_ok_nxt == slot_ok);
      assert (i_s1_compete_nxt == compete);
      assert (i_s1_cmet_nxt == cand_metric);
      assert (i_s1_ahead_nxt == beats);
      assert (i_s1_best_nxt == leading);
`elsif SORTER_CHECK_PIPELINE
      assume (i_s1_slot_ok_nxt == slot_ok);
      assume (i_s1_compete_nxt == compete);
      assume (i_s1_cmet_nxt == cand_metric);
      assume (i_s1_ahead_nxt == beats);
      assume (i_s1_best_nxt == leading);
`endif
`ifdef SORTER_CHECK_NORM
      assert (i_norm == expect_norm);
`elsif SORTER_ASSUME_NORM
      assume (i_norm == expect_norm);
`endif
`ifdef SORTER_CHECK_STAGE2
      assume ((i_s1_best[0] & i_s1_best[1]) == unbeaten);
      assert (i_surv_valid_nxt == expect_valid);
      assert (i_surv_cand_nxt == expect_cand);
      assert (i_surv_metric_nxt == expect_metric);
      assert (i_surv_tag_nxt == expect_tag);
      assert (i_best_nxt == best);
`elsif SORTER_CHECK_PIPELINE
      if ((i_s1_best[0] & i_s1_best[1]) == unbeaten) begin
        assume (i_surv_valid_nxt == expect_valid);
        assume (i_surv_cand_nxt == expect_cand);
        assume (i_surv_metric_nxt == expect_metric);
        assume (i_surv_tag_nxt == expect_tag);
        assume (i_best_nxt == best);
      end
`endif
    end
  end

`ifdef SORTER_CHECK_PIPELINE
  // Pipeline registers
  always_comb begin
    if (i_rst_n) begin
      assert (i_s1_valid == valid_r);
      if (i_s1_valid) begin
        assert (i_s1_slot_ok == slot_ok_r);
        assert (i_s1_compete == compete_r);
        assert (i_s1_cmet == cand_metric_r);
        assert (i_s1_ahead == beats_r);
        assert (i_s1_best == leading_r);
        assert (i_s1_tag == tag_r);
      end
      assert (i_out_valid == out_valid_r);
      if (i_out_valid) begin
        assert (i_surv_valid == expect_valid_r);
        assert (i_surv_cand == expect_cand_r);
        assert (i_surv_metric == expect_metric_r);
        assert (i_surv_tag == expect_tag_r);
        assert (i_best_metric == best_r);
      end
    end
  end
`endif

endmodule

// Sorter with free inputs, the list code among them
module cmr_sorter_formal
  import cmr_pkg::*;
#(
    parameter int unsigned METRIC_W = PM_W,
    parameter int unsigned PENALTY_W = PEN_W,
    parameter int unsigned SUM_W = CMET_W
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_valid,
    input logic       [  LMAX-1:0][ METRIC_W-1:0] i_metric,
    input logic       [  LMAX-1:0]                i_occupied,
    input logic       [2*LMAX-1:0]                i_cand_valid,
    input logic       [2*LMAX-1:0][PENALTY_W-1:0] i_penalty,
    input logic       [  LMAX-1:0][   SLOT_W-1:0] i_tag,
    input list_code_e                             i_list_code
);

  logic                           o_valid;
  logic [ LMAX-1:0]               o_surv_valid;
  logic [ LMAX-1:0][  CAND_W-1:0] o_surv_cand;
  logic [ LMAX-1:0][METRIC_W-1:0] o_surv_metric;
  logic [ LMAX-1:0][  SLOT_W-1:0] o_surv_tag;
  logic [SUM_W-1:0]               o_best_metric;

  cmr_path_sorter #(
      .METRIC_W (METRIC_W),
      .PENALTY_W(PENALTY_W),
      .SUM_W    (SUM_W)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_list_code  (i_list_code),
      .i_metric     (i_metric),
      .i_occupied   (i_occupied),
      .i_cand_valid (i_cand_valid),
      .i_penalty    (i_penalty),
      .i_tag        (i_tag),
      .o_valid      (o_valid),
      .o_surv_valid (o_surv_valid),
      .o_surv_cand  (o_surv_cand),
      .o_surv_metric(o_surv_metric),
      .o_surv_tag   (o_surv_tag),
      .o_best_metric(o_best_metric)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

endmodule

bind cmr_path_sorter cmr_sorter_formal_check #(
    .METRIC_W (METRIC_W),
    .PENALTY_W(PENALTY_W),
    .SUM_W    (SUM_W)
) u_check (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_valid          (i_valid),
    .i_list_code      (i_list_code),
    .i_metric         (i_metric),
    .i_occupied       (i_occupied),
    .i_cand_valid     (i_cand_valid),
    .i_penalty        (i_penalty),
    .i_tag            (i_tag),
    .i_s1_slot_ok_nxt (s1_slot_ok_nxt),
    .i_s1_compete_nxt (s1_compete_nxt),
    .i_s1_cmet_nxt    (s1_cmet_nxt),
    .i_s1_ahead_nxt   (s1_ahead_nxt),
    .i_s1_best_nxt    (s1_best_nxt),
    .i_s1_valid       (s1_valid_r),
    .i_s1_slot_ok     (s1_slot_ok_r),
    .i_s1_compete     (s1_compete_r),
    .i_s1_cmet        (s1_cmet_r),
    .i_s1_ahead       (s1_ahead_r),
    .i_s1_best        (s1_best_r),
    .i_s1_tag         (s1_tag_r),
    .i_surv_valid_nxt (surv_valid_nxt),
    .i_surv_cand_nxt  (surv_cand_nxt),
    .i_surv_metric_nxt(surv_metric_nxt),
    .i_surv_tag_nxt   (surv_tag_nxt),
    .i_best_nxt       (best),
    .i_norm           (norm),
    .i_out_valid      (o_valid),
    .i_surv_valid     (o_surv_valid),
    .i_surv_cand      (o_surv_cand),
    .i_surv_metric    (o_surv_metric),
    .i_surv_tag       (o_surv_tag),
    .i_best_metric    (o_best_metric)
);
