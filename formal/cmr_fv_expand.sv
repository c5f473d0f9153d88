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
    input logic [NUM_SEED-1:0] i_cinit
);

  localparam int unsigned AGE_DONE = 2 * DESC_LEN + 3;
  localparam int unsigned AGE_W = 4;

  // Reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  a_init_reset :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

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
      case (i_size_pick[s])
        2'd0: size[s] = pay_len_t'(0);
        2'd1: size[s] = pay_len_t'(20);
        2'd2: size[s] = pay_len_t'(72);
        default: size[s] = pay_len_t'(140);
      endcase
    end
    for (int s = 0; s < NUM_SEED; s++) begin
      cinit[s] = CINIT_W'(i_cinit[s]);
    end
  end

  // Slots open alternately, never during expansion, as the scheduler opens them
  logic open_ctx_r;
  logic running;
  job_entry_t [1:0][LIST_LEN-1:0] jobs;
  job_cnt_t [1:0] count;
  logic [1:0] done;
  logic [1:0][SKIP_CNT_W-1:0] skipped;
  logic skip_event;
  logic open;

  assign open = i_rst_n && i_open;

  a_open_idle :
  assume property (@(posedge i_clk) !open || !running);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_ctx_r <= 1'b0;
    end else if (open) begin
      open_ctx_r <= !open_ctx_r;
    end
  end

  cmr_sched_expand #(
      .LIST_LEN(LIST_LEN),
      .DESC_LEN(DESC_LEN)
  ) u_expand (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_open      (open),
      .i_open_ctx  (open_ctx_r),
      .i_desc      (desc),
      .i_size      (size),
      .i_cinit     (cinit),
      .o_running   (running),
      .o_jobs      (jobs),
      .o_count     (count),
      .o_done      (done),
      .o_skipped   (skipped),
      .o_skip_event(skip_event)
  );

  // Cycles since each context opened
  logic [1:0] opened_r;
  logic [1:0][AGE_W-1:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_r <= '0;
      age_r <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (open && (open_ctx_r == 1'(c))) begin
          opened_r[c] <= 1'b1;
          age_r[c] <= AGE_W'(1);
        end else if (age_r[c] != '1) begin
          age_r[c] <= age_r[c] + AGE_W'(1);
        end
      end
    end
  end

  // Previous cycle
  logic valid_r = 1'b0;
  logic rst_n_r;
  logic open_r;
  logic open_ctx_prev_r;
  logic s2_valid_r;
  logic s2_ctx_r;
  job_cnt_t [1:0] count_r;
  logic [1:0] done_r;
  job_entry_t [1:0][LIST_LEN-1:0] jobs_r;

  always_ff @(posedge i_clk) begin
    valid_r <= 1'b1;
    rst_n_r <= i_rst_n;
    open_r <= open;
    open_ctx_prev_r <= open_ctx_r;
    s2_valid_r <= u_expand.s2_valid_r;
    s2_ctx_r <= u_expand.s2_ctx_r;
    count_r <= count;
    done_r <= done;
    jobs_r <= jobs;
  end

  logic step;
  assign step = valid_r && rst_n_r && i_rst_n;

  // Contract, per context
  for (genvar c = 0; c < 2; c++) begin : g_ctx
    logic opened_now;
    logic grown;
    assign opened_now = open_r && (open_ctx_prev_r == 1'(c));
    assign grown = s2_valid_r && (s2_ctx_r == 1'(c));

    // The list is emptied at its open and grows by at most four jobs in a stage-2 cycle
    f_count_open :
    assert property (@(posedge i_clk) !step || !opened_now || (count[c] == '0));

    f_count_grow :
    assert property (@(posedge i_clk)
      !step || opened_now || (count[c] == count_r[c]) ||
      (grown && (count[c] > count_r[c]) && (count[c] <= count_r[c] + job_cnt_t'(4))));

    f_count_bound :
    assert property (@(posedge i_clk) !i_rst_n || (count[c] <= job_cnt_t'(LIST_LEN)));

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
