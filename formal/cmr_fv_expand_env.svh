// Shared part of the expansion proof harnesses, included in the module body

// The harness must declare the tables it drives (desc, size, cinit, pbch_desc,
// pbch_cfg and uci), LIST_LEN, DESC_LEN, AGE_W and HARNESS_UCI_EN before the
// include line, because this part reads them by name.

// Reset in the first cycle
logic init_r = 1'b1;

always_ff @(posedge i_clk) begin
  init_r <= 1'b0;
end

a_init_reset :
assume property (@(posedge i_clk) !init_r || !i_rst_n);

function automatic pay_len_t size_of_pick(logic [1:0] pick);
  case (pick)
    2'd0: return pay_len_t'(0);
    2'd1: return pay_len_t'(20);
    2'd2: return pay_len_t'(72);
    default: return pay_len_t'(140);
  endcase
endfunction

// Slots open alternately, never during expansion, as the scheduler opens them
logic open_ctx_r;
logic running;
job_entry_t [1:0][LIST_LEN-1:0] jobs;
job_cnt_t [1:0] count;
logic [1:0] done;
logic [1:0][SKIP_CNT_W-1:0] skipped;
logic skip_event;
uci_entry_t [1:0][NUM_UCI-1:0] uci_jobs;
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
    .DESC_LEN(DESC_LEN),
    .UCI_EN  (HARNESS_UCI_EN)
) u_expand (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_open      (open),
    .i_open_ctx  (open_ctx_r),
    .i_desc      (desc),
    .i_size      (size),
    .i_cinit     (cinit),
    .i_pbch_desc (pbch_desc),
    .i_pbch_nid  (pbch_cfg.n_id),
    .i_pbch_lmax (pbch_cfg.lmax),
    .i_uci       (uci),
    .o_running   (running),
    .o_jobs      (jobs),
    .o_count     (count),
    .o_done      (done),
    .o_skipped   (skipped),
    .o_uci       (uci_jobs),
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
job_entry_t [1:0][LIST_LEN-1:0] jobs_r;

always_ff @(posedge i_clk) begin
  valid_r <= 1'b1;
  rst_n_r <= i_rst_n;
  open_r <= open;
  open_ctx_prev_r <= open_ctx_r;
  s2_valid_r <= u_expand.s2_valid_r;
  s2_ctx_r <= u_expand.s2_ctx_r;
  count_r <= count;
  jobs_r <= jobs;
end

logic step;
assign step = valid_r && rst_n_r && i_rst_n;

// Contract of the scheduler proof's model, per context
for (genvar c = 0; c < 2; c++) begin : g_contract
  logic opened_now;
  assign opened_now = open_r && (open_ctx_prev_r == 1'(c));

  // The list is emptied at its open and grows by at most four jobs in a
  // stage-2 cycle, with the PBCH jobs on top in the last one
  f_count_open :
  assert property (@(posedge i_clk) !step || !opened_now || (count[c] == '0));

  f_count_grow :
  assert property (@(posedge i_clk)
    !step || opened_now || (count[c] == count_r[c]) ||
    (s2_valid_r && (s2_ctx_r == 1'(c)) && (count[c] > count_r[c]) &&
     (count[c] <= count_r[c] + job_cnt_t'(4) + (done[c] ? job_cnt_t'(NUM_PBCH) : '0))));

  f_count_bound :
  assert property (@(posedge i_clk) !i_rst_n || (count[c] <= job_cnt_t'(LIST_LEN)));
end
