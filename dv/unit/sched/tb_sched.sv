// Unit testbench of the candidate scheduler
module tb_sched;
  import cmr_tb_pkg::*;
  import cmr_pkg::*;

  localparam int MAX_BANKS = 32;
  localparam int MAX_SLOTS = 1024;
  localparam int NEVER = 32'h7fff_ffff;

  // Test plumbing
  logic clk;
  logic rst_n;
  longint cyc;
  longint watchdog;
  string mode;
  string build_dir;
  string case_name;
  int errors;

  // DUT ports
  logic slot_strobe;
  logic slot_accept;
  logic open_ctx;
  slot_seq_t strobe_seq;
  slot_seq_t slot_seq;
  bank_t active;
  gen_t generation;
  logic abort_req;
  slot_cfg_t [1:0] ctx_cfg;
  logic [1:0] ctx_aborted;
  logic [1:0] ctx_busy;
  logic abort_busy;
  logic [1:0] sb_frozen;
  logic [1:0] sb_short;
  logic disc_open;
  logic disc_drop;
  logic prep_start;
  job_t prep_job;
  logic rr_ready;
  logic rr_done;
  logic cc_ready;
  logic cc_done;
  logic core_start;
  job_t core_job;
  logic core_ready;
  logic scr_start;
  job_t scr_job;
  logic scr_ready;
  logic verdict_valid;
  verdict_t verdict;
  logic rel_valid;
  verdict_rel_t rel;
  logic core_cancel;
  logic core_res_valid;
  logic core_llr_release;
  logic close_valid;
  logic close_ready;
  close_t close_token;
  close_dec_t close_dec;
  logic res_cc_release;
  logic [1:0] ctx_free;
  overrun_t [1:0] overrun;
  event_t events;
  uci_bank_t active_uci;
  bit uci_mode;
  logic [1:0] exp_done_w;
  logic [1:0][5:0] job_count_w;

  logic phone_rst_n;

  initial uci_mode = $test$plusargs("uci");

  // UCI tests hold the phone build in reset, because the neighbours answer the
  // base-station build
  assign phone_rst_n = rst_n && !uci_mode;

  // Phone build and base-station build side by side. The checks read the
  // base-station build in UCI tests and the phone build otherwise, when the
  // base-station build must match it cycle for cycle.
  logic phone_slot_accept;
  logic phone_open_ctx;
  slot_seq_t phone_strobe_seq;
  slot_seq_t phone_slot_seq;
  slot_cfg_t [1:0] phone_ctx_cfg;
  logic [1:0] phone_ctx_aborted;
  logic [1:0] phone_ctx_busy;
  logic phone_abort_busy;
  logic phone_prep_start;
  job_t phone_prep_job;
  logic phone_core_start;
  job_t phone_core_job;
  logic phone_scr_start;
  job_t phone_scr_job;
  logic phone_rel_valid;
  verdict_rel_t phone_rel;
  logic phone_core_cancel;
  logic phone_close_valid;
  close_t phone_close_token;
  close_dec_t phone_close_dec;
  overrun_t [1:0] phone_overrun;
  event_t phone_events;
  logic bs_slot_accept;
  logic bs_open_ctx;
  slot_seq_t bs_strobe_seq;
  slot_seq_t bs_slot_seq;
  slot_cfg_t [1:0] bs_ctx_cfg;
  logic [1:0] bs_ctx_aborted;
  logic [1:0] bs_ctx_busy;
  logic bs_abort_busy;
  logic bs_prep_start;
  job_t bs_prep_job;
  logic bs_core_start;
  job_t bs_core_job;
  logic bs_scr_start;
  job_t bs_scr_job;
  logic bs_rel_valid;
  verdict_rel_t bs_rel;
  logic bs_core_cancel;
  logic bs_close_valid;
  close_t bs_close_token;
  close_dec_t bs_close_dec;
  overrun_t [1:0] bs_overrun;
  event_t bs_events;

  cmr_sched dut (
      .i_clk(clk),
      .i_rst_n(phone_rst_n),
      .i_slot_strobe(slot_strobe),
      .o_slot_accept(phone_slot_accept),
      .o_open_ctx(phone_open_ctx),
      .o_strobe_seq(phone_strobe_seq),
      .o_slot_seq(phone_slot_seq),
      .i_active(active),
      .i_active_uci('0),
      .i_generation(generation),
      .i_abort_req(abort_req),
      .o_ctx_cfg(phone_ctx_cfg),
      .o_ctx_aborted(phone_ctx_aborted),
      .o_ctx_busy(phone_ctx_busy),
      .o_abort_busy(phone_abort_busy),
      .i_sb_frozen(sb_frozen),
      .i_sb_short(sb_short),
      .i_disc_open(disc_open),
      .i_disc_drop(disc_drop),
      .o_prep_start(phone_prep_start),
      .o_prep_job(phone_prep_job),
      .i_rr_ready(rr_ready),
      .i_rr_done(rr_done),
      .i_cc_ready(cc_ready),
      .i_cc_done(cc_done),
      .o_scr_start(phone_scr_start),
      .o_scr_job(phone_scr_job),
      .i_scr_ready(scr_ready),
      .i_verdict_valid(verdict_valid),
      .i_verdict(verdict),
      .o_verdict_valid(phone_rel_valid),
      .o_verdict(phone_rel),
      .o_core_start(phone_core_start),
      .o_core_job(phone_core_job),
      .i_core_ready(core_ready),
      .o_core_cancel(phone_core_cancel),
      .i_core_res_valid(core_res_valid),
      .i_core_llr_release(core_llr_release),
      .o_close_valid(phone_close_valid),
      .i_close_ready(close_ready),
      .o_close(phone_close_token),
      .o_close_dec(phone_close_dec),
      .i_res_cc_release(res_cc_release),
      .i_ctx_free(ctx_free),
      .o_overrun(phone_overrun),
      .o_events(phone_events)
  );

  cmr_sched #(
      .UCI_EN(1'b1)
  ) dut_bs (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_slot_strobe(slot_strobe),
      .o_slot_accept(bs_slot_accept),
      .o_open_ctx(bs_open_ctx),
      .o_strobe_seq(bs_strobe_seq),
      .o_slot_seq(bs_slot_seq),
      .i_active(active),
      .i_active_uci(active_uci),
      .i_generation(generation),
      .i_abort_req(abort_req),
      .o_ctx_cfg(bs_ctx_cfg),
      .o_ctx_aborted(bs_ctx_aborted),
      .o_ctx_busy(bs_ctx_busy),
      .o_abort_busy(bs_abort_busy),
      .i_sb_frozen(sb_frozen),
      .i_sb_short(sb_short),
      .i_disc_open(disc_open),
      .i_disc_drop(disc_drop),
      .o_prep_start(bs_prep_start),
      .o_prep_job(bs_prep_job),
      .i_rr_ready(rr_ready),
      .i_rr_done(rr_done),
      .i_cc_ready(cc_ready),
      .i_cc_done(cc_done),
      .o_scr_start(bs_scr_start),
      .o_scr_job(bs_scr_job),
      .i_scr_ready(scr_ready),
      .i_verdict_valid(verdict_valid),
      .i_verdict(verdict),
      .o_verdict_valid(bs_rel_valid),
      .o_verdict(bs_rel),
      .o_core_start(bs_core_start),
      .o_core_job(bs_core_job),
      .i_core_ready(core_ready),
      .o_core_cancel(bs_core_cancel),
      .i_core_res_valid(core_res_valid),
      .i_core_llr_release(core_llr_release),
      .o_close_valid(bs_close_valid),
      .i_close_ready(close_ready),
      .o_close(bs_close_token),
      .o_close_dec(bs_close_dec),
      .i_res_cc_release(res_cc_release),
      .i_ctx_free(ctx_free),
      .o_overrun(bs_overrun),
      .o_events(bs_events)
  );

  always_comb begin
    if (uci_mode) begin
      slot_accept = bs_slot_accept;
      open_ctx = bs_open_ctx;
      strobe_seq = bs_strobe_seq;
      slot_seq = bs_slot_seq;
      ctx_cfg = bs_ctx_cfg;
      ctx_aborted = bs_ctx_aborted;
      ctx_busy = bs_ctx_busy;
      abort_busy = bs_abort_busy;
      prep_start = bs_prep_start;
      prep_job = bs_prep_job;
      core_start = bs_core_start;
      core_job = bs_core_job;
      scr_start = bs_scr_start;
      scr_job = bs_scr_job;
      rel_valid = bs_rel_valid;
      rel = bs_rel;
      core_cancel = bs_core_cancel;
      close_valid = bs_close_valid;
      close_token = bs_close_token;
      close_dec = bs_close_dec;
      overrun = bs_overrun;
      events = bs_events;
      exp_done_w = dut_bs.exp_done;
      job_count_w = dut_bs.job_count;
    end else begin
      slot_accept = phone_slot_accept;
      open_ctx = phone_open_ctx;
      strobe_seq = phone_strobe_seq;
      slot_seq = phone_slot_seq;
      ctx_cfg = phone_ctx_cfg;
      ctx_aborted = phone_ctx_aborted;
      ctx_busy = phone_ctx_busy;
      abort_busy = phone_abort_busy;
      prep_start = phone_prep_start;
      prep_job = phone_prep_job;
      core_start = phone_core_start;
      core_job = phone_core_job;
      scr_start = phone_scr_start;
      scr_job = phone_scr_job;
      rel_valid = phone_rel_valid;
      rel = phone_rel;
      core_cancel = phone_core_cancel;
      close_valid = phone_close_valid;
      close_token = phone_close_token;
      close_dec = phone_close_dec;
      overrun = phone_overrun;
      events = phone_events;
      exp_done_w = dut.exp_done;
      job_count_w = dut.job_count;
    end
  end


  initial clk = 1'b0;
  always #1 clk = !clk;

  initial cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      fail(what);
    end
  endtask

  // Banks and expected job lists
  int n_banks;
  bank_t banks[MAX_BANKS];
  int ex_count[MAX_BANKS];
  int ex_skip[MAX_BANKS];
  int ex_desc[MAX_BANKS][MAX_JOBS];
  int ex_css[MAX_BANKS][MAX_JOBS];
  int ex_cce[MAX_BANKS][MAX_JOBS];
  int ex_al[MAX_BANKS][MAX_JOBS];
  int ex_size[MAX_BANKS][MAX_JOBS];
  int ex_a[MAX_BANKS][MAX_JOBS];
  int ex_nlog[MAX_BANKS][MAX_JOBS];
  longint ex_cinit[MAX_BANKS][MAX_JOBS];
  int ex_mask[MAX_BANKS][MAX_JOBS];
  int ex_pbch[MAX_BANKS][MAX_JOBS];
  int ex_v[MAX_BANKS][MAX_JOBS];
  uci_bank_t banks_uci[MAX_BANKS];
  int ex_groups[MAX_BANKS];
  int ex_uci[MAX_BANKS][MAX_JOBS];
  int ex_first_sb[MAX_BANKS][MAX_JOBS];
  int ex_e[MAX_BANKS][MAX_JOBS];
  int ex_k[MAX_BANKS][MAX_JOBS];
  int ex_crc[MAX_BANKS][MAX_JOBS];
  int ex_n_pc[MAX_BANKS][MAX_JOBS];
  int ex_wm[MAX_BANKS][MAX_JOBS];
  int ex_oor[MAX_BANKS][MAX_JOBS];
  int ex_uci_a[MAX_BANKS][MAX_JOBS];

  task automatic load_cases(string path);
    int fd;
    int code;
    int v[20];
    int word;
    int word_hi;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    code = $fscanf(fd, "%d", n_banks);
    if (code != 1 || n_banks > MAX_BANKS) fail("bad case file header");
    for (int b = 0; b < n_banks; b++) begin
      banks[b] = '0;
      code = $fscanf(fd, "%d %d %d %d %d", v[0], v[1], v[2], v[3], v[4]);
      if (code != 5) fail("bad glob line");
      banks[b].glob.list_code = list_code_e'(v[0]);
      banks[b].glob.mu = 2'(v[1]);
      banks[b].glob.et_en = 1'(v[2]);
      banks[b].glob.deadline_guard = GUARD_W'(v[3]);
      banks[b].glob.cycles_per_ms = CPMS_W'(v[4]);
      for (int i = 0; i < NUM_SIZE; i++) begin
        code = $fscanf(fd, "%d", word);
        banks[b].size[i] = pay_len_t'(word);
      end
      for (int i = 0; i < NUM_SEED; i++) begin
        code = $fscanf(fd, "%d", word);
        banks[b].cinit[i] = CINIT_W'(word);
      end
      for (int i = 0; i < NUM_RNTI; i++) begin
        code = $fscanf(fd, "%d", word);
        banks[b].rnti[i] = rnti_t'(word);
      end
      for (int i = 0; i < NUM_DESC; i++) begin
        code = $fscanf(fd, "%d", word);
        banks[b].desc[i].valid = word[0];
        banks[b].desc[i].css = word[1];
        banks[b].desc[i].seed_sel = word[2];
        banks[b].desc[i].cce = word[10:4];
        banks[b].desc[i].al = word[14:12];
        banks[b].desc[i].size_mask = word[19:16];
        banks[b].desc[i].rnti_mask = word[31:24];
      end
      code = $fscanf(fd, "%d %d %h %h", v[0], v[1], v[2], v[3]);
      if (code != 4) fail("bad PBCH line");
      banks[b].pbch.n_id = NID_W'(v[0]);
      banks[b].pbch.lmax = lmax_code_e'(v[1]);
      banks[b].pbch.known_mask = PBCH_A'(v[2]);
      banks[b].pbch.known_val = PBCH_A'(v[3]);
      for (int i = 0; i < NUM_PBCH; i++) begin
        code = $fscanf(fd, "%d", word);
        banks[b].pbch_desc[i].valid = word[0];
        banks[b].pbch_desc[i].cce = word[10:4];
        banks[b].pbch_desc[i].v = word[14:12];
      end
      banks_uci[b] = '0;
      for (int i = 0; i < NUM_UCI; i++) begin
        code = $fscanf(fd, "%d %d", word, word_hi);
        if (code != 2) fail("bad UCI line");
        banks_uci[b][i].valid = word[0];
        banks_uci[b][i].start = word[27:16];
        banks_uci[b][i].e = word_hi[13:0];
        banks_uci[b][i].a = word_hi[26:16];
      end
      code = $fscanf(fd, "%d %d %d", ex_count[b], ex_skip[b], ex_groups[b]);
      if (code != 3) fail("bad count line");
      for (int j = 0; j < ex_count[b]; j++) begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            v[0],
            v[1],
            v[2],
            v[3],
            v[4],
            v[5],
            v[6],
            v[7],
            v[8],
            v[9],
            v[10],
            v[11],
            v[12],
            v[13],
            v[14],
            v[15],
            v[16],
            v[17],
            v[18],
            v[19]
        );
        if (code != 20) fail("bad job line");
        ex_desc[b][j] = v[0];
        ex_css[b][j] = v[1];
        ex_cce[b][j] = v[2];
        ex_al[b][j] = v[3];
        ex_size[b][j] = v[4];
        ex_a[b][j] = v[5];
        ex_nlog[b][j] = v[6];
        ex_cinit[b][j] = longint'(unsigned'(v[7]));
        ex_mask[b][j] = v[8];
        ex_pbch[b][j] = v[9];
        ex_v[b][j] = v[10];
        ex_uci[b][j] = v[11];
        ex_first_sb[b][j] = v[12];
        ex_e[b][j] = v[13];
        ex_k[b][j] = v[14];
        ex_crc[b][j] = v[15];
        ex_n_pc[b][j] = v[16];
        ex_wm[b][j] = v[17];
        ex_oor[b][j] = v[18];
        ex_uci_a[b][j] = v[19];
      end
    end
    $fclose(fd);
  endtask

  // Knobs
  int prep_lo;
  int prep_hi;
  int core_lo;
  int core_hi;
  int result_lo;
  int result_hi;
  int ready_pct;
  int tlast_lo;
  int tlast_hi;
  int disc_pct;
  logic stall;
  logic disc_en;
  logic commit_req;
  int commit_idx;

  // Discards at planned cycles, and a take at a planned cycle
  longint plan_first_from;
  longint plan_first_to;
  longint plan_second_from;
  longint plan_second_to;
  longint take_at;

  // Rate recovery held not ready before rr_open_at, which the next strobe can
  // set relative to the deadline it loads
  longint rr_open_at;
  bit rr_gate_armed;
  int rr_gate_offset;
  int rr_gate_time_bank;
  int rr_gate_own_bank;
  longint watch_cyc;
  bit watch_free;
  bit watch_prep;

  function automatic int rnd(int lo, int hi);
    return (hi <= lo) ? lo : lo + int'($urandom % unsigned'(hi - lo + 1));
  endfunction

  // Register file: commit applied at the end of an accepting strobe cycle
  logic commit_pend;
  int   shadow_idx;
  int   active_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_pend <= 1'b0;
      shadow_idx <= 0;
      active_idx <= 0;
      active <= banks[0];
      active_uci <= banks_uci[0];
      generation <= '0;
    end else begin
      if (slot_strobe && slot_accept && commit_pend) begin
        active <= banks[shadow_idx];
        active_uci <= banks_uci[shadow_idx];
        active_idx <= shadow_idx;
        generation <= generation + gen_t'(1);
        commit_pend <= 1'b0;
      end
      if (commit_req) begin
        commit_pend <= 1'b1;
        shadow_idx  <= commit_idx;
      end
    end
  end

  // Slot model
  int sl_open[MAX_SLOTS];
  int sl_ctx[MAX_SLOTS];
  int sl_bank[MAX_SLOTS];
  int sl_gen[MAX_SLOTS];
  longint sl_strobe_cyc[MAX_SLOTS];
  longint sl_expire[MAX_SLOTS];
  int sl_aborted[MAX_SLOTS];
  int sl_prepped[MAX_SLOTS];
  longint sl_prep_cyc[MAX_SLOTS];
  int sl_closed[MAX_SLOTS];
  int sl_summary[MAX_SLOTS];
  int sl_aborted_records[MAX_SLOTS];
  int sl_aborted_retires[MAX_SLOTS];
  longint sl_abort_cyc[MAX_SLOTS];
  int sl_deadline_records[MAX_SLOTS];
  int sl_decode_records[MAX_SLOTS];

  int n_strobes;
  int n_opened;
  int n_dropped;
  int need_ctx;
  int last_open_seq;
  int last_open_ctx;
  longint last_accept_cyc;
  bit have_open;
  bit prev_opened;
  bit tb_busy[2];
  bit tb_aborted[2];
  int ctx_slot[2];
  int close_slot;
  int tb_buf;
  bit ab_wait[2];
  bit ab_busy;
  int exp_abort_done;

  // Overrun model and beat conservation
  bit ov_pend[2];
  int ov_first[2];
  int ov_count[2];
  int ov_beats[2];
  int n_overrun_posted;
  int n_disc;
  int sum_summary_beats;
  int sum_overrun_beats;
  int sl_sum_beats[MAX_SLOTS];
  longint sl_show_cyc[MAX_SLOTS];
  longint sl_take_cyc[MAX_SLOTS];

  // Beats for the next summary: a summary carries the beats discarded before
  // the cycle in which it is first shown, and holds while it waits
  int nx_beats;
  int sh_beats;
  bit sh_on;
  bit cl_wait;
  close_t cl_prev;

  // Event counts
  int ev_open;
  int ev_drop;
  int ev_overrun;
  int ev_beats;
  int ev_skip;
  int ev_deadline;
  int ev_abort_done;
  int exp_skip_total;
  int n_deadline_closes;
  int n_pbch_aborted;
  int n_pbch_deadline;
  int n_list_checks;
  int n_early_uci;
  int n_range;
  int n_uci_deadline;
  int n_uci_aborted;
  int n_lockstep;

  // Soft-bit buffer status, driven from the monitor
  longint freeze_at[2];
  bit froze_now[2];

  // Earliest starts after the slot's strobe
  longint min_prep_offset;
  longint min_core_offset;

  // Prepared tokens and opened slots, in order
  job_t prep_q[$];
  int open_q[$];

  // Every prepared job by its tag (preparation count since reset), with the
  // cycles of its events at the unit ports
  localparam int MAX_TAGS = 16384;
  bit scr_mode;
  string scr_plan;
  int scr_lo;
  int scr_hi;
  int after_lo;
  int after_hi;
  int rej_pct;
  int scr_ready_pct;
  job_t pj_tok[MAX_TAGS];
  longint pj_rr[MAX_TAGS];
  longint pj_cc[MAX_TAGS];
  longint pj_scr[MAX_TAGS];
  longint pj_ver[MAX_TAGS];
  longint pj_start[MAX_TAGS];
  longint pj_res[MAX_TAGS];
  longint pj_llr[MAX_TAGS];
  longint pj_ccrel[MAX_TAGS];
  bit pj_reject[MAX_TAGS];
  bit pj_cancel[MAX_TAGS];
  bit pj_core_res[MAX_TAGS];
  int pj_rel[MAX_TAGS];
  int n_tags;
  int n_rr_tags;
  int n_cc_tags;
  int n_ccrel_tags;
  int scr_ptr;
  int core_ptr;
  int core_cur;
  int tag_of[2][MAX_JOBS];
  int buf_tag[2];
  int rel_q[$];

  // Race counts of the screen tests
  int n_drop;
  int n_cancel;
  int n_rej_same_start;
  int n_pass_same_start;
  int n_rej_same_result;
  int n_rej_after_result;
  int n_pass_after_result;
  int n_abort_screen;
  int n_reset_screen;
  int n_screened_records;
  int n_verdicts;

  // Deadline value of a slot opened under bank own, loaded at a strobe after
  // which bank time is active: the slot time of bank time minus the guard of
  // bank own
  function automatic longint deadline_value(int time_bank, int own_bank);
    return longint'(banks[time_bank].glob.cycles_per_ms >> banks[time_bank].glob.mu) -
        longint'(banks[own_bank].glob.deadline_guard);
  endfunction

  function automatic longint deadline_of(int time_bank, int own_bank);
    longint v;
    v = deadline_value(time_bank, own_bank);
    return (v < 1) ? 0 : v;
  endfunction

  task automatic check_token(job_t tok, int seq, bit final_mask);
    int b;
    int j;
    b = sl_bank[seq];
    j = int'(tok.job);
    check(j < ex_count[b], $sformatf("slot %0d job %0d beyond %0d jobs", seq, j, ex_count[b]));
    check(
        int'(tok.desc) == ex_desc[b][j] && int'(tok.css) == ex_css[b][j] &&
          int'(tok.cce) == ex_cce[b][j] && int'(tok.al) == ex_al[b][j] &&
          int'(tok.size_idx) == ex_size[b][j] && int'(tok.a) == ex_a[b][j],
        $sformatf(
        "slot %0d job %0d: candidate fields desc %0d cce %0d al %0d size %0d a %0d",
        seq,
        j,
        tok.desc,
        tok.cce,
        tok.al,
        tok.size_idx,
        tok.a
        ));
    check(longint'(tok.cinit) == ex_cinit[b][j], $sformatf("slot %0d job %0d: c_init", seq, j));
    check(int'(tok.pbch) == ex_pbch[b][j] && int'(tok.v) == ex_v[b][j], $sformatf(
          "slot %0d job %0d: pbch %0d v %0d, expected %0d %0d",
          seq,
          j,
          tok.pbch,
          tok.v,
          ex_pbch[b][j],
          ex_v[b][j]
          ));
    if (ex_uci[b][j] != 0) begin
      check(
          tok.uci && int'(tok.k) == ex_k[b][j] && int'(tok.e) == ex_e[b][j] &&
            int'(tok.n_log) == ex_nlog[b][j] && int'(tok.first_sb) == ex_first_sb[b][j] &&
            int'(tok.crc_kind) == ex_crc[b][j] && int'(tok.n_pc) == ex_n_pc[b][j] &&
            int'(tok.n_pc_wm) == ex_wm[b][j] && int'(tok.out_of_range) == ex_oor[b][j] &&
            int'(tok.uci_a) == ex_uci_a[b][j],
          $sformatf(
          "slot %0d UCI job %0d: k %0d e %0d n_log %0d sb %0d crc %0d pc %0d wm %0d range %0d a %0d",
          seq,
          j,
          tok.k,
          tok.e,
          tok.n_log,
          tok.first_sb,
          tok.crc_kind,
          tok.n_pc,
          tok.n_pc_wm,
          tok.out_of_range,
          tok.uci_a
          ));
    end else begin
      check(
          int'(tok.k) == ex_a[b][j] + 24 && int'(tok.e) == 108 * (1 << ex_al[b][j]) &&
            int'(tok.n_log) == ex_nlog[b][j],
          $sformatf("slot %0d job %0d: k %0d e %0d n_log %0d", seq, j, tok.k, tok.e, tok.n_log));
      check(
          !tok.uci && tok.first_sb == '0 && tok.crc_kind == CRC_24 && tok.n_pc == '0 &&
            !tok.n_pc_wm && !tok.out_of_range && tok.uci_a == '0,
          $sformatf("slot %0d job %0d: UCI fields set", seq, j));
    end
    check(tok.list_code == banks[b].glob.list_code && tok.et_en == banks[b].glob.et_en, $sformatf(
          "slot %0d job %0d: list size or ET from the wrong bank", seq, j));
    check(tok.screen == (banks[b].glob.screen_en && !tok.pbch && !tok.uci), $sformatf(
          "slot %0d job %0d: screen flag %0d", seq, j, tok.screen));
    if (final_mask) begin
      check(int'(tok.rnti_mask) == ex_mask[b][j], $sformatf(
            "slot %0d job %0d: RNTI mask %02h, expected %02h", seq, j, tok.rnti_mask, ex_mask[b][j]
            ));
    end
  endtask

  function automatic bit dropped_now(job_t tok);
    int t;
    t = tag_of[tok.ctx][tok.job];
    return t >= 0 && pj_reject[t] && pj_ver[t] <= cyc && pj_start[t] == NEVER;
  endfunction

  // A job rejected before the core took it leaves the core order
  task automatic purge_dropped();
    while (prep_q.size() > 0 && dropped_now(prep_q[0])) void'(prep_q.pop_front());
  endtask

  task automatic tags_reset();
    for (int t = 0; t < MAX_TAGS; t++) begin
      pj_rr[t] = NEVER;
      pj_cc[t] = NEVER;
      pj_scr[t] = NEVER;
      pj_ver[t] = NEVER;
      pj_start[t] = NEVER;
      pj_res[t] = NEVER;
      pj_llr[t] = NEVER;
      pj_ccrel[t] = NEVER;
      pj_reject[t] = 0;
      pj_cancel[t] = 0;
      pj_core_res[t] = 0;
      pj_rel[t] = 0;
    end
    for (int c = 0; c < 2; c++) begin
      for (int j = 0; j < MAX_JOBS; j++) tag_of[c][j] = -1;
      buf_tag[c] = -1;
    end
    n_tags = 0;
    n_rr_tags = 0;
    n_cc_tags = 0;
    n_ccrel_tags = 0;
    scr_ptr = 0;
    core_ptr = 0;
    core_cur = -1;
    rel_q.delete();
  endtask

  // Screen, core and result-unit events against the rules of the interface
  // and microarchitecture specifications: the screen takes the oldest filled
  // job to screen as soon as it is free, the core the oldest filled job not
  // rejected as soon as it is ready and the slot's expansion has ended, a
  // reject in the cycle of that start wins, a reject cancels only a job that
  // the core has started and whose result is not out, every verdict is relayed
  // in its own cycle, and a buffer pair is filled again only when its job's
  // readers are done.
  task automatic screen_monitor();
    bit cancel_exp;
    bit scr_exp;
    bit core_exp;
    int t;
    int head;

    // Core result out
    if (core_res_valid && core_cur >= 0 && pj_res[core_cur] == NEVER) pj_res[core_cur] = cyc;

    // Verdict, relay and cancel
    cancel_exp = 0;
    check(rel_valid == verdict_valid, "verdict relay not in the verdict's cycle");
    if (verdict_valid) begin
      t = tag_of[verdict.ctx][verdict.job];
      check(t >= 0 && pj_scr[t] < cyc && pj_ver[t] == NEVER, $sformatf(
            "verdict for job %0d of context %0d that is not in the screen", verdict.job, verdict.ctx
            ));
      if (t >= 0) begin
        bit started;
        n_verdicts++;
        started = pj_start[t] < cyc;
        pj_ver[t] = cyc;
        pj_reject[t] = verdict.reject;
        pj_core_res[t] = !verdict.reject || started;
        cancel_exp = verdict.reject && started && pj_res[t] == NEVER;
        if (verdict.reject && !started) n_drop++;
        if (cancel_exp) n_cancel++;
        if (verdict.reject && pj_res[t] == cyc) n_rej_same_result++;
        if (verdict.reject && pj_res[t] < cyc) n_rej_after_result++;
        if (!verdict.reject && pj_res[t] < cyc) n_pass_after_result++;
        check(rel_valid && rel.verdict == verdict && rel.core_res == pj_core_res[t], $sformatf(
              "relay of job %0d: core_res %0d, expected %0d",
              verdict.job,
              rel.core_res,
              pj_core_res[t]
              ));
        pj_rel[t]++;
        rel_q.push_back(t);
      end
    end
    check(core_cancel == cancel_exp, $sformatf(
          "core cancel %0d, expected %0d", core_cancel, cancel_exp));
    if (core_cancel && core_cur >= 0) pj_cancel[core_cur] = 1;

    // Screen start
    while (scr_ptr < n_tags && (!pj_tok[scr_ptr].screen || pj_scr[scr_ptr] != NEVER)) scr_ptr++;
    head = scr_ptr;
    scr_exp = scr_ready && head < n_tags && pj_rr[head] < cyc && pj_cc[head] < cyc;
    check(scr_start == scr_exp, $sformatf("screen start %0d, expected %0d", scr_start, scr_exp));
    if (scr_start && head < n_tags) begin
      check(
          scr_job.ctx == pj_tok[head].ctx && scr_job.job == pj_tok[head].job &&
                scr_job.buf_sel == pj_tok[head].buf_sel && scr_job.screen,
          "screen token out of order");
      pj_scr[head] = cyc;
      n_screened_records += 0;
    end

    // Core start
    while (core_ptr < n_tags && (pj_start[core_ptr] != NEVER ||
                                 (pj_reject[core_ptr] && pj_ver[core_ptr] < cyc))) begin
      core_ptr++;
    end
    head = core_ptr;
    core_exp = core_ready && head < n_tags && pj_rr[head] < cyc && pj_cc[head] < cyc &&
        (exp_done_w[pj_tok[head].ctx] || pj_tok[head].uci);
    if (core_exp && pj_reject[head] && pj_ver[head] == cyc) begin
      n_rej_same_start++;
      core_exp = 0;
    end
    if (scr_mode) begin
      check(core_start == core_exp, $sformatf("core start %0d, expected %0d", core_start, core_exp
            ));
    end
    if (core_start && head < n_tags) begin
      check(
          core_job.ctx == pj_tok[head].ctx && core_job.job == pj_tok[head].job &&
                core_job.buf_sel == pj_tok[head].buf_sel,
          "core token is not the oldest job");
      check(!(pj_reject[head] && pj_ver[head] <= cyc), "rejected job started in the core");
      if (pj_ver[head] == cyc && !pj_reject[head]) n_pass_same_start++;
      pj_start[head] = cyc;
      core_cur = head;
    end

    // Releases and fills
    if (core_llr_release) begin
      check(core_cur >= 0 && pj_start[core_cur] < cyc && pj_llr[core_cur] == NEVER,
            "LLR release with no job in the core");
      if (core_cur >= 0) pj_llr[core_cur] = cyc;
    end
    if (res_cc_release) begin
      check(n_ccrel_tags < n_tags, "table release with no job");
      pj_ccrel[n_ccrel_tags] = cyc;
      n_ccrel_tags++;
    end
    if (rr_done) begin
      check(n_rr_tags < n_tags, "rate recovery done with no job");
      pj_rr[n_rr_tags] = cyc;
      n_rr_tags++;
    end
    if (cc_done) begin
      check(n_cc_tags < n_tags, "code constructor done with no job");
      pj_cc[n_cc_tags] = cyc;
      n_cc_tags++;
    end

    // New job: its buffer pair must be free of every reader of the job before
    if (prep_start) begin
      int m;
      m = buf_tag[prep_job.buf_sel];
      if (m >= 0) begin
        check(!pj_tok[m].screen || pj_ver[m] < cyc, $sformatf(
              "buffer pair %0d refilled before the screen's verdict", prep_job.buf_sel));
        check(pj_start[m] == NEVER ? (pj_reject[m] && pj_ver[m] < cyc) : pj_llr[m] < cyc, $sformatf(
              "buffer pair %0d refilled while the core holds it", prep_job.buf_sel));
        check(pj_ccrel[m] < cyc, $sformatf(
              "buffer pair %0d refilled before the table release", prep_job.buf_sel));
      end
      check(n_tags < MAX_TAGS, "too many jobs for the testbench");
      if (n_tags < MAX_TAGS) begin
        pj_tok[n_tags] = prep_job;
        tag_of[prep_job.ctx][prep_job.job] = n_tags;
        buf_tag[prep_job.buf_sel] = n_tags;
        n_tags++;
      end
    end
  endtask

  // Monitor and slot model
  always @(posedge clk) begin
    if (!rst_n) begin
      sb_frozen <= 2'b11;
      sb_short  <= 2'b00;
      disc_open <= 1'b0;
      disc_drop <= 1'b0;
      freeze_at[0] = NEVER;
      freeze_at[1] = NEVER;
      nx_beats = 0;
      sh_on = 0;
      cl_wait = 0;
    end else begin
      if (cyc > watchdog) fail("watchdog");
      for (int c = 0; c < 2; c++) begin
        froze_now[c] = 0;
        if (cyc >= freeze_at[c]) begin
          sb_frozen[c] <= 1'b1;
          freeze_at[c] = NEVER;
          froze_now[c] = 1;
        end
      end

      // Context state seen by the neighbours
      check(ctx_busy == {tb_busy[1], tb_busy[0]}, $sformatf("busy %b", ctx_busy));
      check(ctx_aborted == {tb_aborted[1], tb_aborted[0]}, $sformatf("aborted %b", ctx_aborted));
      check(abort_busy == ab_busy, "abort busy");
      for (int c = 0; c < 2; c++) begin
        check(
            overrun[c].pending == ov_pend[c] &&
              (!ov_pend[c] || (int'(overrun[c].first_seq) == ov_first[c] &&
                               int'(overrun[c].count) == ov_count[c] &&
                               int'(overrun[c].beats) == ov_beats[c])),
            $sformatf(
            "overrun entry %0d: %0d %0d %0d %0d",
            c,
            overrun[c].pending,
            overrun[c].first_seq,
            overrun[c].count,
            overrun[c].beats
            ));
      end

      // Events
      check(events.summary == 1'b0 && events.record == 1'b0 && events.dci == 1'b0,
            "result-unit events driven");
      check(events.abort_done == (ab_busy && !ab_wait[0] && !ab_wait[1] && !abort_req),
            "abort done event");
      ev_open += int'(events.slot_open);
      ev_drop += int'(events.slot_drop);
      ev_overrun += int'(events.err_overrun);
      ev_beats += int'(events.err_beats);
      ev_skip += int'(events.err_skip);
      ev_deadline += int'(events.err_deadline);
      ev_abort_done += int'(events.abort_done);

      // State of the watched cycle, before this cycle's token is queued
      if (cyc == watch_cyc) begin
        watch_free = rr_ready && cc_ready && !close_valid && prep_q.size() == 0;
        watch_prep = prep_start;
      end

      screen_monitor();

      // Preparation start
      if (prep_start) begin
        int seq;
        seq = ctx_slot[prep_job.ctx];
        check(tb_busy[prep_job.ctx] && sl_open[seq] == 1, "token of a free context");
        for (int j = sl_prepped[seq]; j < int'(prep_job.job); j++) begin
          check(ex_oor[sl_bank[seq]][j] != 0, $sformatf(
                "slot %0d prepared job %0d, expected %0d", seq, prep_job.job, j));
        end
        check(int'(prep_job.job) >= sl_prepped[seq] && ex_oor[sl_bank[seq]][prep_job.job] == 0,
              $sformatf(
              "slot %0d prepared job %0d, expected %0d", seq, prep_job.job, sl_prepped[seq]));
        check_token(prep_job, seq, 1'b0);
        check(int'(prep_job.buf_sel) == tb_buf, "buffer select does not alternate");
        // Its soft bits are read from the next cycle, which must be before the expiry
        check(cyc + 1 < sl_expire[seq], $sformatf(
              "slot %0d job prepared in cycle %0d, its read would start at or after the expiry",
              seq,
              cyc
              ));
        check(!tb_aborted[prep_job.ctx], "job of an aborted context started");
        check(rr_ready && cc_ready, "preparation without ready");
        tb_buf = 1 - tb_buf;
        if (cyc - sl_strobe_cyc[seq] < min_prep_offset) min_prep_offset = cyc - sl_strobe_cyc[seq];
        sl_prepped[seq]  = int'(prep_job.job) + 1;
        sl_prep_cyc[seq] = cyc;
        prep_q.push_back(prep_job);
      end

      // Core start
      if (core_start) begin
        int   seq;
        job_t expect_tok;
        seq = ctx_slot[core_job.ctx];
        purge_dropped();
        check(prep_q.size() > 0, "core start with nothing prepared");
        expect_tok = prep_q.pop_front();
        check(
            core_job.ctx == expect_tok.ctx && core_job.job == expect_tok.job &&
              core_job.buf_sel == expect_tok.buf_sel,
            "core token out of order");
        check_token(core_job, seq, 1'b1);
        if (core_job.uci) begin
          if (cyc < sl_strobe_cyc[seq] + 97 + ex_groups[sl_bank[seq]]) n_early_uci++;
        end else begin
          check(cyc >= sl_strobe_cyc[seq] + 97 + ex_groups[sl_bank[seq]], $sformatf(
                "slot %0d core start %0d cycles after the strobe", seq, cyc - sl_strobe_cyc[seq]));
        end
        check(core_ready, "core start without ready");
        if (cyc - sl_strobe_cyc[seq] < min_core_offset) min_core_offset = cyc - sl_strobe_cyc[seq];
      end

      // Abort marks the contexts busy before a same-cycle strobe
      begin
        bit wait_empty;
        wait_empty = !ab_wait[0] && !ab_wait[1];
        if (abort_req) begin
          for (int c = 0; c < 2; c++) begin
            if (tb_busy[c]) begin
              if (sl_aborted[ctx_slot[c]] == 0) sl_abort_cyc[ctx_slot[c]] = cyc;
              sl_aborted[ctx_slot[c]] = 1;
              tb_aborted[c] = 1;
              ab_wait[c] = 1;
            end
          end
        end
        ab_busy = abort_req || (ab_busy && !wait_empty);
      end

      // Close token held while it waits, summary beats read when first shown
      if (cl_wait)
        check(close_valid && close_token == cl_prev, "close token changed while waiting");
      cl_wait = close_valid && !close_ready;
      if (close_valid)
        check(close_dec == close_decode(
              close_token.kind,
              close_token.status,
              close_token.job.ctx,
              close_token.job.pbch,
              close_token.job.a,
              close_token.job.uci
              ), "decoded close fields differ from the token");
      cl_prev = close_token;
      if (close_valid && close_token.kind == CLOSE_SUMMARY) begin
        if (!sh_on) begin
          sh_beats = nx_beats;
          nx_beats = 0;
          sh_on = 1;
          sl_show_cyc[close_token.slot_seq] = cyc;
        end
        if (close_ready) begin
          check(int'(close_token.beats) == sh_beats, $sformatf(
                "summary of context %0d: %0d beats, expected %0d",
                close_token.ctx,
                close_token.beats,
                sh_beats
                ));
          sh_on = 0;
        end
      end

      // Discarded beats
      if (disc_open) begin
        n_disc++;
        nx_beats++;
      end
      if (disc_drop) begin
        n_disc++;
        if (ov_pend[last_open_ctx] && !ctx_free[last_open_ctx]) begin
          ov_beats[last_open_ctx]++;
        end else begin
          nx_beats++;
        end
      end

      // Strobe
      if (slot_strobe) begin
        bit expect_accept;
        int post_idx;
        int post_gen;
        expect_accept = !tb_busy[need_ctx] &&
            !(have_open && cyc <= last_accept_cyc + 96 + ex_groups[sl_bank[last_open_seq]]);
        check(int'(strobe_seq) == n_strobes, $sformatf("strobe seq %0d", strobe_seq));
        check(slot_accept == expect_accept, $sformatf(
              "accept %0d, expected %0d", slot_accept, expect_accept));
        check(slot_accept == 1'b0 || int'(open_ctx) == need_ctx, "opened the wrong context");
        if (have_open && !sb_frozen[last_open_ctx] && !froze_now[last_open_ctx]) begin
          sb_frozen[last_open_ctx] <= 1'b1;
          sb_short[last_open_ctx]  <= 1'b1;
          freeze_at[last_open_ctx] = NEVER;
        end
        post_idx = (expect_accept && commit_pend) ? shadow_idx : active_idx;
        post_gen = int'(generation) + ((expect_accept && commit_pend) ? 1 : 0);
        if (prev_opened) begin
          sl_expire[last_open_seq] = cyc + 2 + deadline_of(post_idx, sl_bank[last_open_seq]);
        end
        if (expect_accept) begin
          sl_open[n_strobes] = 1;
          sl_ctx[n_strobes] = need_ctx;
          sl_bank[n_strobes] = post_idx;
          sl_gen[n_strobes] = post_gen;
          sl_strobe_cyc[n_strobes] = cyc;
          sb_frozen[need_ctx] <= 1'b0;
          sb_short[need_ctx]  <= 1'b0;
          freeze_at[need_ctx] = (tlast_hi < 0) ? NEVER : cyc + rnd(tlast_lo, tlast_hi);
          open_q.push_back(n_strobes);
          tb_busy[need_ctx] = 1;
          ctx_slot[need_ctx] = n_strobes;
          last_open_seq = n_strobes;
          last_open_ctx = need_ctx;
          need_ctx = 1 - need_ctx;
          last_accept_cyc = cyc;
          have_open = 1;
          n_opened++;
          exp_skip_total += ex_skip[post_idx];
        end else begin
          n_dropped++;
          if (!ov_pend[last_open_ctx]) begin
            ov_pend[last_open_ctx]  = 1;
            ov_first[last_open_ctx] = n_strobes;
            ov_count[last_open_ctx] = 1;
            ov_beats[last_open_ctx] = 0;
          end else begin
            ov_count[last_open_ctx]++;
          end
        end
        prev_opened = expect_accept;
        n_strobes++;
      end

      // Expansion length: the list of the latest slot, PBCH jobs included, is
      // complete exactly 99 + G cycles after its strobe
      if (have_open && mode != "reset") begin
        int groups;
        groups = ex_groups[sl_bank[last_open_seq]];
        if (cyc == last_accept_cyc + 98 + groups) begin
          check(!exp_done_w[last_open_ctx], $sformatf(
                "slot %0d list final 98 + %0d cycles after the strobe", last_open_seq, groups));
        end
        if (cyc == last_accept_cyc + 99 + groups) begin
          check(
              exp_done_w[last_open_ctx] &&
                int'(job_count_w[last_open_ctx]) == ex_count[sl_bank[last_open_seq]],
              $sformatf(
              "slot %0d list not final 99 + %0d cycles after the strobe", last_open_seq, groups));
          n_list_checks++;
        end
      end

      // Discarded beats for the next cycle
      disc_open <= 1'b0;
      disc_drop <= 1'b0;
      if ((disc_en && have_open && rnd(
              1, 100
          ) <= disc_pct) || (cyc + 1 >= plan_first_from && cyc + 1 <= plan_first_to) ||
              (cyc + 1 >= plan_second_from && cyc + 1 <= plan_second_to)) begin
        if (prev_opened) disc_open <= 1'b1;
        else disc_drop <= 1'b1;
      end

      // Releases free the context from the next cycle
      for (int c = 0; c < 2; c++) begin
        if (ctx_free[c]) begin
          check(tb_busy[c], "release of a free context");
          check(sl_summary[ctx_slot[c]] == 1, "release before the summary");
          tb_busy[c] = 0;
          tb_aborted[c] = 0;
          ab_wait[c] = 0;
          ov_pend[c] = 0;
          ov_count[c] = 0;
          ov_beats[c] = 0;
        end
      end
    end
  end

  // The base-station build with no VALID UCI descriptor must match the phone
  // build in every output and cycle
  always @(posedge clk) begin
    if (rst_n && !uci_mode) begin
      n_lockstep++;
      check(
          {phone_slot_accept, phone_strobe_seq, phone_slot_seq, phone_ctx_aborted, phone_ctx_busy,
             phone_abort_busy, phone_prep_start, phone_core_start, phone_close_valid, phone_events,
             phone_scr_start, phone_rel_valid, phone_core_cancel} ==
                {bs_slot_accept, bs_strobe_seq, bs_slot_seq, bs_ctx_aborted, bs_ctx_busy,
                 bs_abort_busy, bs_prep_start, bs_core_start, bs_close_valid, bs_events,
                 bs_scr_start, bs_rel_valid, bs_core_cancel},
          "base-station build differs from the phone build in a control output");
      check(!phone_slot_accept || phone_open_ctx == bs_open_ctx, "opened context differs");
      check(!phone_prep_start || phone_prep_job == bs_prep_job, "prepared token differs");
      check(!phone_core_start || phone_core_job == bs_core_job, "core token differs");
      check(!phone_scr_start || phone_scr_job == bs_scr_job, "screen token differs");
      check(!phone_rel_valid || phone_rel == bs_rel, "verdict relay differs");
      check(
          !phone_close_valid || (phone_close_token == bs_close_token &&
                                   phone_close_dec == bs_close_dec),
          "close token differs");
      for (int c = 0; c < 2; c++) begin
        check(!phone_ctx_busy[c] || phone_ctx_cfg[c] == bs_ctx_cfg[c], "context snapshot differs");
        check(!phone_overrun[c].pending || phone_overrun[c] == bs_overrun[c],
              "overrun entry differs");
      end
    end
  end


  // Rate recovery and code constructor
  longint rr_due[$];
  longint cc_due[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_ready <= 1'b0;
      cc_ready <= 1'b0;
      rr_done  <= 1'b0;
      cc_done  <= 1'b0;
      rr_due.delete();
      cc_due.delete();
    end else begin
      if (slot_strobe && rr_gate_armed) begin
        rr_open_at = cyc + 2 + deadline_of(rr_gate_time_bank, rr_gate_own_bank) + rr_gate_offset;
        rr_gate_armed = 0;
      end
      rr_ready <= (rnd(1, 100) <= ready_pct) && (cyc + 1 >= rr_open_at);
      cc_ready <= (rnd(1, 100) <= ready_pct);
      if (prep_start) begin
        longint last_rr;
        longint last_cc;
        last_rr = (rr_due.size() > 0) ? rr_due[$] : 0;
        last_cc = (cc_due.size() > 0) ? cc_due[$] : 0;
        rr_due.push_back((cyc + rnd(prep_lo, prep_hi) > last_rr) ? cyc + rnd(prep_lo, prep_hi
                         ) : last_rr + 1);
        cc_due.push_back((cyc + rnd(prep_lo, prep_hi) > last_cc) ? cyc + rnd(prep_lo, prep_hi
                         ) : last_cc + 1);
      end
      rr_done <= 1'b0;
      cc_done <= 1'b0;
      if (rr_due.size() > 0 && cyc >= rr_due[0]) begin
        rr_done <= 1'b1;
        void'(rr_due.pop_front());
      end
      if (cc_due.size() > 0 && cyc >= cc_due[0]) begin
        cc_done <= 1'b1;
        void'(cc_due.pop_front());
      end
    end
  end

  // SCL core
  bit core_busy;
  longint core_release_at;
  longint core_result_at;
  job_t core_tok;
  job_t core_res_q[$];

  bit core_released;
  bit core_tok_cancel;
  bit core_out_pending;
  bit core_cancel_q[$];
  bit res_now;
  job_t res_now_tok;

  // Screen model state
  bit scr_busy;
  job_t scr_tok;
  int scr_tag;
  longint scr_due;
  longint scr_abort_due;
  bit scr_reject;
  bit scr_abort_seen;
  int scr_after;

  // The core and the screen share one process, so that a verdict can be timed
  // against the core's start or result in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      core_ready <= 1'b0;
      core_llr_release <= 1'b0;
      core_res_valid <= 1'b0;
      core_busy = 0;
      core_out_pending = 0;
      core_res_q.delete();
      core_cancel_q.delete();
      scr_busy = 0;
      scr_ready <= 1'b0;
      verdict_valid <= 1'b0;
    end else begin
      bit verdict_now;
      bit gate;
      core_llr_release <= 1'b0;
      if (!scr_mode) core_res_valid <= 1'b0;
      res_now = 0;
      if (core_start) begin
        core_busy = 1;
        core_tok = core_job;
        core_tok_cancel = 0;
        core_released = 0;
        core_release_at = cyc + rnd(core_lo, core_hi);
        core_result_at = core_release_at + rnd(0, core_hi / 4);
      end else if (core_busy) begin
        // The cancel ends the job through the abort's flush, within a few cycles
        if (core_cancel) begin
          check(verdict.ctx == core_tok.ctx && verdict.job == core_tok.job,
                "cancel of a job that is not in the core");
          core_tok_cancel = 1;
          if (!core_released && core_release_at > cyc + 3) core_release_at = cyc + rnd(1, 3);
          if (core_result_at > core_release_at + 5) core_result_at = core_release_at + rnd(1, 5);
        end
        if (cyc == core_release_at) begin
          core_llr_release <= 1'b1;
          core_released = 1;
        end
        if (cyc >= core_result_at && cyc > core_release_at) begin
          core_res_q.push_back(core_tok);
          core_cancel_q.push_back(core_tok_cancel);
          core_busy = 0;
          core_res_valid <= 1'b1;
          core_out_pending = scr_mode;
          res_now = 1;
          res_now_tok = core_tok;
        end
      end else begin
        check(!core_cancel, "cancel with the core idle");
      end

      // Screen: a verdict after the planned delay, timed against the core in
      // some plans, and within a few cycles with reject 0 once the job's
      // context is aborted
      verdict_valid <= 1'b0;
      verdict_now = 0;
      if (scr_busy) begin
        bit go;
        if (ctx_aborted[scr_tok.ctx] && !scr_abort_seen) begin
          scr_abort_seen = 1;
          scr_abort_due  = cyc + rnd(1, 3);
          n_abort_screen++;
        end
        case (scr_plan)
          "result":
          go = cyc >= scr_due && ((res_now && res_now_tok.ctx == scr_tok.ctx &&
                                   res_now_tok.job == scr_tok.job) || pj_res[scr_tag] < cyc);
          "after":
          go = cyc >= scr_due && pj_res[scr_tag] < cyc && cyc >= pj_res[scr_tag] + scr_after;
          default: go = cyc >= scr_due;
        endcase
        if (scr_abort_seen) go = cyc >= scr_abort_due;
        if (go) begin
          verdict_valid <= 1'b1;
          verdict.ctx <= scr_tok.ctx;
          verdict.job <= scr_tok.job;
          verdict.reject <= scr_reject && !scr_abort_seen;
          verdict.p <= scr_metric_t'($urandom);
          verdict.m <= scr_conf_t'($urandom);
          verdict_now = 1;
          scr_busy = 0;
        end
      end
      if (scr_start) begin
        check(!scr_busy && scr_ready, "screen start while the screen is busy");
        scr_busy = 1;
        scr_tok = scr_job;
        scr_tag = tag_of[scr_job.ctx][scr_job.job];
        scr_due = cyc + rnd(scr_lo, scr_hi);
        scr_reject = rnd(1, 100) <= rej_pct;
        scr_after = rnd(after_lo, after_hi);
        scr_abort_seen = 0;
      end
      scr_ready <= scr_mode && !scr_busy && (rnd(1, 100) <= scr_ready_pct);

      // In the start plan the core is ready only in verdict cycles, and now
      // and then otherwise so that nothing waits for ever
      gate = (scr_plan != "start") || verdict_now || (rnd(1, 100) <= 2);
      core_ready <= !core_busy && !core_start && !core_out_pending && gate && (rnd(
          1, 100
      ) <= ready_pct);
    end
  end

  // Result unit
  typedef enum int {
    RS_IDLE,
    RS_WAIT_CORE,
    RS_POST_SUMMARY,
    RS_FREE
  } rs_state_e;
  rs_state_e rs_state;
  close_t rs_tok;
  bit rs_have_rel;
  longint cc_rel_due[$];

  task automatic take_close(close_t tok);
    int seq;
    check(open_q.size() > 0, "close token with no slot open");
    seq = open_q[0];
    close_slot = seq;
    check(sl_open[seq] == 1 && sl_summary[seq] == 0, $sformatf("close token for slot %0d", seq));
    check(int'(tok.slot_seq) == seq && int'(tok.generation) == sl_gen[seq], $sformatf(
          "close token slot %0d gen %0d, expected %0d gen %0d",
          tok.slot_seq,
          tok.generation,
          seq,
          sl_gen[seq]
          ));
    check(int'(tok.ctx) == sl_ctx[seq], "close token context");
    case (tok.kind)
      CLOSE_DECODE: begin
        check(int'(tok.job.job) == sl_closed[seq] && sl_closed[seq] < sl_prepped[seq], $sformatf(
              "slot %0d decode close for job %0d", seq, tok.job.job));
        check_token(tok.job, seq, 1'b0);
        sl_closed[seq]++;
      end
      CLOSE_RETIRE: begin
        check(int'(tok.job.job) == sl_closed[seq] && sl_closed[seq] >= sl_prepped[seq], $sformatf(
              "slot %0d retire for job %0d", seq, tok.job.job));
        check_token(tok.job, seq, 1'b0);
        if (sl_aborted[seq] == 1 && tok.status == ST_DEADLINE) begin
          // Retired before the ABORT cycle, one per cycle from the expiry, all
          // ahead of the first ABORTED retirement
          check(
              sl_aborted_retires[seq] == 0 &&
                  longint'(sl_deadline_records[seq]) < sl_abort_cyc[seq] - sl_expire[seq],
              $sformatf("slot %0d job %0d DEADLINE after the abort", seq, tok.job.job));
          n_deadline_closes++;
        end else if (sl_aborted[seq] == 1) begin
          check(tok.status == ST_ABORTED, "retire of an aborted slot not ABORTED");
          sl_aborted_retires[seq]++;
        end else begin
          check(tok.status == ST_DEADLINE && sl_expire[seq] < NEVER, "unexpected DEADLINE");
          n_deadline_closes++;
        end
        if (tok.status == ST_ABORTED) sl_aborted_records[seq]++;
        else sl_deadline_records[seq]++;
        if (tok.job.pbch && tok.status == ST_ABORTED) n_pbch_aborted++;
        if (tok.job.pbch && tok.status == ST_DEADLINE) n_pbch_deadline++;
        if (tok.job.uci && tok.status == ST_ABORTED) n_uci_aborted++;
        if (tok.job.uci && tok.status == ST_DEADLINE) begin
          check(!tok.job.out_of_range, "out-of-range job retired by its deadline");
          n_uci_deadline++;
        end
        sl_closed[seq]++;
      end
      CLOSE_RANGE: begin
        check(int'(tok.job.job) == sl_closed[seq] && ex_oor[sl_bank[seq]][tok.job.job] != 0,
              $sformatf("slot %0d RANGE close for job %0d", seq, tok.job.job));
        check_token(tok.job, seq, 1'b0);
        check(tok.job.buf_sel == 1'b0, "RANGE close with a buffer");
        // The record is ABORTED when it enters after the abort
        if (ctx_aborted[tok.ctx]) sl_aborted_records[seq]++;
        else n_range++;
        sl_closed[seq]++;
      end
      default: begin
        check(tok.kind == CLOSE_SUMMARY, "close kind");
        check(sl_closed[seq] == ex_count[sl_bank[seq]], $sformatf(
              "slot %0d summary after %0d of %0d jobs", seq, sl_closed[seq], ex_count[sl_bank[seq]]
              ));
        check(
            int'(tok.jobs) == ex_count[sl_bank[seq]] && int'(tok.skipped) == ex_skip[sl_bank[seq]],
            $sformatf(
            "slot %0d summary jobs %0d skipped %0d, expected %0d %0d",
            seq,
            tok.jobs,
            tok.skipped,
            ex_count[sl_bank[seq]],
            ex_skip[sl_bank[seq]]
            ));
        check(tok.short_slot == sb_short[tok.ctx], "summary short flag");
        sum_summary_beats += int'(tok.beats);
        sl_sum_beats[seq] = int'(tok.beats);
        sl_take_cyc[seq]  = cyc;
      end
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      close_ready <= 1'b0;
      ctx_free <= '0;
      res_cc_release <= 1'b0;
      rs_state <= RS_IDLE;
      rs_have_rel = 0;
      cc_rel_due.delete();
    end else begin
      res_cc_release <= 1'b0;
      if (cc_rel_due.size() > 0 && cyc >= cc_rel_due[0]) begin
        res_cc_release <= 1'b1;
        void'(cc_rel_due.pop_front());
      end
      case (rs_state)
        RS_IDLE: begin
          if (close_valid && close_ready) begin
            rs_tok = close_token;
            take_close(close_token);
            close_ready <= 1'b0;
            if (close_token.kind == CLOSE_DECODE) begin
              rs_state <= RS_WAIT_CORE;
            end else if (close_token.kind == CLOSE_SUMMARY) begin
              rs_state <= RS_POST_SUMMARY;
            end
          end else begin
            close_ready <= (!stall && (rnd(1, 100) <= ready_pct)) || (cyc + 1 == take_at);
          end
        end
        RS_WAIT_CORE: begin
          if (scr_mode) begin
            int t;
            bit need_core;
            t = tag_of[rs_tok.job.ctx][rs_tok.job.job];
            if (rs_tok.job.screen && !rs_have_rel && rel_q.size() > 0) begin
              int r;
              r = rel_q.pop_front();
              check(r == t, "verdict relay out of job order");
              rs_have_rel = 1;
            end
            need_core = !rs_tok.job.screen || (t >= 0 && pj_core_res[t]);
            if (!rs_tok.job.screen || rs_have_rel) begin
              bit done;
              done = 0;
              if (!need_core) begin
                done = 1;
              end else if (core_res_valid && core_res_q.size() > 0) begin
                job_t res;
                bit   cancelled;
                res = core_res_q.pop_front();
                cancelled = core_cancel_q.pop_front();
                check(res.ctx == rs_tok.job.ctx && res.job == rs_tok.job.job, "core result order");
                check(t >= 0 && cancelled == pj_cancel[t], "cancel token differs from the cancel");
                core_res_valid <= 1'b0;
                core_out_pending = 0;
                done = 1;
              end
              if (done) begin
                longint last;
                if (ctx_aborted[rs_tok.job.ctx]) sl_aborted_records[close_slot]++;
                else sl_decode_records[close_slot]++;
                if (rs_tok.job.screen && t >= 0 && pj_reject[t]) n_screened_records++;
                last = (cc_rel_due.size() > 0) ? cc_rel_due[$] : 0;
                cc_rel_due.push_back((cyc + rnd(result_lo, result_hi) > last) ? cyc + rnd(
                                     result_lo, result_hi) : last + 1);
                rs_have_rel = 0;
                rs_state <= RS_IDLE;
              end
            end
          end else if (core_res_q.size() > 0) begin
            job_t   res;
            longint last;
            res = core_res_q.pop_front();
            void'(core_cancel_q.pop_front());
            check(res.ctx == rs_tok.job.ctx && res.job == rs_tok.job.job, "core result order");
            if (ctx_aborted[res.ctx]) sl_aborted_records[close_slot]++;
            else sl_decode_records[close_slot]++;
            last = (cc_rel_due.size() > 0) ? cc_rel_due[$] : 0;
            cc_rel_due.push_back((cyc + rnd(result_lo, result_hi) > last) ? cyc + rnd(
                                 result_lo, result_hi) : last + 1);
            rs_state <= RS_IDLE;
          end
        end
        RS_POST_SUMMARY: begin
          if (!stall && cc_rel_due.size() == 0) begin
            sl_summary[close_slot] = 1;
            void'(open_q.pop_front());
            ctx_free[rs_tok.ctx] <= 1'b1;
            rs_state <= RS_FREE;
          end
        end
        default: begin
          // The entry is read in the release cycle
          if (overrun[rs_tok.ctx].pending) begin
            n_overrun_posted++;
            sum_overrun_beats += int'(overrun[rs_tok.ctx].beats);
          end
          ctx_free <= '0;
          rs_state <= RS_IDLE;
        end
      endcase
    end
  end


  // A summary presented in the cycle after a summary was taken, with a beat
  // discarded in the take cycle
  logic summary_taken_r;
  logic disc_open_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      summary_taken_r <= 1'b0;
      disc_open_r <= 1'b0;
    end else begin
      summary_taken_r <= close_valid && close_ready && (close_token.kind == CLOSE_SUMMARY);
      disc_open_r <= disc_open;
    end
  end

  cp_summary_after_take_discard :
  cover property (@(posedge clk) disable iff (!rst_n)
    summary_taken_r && disc_open_r && close_valid && (close_token.kind == CLOSE_SUMMARY));

  // Stimulus
  task automatic tick(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic strobe();
    slot_strobe <= 1'b1;
    tick(1);
    slot_strobe <= 1'b0;
  endtask

  task automatic strobe_abort();
    slot_strobe <= 1'b1;
    abort_req   <= 1'b1;
    tick(1);
    slot_strobe <= 1'b0;
    abort_req   <= 1'b0;
  endtask

  task automatic abort();
    abort_req <= 1'b1;
    tick(1);
    abort_req <= 1'b0;
  endtask

  task automatic commit(int idx);
    commit_req <= 1'b1;
    commit_idx <= idx;
    tick(1);
    commit_req <= 1'b0;
  endtask

  // Waits from the next cycle on, so that the monitor has seen a strobe of this edge
  task automatic wait_idle();
    tick(1);
    while (tb_busy[0] || tb_busy[1] || close_valid || rs_state != RS_IDLE) begin
      tick(1);
    end
    tick(20);
  endtask

  // Slot run where the slot's packet ends at TLAST
  task automatic one_slot(int bank_idx);
    commit(bank_idx);
    tick(rnd(1, 5));
    strobe();
    tick(200);
    wait_idle();
  endtask

  task automatic final_checks();
    wait_idle();
    tick(600);
    for (int s = 0; s < n_strobes; s++) begin
      if (sl_open[s] == 1) begin
        check(sl_summary[s] == 1, $sformatf("slot %0d has no summary", s));
        check(sl_closed[s] == ex_count[sl_bank[s]], $sformatf("slot %0d jobs not all closed", s));
        if (sl_aborted[s] == 1) begin
          check(
              sl_decode_records[s] == 0 || mode == "strobe_abort" || mode == "random" || mode == "reset" ||
                  mode == "screen" || mode == "screen_abort",
              $sformatf("slot %0d aborted with %0d normal records", s, sl_decode_records[s]));
        end
      end
    end
    check(ev_open == n_opened && ev_drop == n_dropped && ev_overrun == n_dropped, $sformatf(
          "slot events %0d %0d %0d", ev_open, ev_drop, ev_overrun));
    check(ev_skip == exp_skip_total, $sformatf(
          "skip events %0d, expected %0d", ev_skip, exp_skip_total));
    check(ev_deadline == n_deadline_closes, "deadline events");
    check(ev_beats == n_disc, "beat events");
    check(sum_summary_beats + sum_overrun_beats == n_disc, $sformatf(
          "discarded beats %0d + %0d, expected %0d", sum_summary_beats, sum_overrun_beats, n_disc));
    check(!ab_busy, "abort still busy");
    if ($test$plusargs("want_pbch_deadline")) begin
      check(n_pbch_deadline > 0, "no PBCH job retired for its deadline");
    end
    if ($test$plusargs("want_pbch_aborted")) begin
      check(n_pbch_aborted > 0, "no PBCH job retired as ABORTED");
    end
    check(n_list_checks > 0 || mode == "reset", "no list completion checked");
    if ($test$plusargs("want_early_uci")) begin
      check(n_early_uci > 0, "no UCI job started before the end of its expansion");
    end
    if ($test$plusargs("want_range")) begin
      check(n_range > 0, "no RANGE close");
    end
    if ($test$plusargs("want_uci_deadline")) begin
      check(n_uci_deadline > 0, "no UCI job retired for its deadline");
    end
    if ($test$plusargs("want_uci_aborted")) begin
      check(n_uci_aborted > 0, "no UCI job retired as ABORTED");
    end
    check(uci_mode || n_lockstep > 0, "base-station build never compared");
    purge_dropped();
    check(prep_q.size() == 0 && core_res_q.size() == 0, "tokens left over");
    for (int t = 0; t < n_tags; t++) begin
      bit dropped;
      dropped = pj_reject[t] && pj_start[t] == NEVER;
      if (pj_tok[t].screen) begin
        check(pj_scr[t] != NEVER && pj_rel[t] == 1, $sformatf(
              "job tag %0d: screened %0d, %0d relays", t, pj_scr[t] != NEVER, pj_rel[t]));
      end else begin
        check(pj_scr[t] == NEVER && pj_rel[t] == 0, $sformatf("exempt job tag %0d screened", t));
      end
      if (!dropped) begin
        check(pj_start[t] != NEVER && pj_llr[t] != NEVER && pj_res[t] != NEVER, $sformatf(
              "job tag %0d never finished in the core", t));
      end
      check(pj_ccrel[t] != NEVER, $sformatf("job tag %0d: table set never released", t));
    end
    if ($test$plusargs("want_drop")) check(n_drop > 0, "no reject before the core start");
    if ($test$plusargs("want_cancel")) check(n_cancel > 0, "no reject during the core's decode");
    if ($test$plusargs("want_same_start")) begin
      check(n_rej_same_start > 0, "no reject in the cycle of the core start");
      check(n_pass_same_start > 0, "no pass in the cycle of the core start");
    end
    if ($test$plusargs("want_same_result")) begin
      check(n_rej_same_result > 0, "no reject in the cycle of the core's result");
    end
    if ($test$plusargs("want_after")) begin
      check(n_rej_after_result > 0, "no reject after the core's result");
      check(n_pass_after_result > 0, "no pass after the core's result");
    end
    if ($test$plusargs("want_abort_screen")) begin
      check(n_abort_screen > 0, "no abort with a job in the screen");
    end
    if ($test$plusargs("want_reset_screen")) begin
      check(n_reset_screen > 0, "no reset with a job in the screen");
    end
    if (scr_mode) begin
      $display(
          "screen: %0d verdicts, %0d drops, %0d cancels, same-cycle start %0d reject %0d pass, reject at result %0d, after result %0d reject %0d pass, %0d aborts in the screen, %0d SCREENED",
          n_verdicts, n_drop, n_cancel, n_rej_same_start, n_pass_same_start, n_rej_same_result,
          n_rej_after_result, n_pass_after_result, n_abort_screen, n_screened_records);
    end
    $display(
        "slots %0d opened %0d dropped, %0d deadline retirements, %0d aborted records, %0d overrun entries",
        n_opened, n_dropped, n_deadline_closes, total_aborted(), n_overrun_posted);
    $display("earliest preparation %0d and core start %0d cycles after the strobe",
             min_prep_offset, min_core_offset);
    $display("%0d UCI core starts before the end of expansion, %0d RANGE closes", n_early_uci,
             n_range);
    $display("%0d UCI DEADLINE and %0d UCI ABORTED retirements", n_uci_deadline, n_uci_aborted);
  endtask

  function automatic int range_count(int b);
    int n;
    n = 0;
    for (int j = 0; j < ex_count[b]; j++) n += ex_oor[b][j];
    return n;
  endfunction

  function automatic int total_aborted();
    int n;
    n = 0;
    for (int s = 0; s < n_strobes; s++) n += sl_aborted_records[s];
    return n;
  endfunction

  // Everything the model knows is lost with a reset
  task automatic model_reset();
    for (int s = 0; s < MAX_SLOTS; s++) begin
      sl_open[s] = 0;
      sl_expire[s] = NEVER;
      sl_aborted[s] = 0;
      sl_prepped[s] = 0;
      sl_prep_cyc[s] = NEVER;
      sl_closed[s] = 0;
      sl_summary[s] = 0;
      sl_aborted_records[s] = 0;
      sl_aborted_retires[s] = 0;
      sl_abort_cyc[s] = NEVER;
      sl_deadline_records[s] = 0;
      sl_decode_records[s] = 0;
      sl_sum_beats[s] = -1;
      sl_show_cyc[s] = NEVER;
      sl_take_cyc[s] = NEVER;
    end
    n_strobes = 0;
    n_opened = 0;
    n_dropped = 0;
    need_ctx = 0;
    last_open_seq = 0;
    last_open_ctx = 0;
    have_open = 0;
    prev_opened = 0;
    close_slot = 0;
    tb_buf = 0;
    exp_abort_done = 0;
    exp_skip_total = 0;
    n_deadline_closes = 0;
    n_pbch_aborted = 0;
    n_pbch_deadline = 0;
    n_list_checks = 0;
    n_early_uci = 0;
    n_range = 0;
    n_uci_deadline = 0;
    n_uci_aborted = 0;
    n_overrun_posted = 0;
    n_disc = 0;
    sum_summary_beats = 0;
    sum_overrun_beats = 0;
    ev_open = 0;
    ev_drop = 0;
    ev_overrun = 0;
    ev_beats = 0;
    ev_skip = 0;
    ev_deadline = 0;
    ev_abort_done = 0;
    ab_busy = 0;
    for (int c = 0; c < 2; c++) begin
      tb_busy[c] = 0;
      tb_aborted[c] = 0;
      ab_wait[c] = 0;
      ov_pend[c] = 0;
      ov_first[c] = 0;
      ov_count[c] = 0;
      ov_beats[c] = 0;
      ctx_slot[c] = 0;
    end
    prep_q.delete();
    open_q.delete();
    tags_reset();
    min_prep_offset = NEVER;
    min_core_offset = NEVER;
  endtask

  // Scenarios
  task automatic run_expand();
    for (int b = 0; b < n_banks; b++) begin
      one_slot(b);
    end
  endtask

  task automatic run_merge();
    // The packet ends a few cycles after the strobe, long before expansion does
    prep_lo   = 1;
    prep_hi   = 3;
    ready_pct = 100;
    tlast_lo  = 3;
    tlast_hi  = 6;
    for (int i = 0; i < 3; i++) begin
      one_slot(0);
    end
    for (int s = 0; s < n_strobes; s++) begin
      check(sl_decode_records[s] + range_count(0) == ex_count[0], "merged jobs not decoded");
    end
  endtask

  task automatic run_commit();
    prep_lo   = 1;
    prep_hi   = 4;
    core_lo   = 2;
    core_hi   = 6;
    ready_pct = 100;
    tlast_lo  = 5;
    tlast_hi  = 120;
    for (int i = 0; i < 80; i++) begin
      if (rnd(0, 2) == 0) begin
        commit(rnd(0, n_banks - 1));
      end
      tick(rnd(1, 10));
      strobe();
      tick(rnd(10, 100) - 1);
    end
    check(n_dropped > 10, "too few dropped slots");
    check(int'(generation) > 3, "too few commits applied");
  endtask

  task automatic run_deadline();
    core_lo = 150;
    core_hi = 250;
    commit(1);
    tick(3);
    for (int i = 0; i < 8; i++) begin
      strobe();
      tick(rnd(300, 500));
    end
    check(n_deadline_closes > 0, "no deadline retirement");
  endtask

  task automatic run_deadline_early();
    // Deadline below 1: the slot expires while it is still being expanded
    commit(2);
    tick(3);
    for (int i = 0; i < 4; i++) begin
      strobe();
      tick(19);
      strobe();
      tick(400);
    end
    check(n_deadline_closes > 0, "no deadline retirement");
  endtask

  task automatic run_abort(int offset);
    int seq;
    commit(0);
    tick(3);
    seq = n_strobes;
    strobe();
    tick(offset - 1);
    abort();
    tick(300);
    strobe();
    tick(300);
    wait_idle();
    check(sl_aborted[seq] == 1, "slot not aborted");
    check(sl_aborted_records[seq] == ex_count[sl_bank[seq]], $sformatf(
          "%0d of %0d jobs ABORTED", sl_aborted_records[seq], ex_count[sl_bank[seq]]));
    check(sl_aborted[seq+1] == 0 && sl_aborted_records[seq+1] == 0, "next slot aborted");
    check(ev_abort_done == 1, "abort done events");
  endtask

  // Abort in the cycle in which the deadline expires: nothing is retired DEADLINE
  task automatic run_abort_deadline();
    int seq;
    commit(2);
    tick(3);
    seq = n_strobes;
    strobe();
    tick(19);
    strobe();
    tick(1);
    check(sl_expire[seq] == cyc + 1, $sformatf("expiry predicted at %0d", sl_expire[seq]));
    abort();
    tick(300);
    wait_idle();
    check(sl_deadline_records[seq] == 0 && ev_deadline == 0, "DEADLINE after a same-cycle abort");
    check(sl_aborted_records[seq] == ex_count[sl_bank[seq]], "jobs not all ABORTED");
  endtask

  // For strobe k+1 in cycle s and a value V, slot k is past its deadline from
  // X = s + 2 + V (s + 2 when V is below 1), and a job prepared in cycle t reads
  // its soft bits from t + 1. Rate recovery becomes ready in X + free_at. With
  // free_at = -2 job 0 is free to start in X - 2 and must start there, and job 1
  // is free in X - 1 and must not. With free_at of -1 or 0 nothing starts.
  // With next of 0 or more, strobe k+1 applies a commit of bank next, whose
  // slot time gives V together with the guard of slot k's bank.
  task automatic run_deadline_exact(int bank, int free_at, bit abort_at_expiry, int next = -1);
    int seq;
    int time_bank;
    longint strobe_cyc;
    longint expiry;
    ready_pct = 100;
    prep_lo = 1;
    prep_hi = 4;
    core_lo = 5;
    core_hi = 20;
    tlast_lo = 20;
    tlast_hi = 40;
    rr_open_at = NEVER;
    commit(bank);
    tick(3);
    seq = n_strobes;
    strobe();
    tick(150);
    check(ex_count[bank] >= 2 && sl_prepped[seq] == 0,
          "scenario: slot not held before its deadline");
    time_bank = bank;
    if (next >= 0) begin
      commit(next);
      time_bank = next;
    end
    rr_gate_armed = 1;
    rr_gate_offset = free_at;
    rr_gate_time_bank = time_bank;
    rr_gate_own_bank = bank;
    strobe();
    strobe_cyc = cyc;
    expiry = strobe_cyc + 2 + deadline_of(time_bank, bank);
    watch_cyc = expiry + free_at;
    $display("deadline value %0d, strobe in cycle %0d, expiry in cycle %0d", deadline_value(
             time_bank, bank), strobe_cyc, expiry);

    if (abort_at_expiry) begin
      while (cyc < expiry - 1) tick(1);
      abort();
    end
    while (cyc < expiry + 2) tick(1);
    if (next >= 0) begin
      check(sl_open[seq+1] == 1 && sl_bank[seq+1] == next && sl_ctx[seq+1] != sl_ctx[seq],
            "scenario: strobe k+1 did not open slot k+1 under the committed bank");
      check(
          ctx_cfg[sl_ctx[seq]].glob == banks[bank].glob &&
              ctx_cfg[sl_ctx[seq+1]].glob == banks[next].glob,
          "snapshots of slots k and k+1");
    end
    check(sl_expire[seq] == expiry, $sformatf("expiry predicted at %0d", sl_expire[seq]));
    check(watch_free, "scenario: job not free to start in the watched cycle");
    if (free_at < -1) begin
      check(watch_prep && sl_prepped[seq] == 1 && sl_prep_cyc[seq] == expiry + free_at, $sformatf(
            "slot %0d: %0d jobs started, last in cycle %0d, expected one in cycle %0d",
            seq,
            sl_prepped[seq],
            sl_prep_cyc[seq],
            expiry + free_at
            ));
    end else begin
      check(!watch_prep && sl_prepped[seq] == 0, $sformatf(
            "slot %0d: job started in cycle %0d, at or after its deadline", seq, sl_prep_cyc[seq]));
    end
    wait_idle();
    if (abort_at_expiry) begin
      check(sl_deadline_records[seq] == 0 && ev_deadline == 0, "DEADLINE after a same-cycle abort");
      check(sl_aborted_records[seq] == ex_count[bank], "jobs not all ABORTED");
    end else begin
      check(sl_deadline_records[seq] == ex_count[bank] - sl_prepped[seq], $sformatf(
            "%0d DEADLINE records, expected %0d",
            sl_deadline_records[seq],
            ex_count[bank] - sl_prepped[seq]
            ));
    end
  endtask

  // ABORT in cycle X + after, where X is the slot's expiry. Nothing starts, the
  // jobs retired in X to X + after - 1 keep DEADLINE and the rest are ABORTED.
  task automatic run_abort_after_deadline(int bank, int after);
    int seq;
    longint expiry;
    ready_pct  = 100;
    tlast_lo   = 20;
    tlast_hi   = 40;
    rr_open_at = NEVER;
    commit(bank);
    tick(3);
    seq = n_strobes;
    strobe();
    tick(150);
    strobe();
    expiry = cyc + 2 + deadline_of(bank, bank);
    while (cyc < expiry + after - 1) tick(1);
    abort();
    rr_open_at = 0;
    tick(300);
    wait_idle();
    check(sl_expire[seq] == expiry, $sformatf("expiry predicted at %0d", sl_expire[seq]));
    check(sl_prepped[seq] == 0, "job started after its deadline");
    check(sl_deadline_records[seq] == after && sl_aborted_records[seq] == ex_count[bank] - after,
          $sformatf(
          "%0d DEADLINE and %0d ABORTED records, expected %0d and %0d",
          sl_deadline_records[seq],
          sl_aborted_records[seq],
          after,
          ex_count[bank] - after
          ));
  endtask

  task automatic run_strobe_abort();
    core_lo = 100;
    core_hi = 150;
    commit(0);
    tick(3);
    strobe();
    tick(400);
    strobe_abort();
    tick(300);
    wait_idle();
    check(sl_aborted[0] == 1 && sl_aborted[1] == 0, "abort in the strobe cycle");
    check(sl_aborted_records[1] == 0, "slot opened by the strobe aborted");
    check(sl_aborted_records[0] > 0, "aborted slot without ABORTED records");
    // Abort with nothing busy
    abort();
    tick(5);
    check(ev_abort_done == 2, "abort done events");
  endtask

  task automatic run_overrun();
    core_lo  = 20;
    core_hi  = 40;
    tlast_lo = 20;
    tlast_hi = 60;
    disc_pct = 20;
    commit(3);
    tick(3);
    strobe();
    tick(50);
    strobe();  // dropped during expansion, so slot 10 lands in B
    tick(300);
    for (int i = 2; i < 10; i++) begin
      strobe();
      tick(400);
    end
    disc_en <= 1'b1;
    stall   <= 1'b1;
    strobe();  // slot 10 in B
    tick(300);
    strobe();  // slot 11 in A
    tick(300);
    strobe();  // slot 12 dropped: B still holds slot 10
    tick(200);
    disc_en <= 1'b0;
    tick(5);
    stall <= 1'b0;
    while (tb_busy[1]) tick(1);
    stall <= 1'b1;
    tick(10);
    disc_en <= 1'b1;
    strobe();  // slot 13 in B
    tick(300);
    strobe();  // slot 14 dropped: A still holds slot 11
    tick(200);
    disc_en <= 1'b0;
    tick(5);
    check(
        sl_ctx[10] == 1 && sl_ctx[11] == 0 && sl_open[12] == 0 && sl_ctx[13] == 1 &&
          sl_open[14] == 0,
        "overrun scenario contexts");
    check(ov_pend[0] && ov_first[0] == 12 && ov_count[0] == 1, "entry of context A");
    check(ov_pend[1] && ov_first[1] == 14 && ov_count[1] == 1, "entry of context B");
    stall <= 1'b0;
    tick(10);
    strobe();
    tick(300);
    wait_idle();
    check(n_overrun_posted == 3, $sformatf("%0d overrun entries posted", n_overrun_posted));
  endtask

  // Beats discarded after the summary token is queued, while it waits behind
  // its slot's decodes, belong to that summary
  task automatic run_late_beats();
    int seq;
    int n_before;
    prep_lo   = 1;
    prep_hi   = 3;
    core_lo   = 400;
    core_hi   = 400;
    ready_pct = 100;
    tlast_lo  = 3;
    tlast_hi  = 6;
    disc_pct  = 100;
    commit(0);
    tick(3);
    seq = n_strobes;
    strobe();
    tick(150);
    check(ex_count[0] <= 2 && sl_prepped[seq] == ex_count[0] && sl_sum_beats[seq] < 0,
          "slot not waiting on its decodes");
    n_before = n_disc;
    disc_en <= 1'b1;
    tick(60);
    disc_en <= 1'b0;
    tick(2);
    check(sl_sum_beats[seq] < 0, "summary taken while beats were discarded");
    wait_idle();
    check(n_disc - n_before == 60, $sformatf("%0d beats discarded", n_disc - n_before));
    check(sl_sum_beats[seq] == n_disc, $sformatf(
          "slot summary %0d beats, expected %0d", sl_sum_beats[seq], n_disc));
  endtask

  // A summary presented in the cycle right after the take of the one before,
  // with beats discarded while the first one waits, in the take cycle and
  // after it. The expected BEATS come from the generator.
  task automatic run_spill(int plan);
    int fd;
    int code;
    int count;
    int v[7];
    int seq_a;
    int seq_b;
    int seq_c;
    longint take;
    fd = $fopen({build_dir, "/cases/spill_plan.txt"}, "r");
    if (fd == 0) fail("cannot open spill_plan.txt");
    code = $fscanf(fd, "%d", count);
    if (code != 1 || plan >= count) fail("bad spill plan file or plan index");
    for (int p = 0; p <= plan; p++) begin
      code = $fscanf(fd, "%d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6]);
      if (code != 7) fail("bad spill plan line");
    end
    $fclose(fd);
    check(ex_count[0] == 0, "spill bank has jobs");

    ready_pct = 100;
    tlast_lo  = 3;
    tlast_hi  = 3;
    commit(0);
    tick(3);
    stall <= 1'b1;

    // Slot A, with the phase-1 beats counted from its strobe
    seq_a = n_strobes;
    strobe();
    tick(1);
    plan_first_from = sl_strobe_cyc[seq_a] + v[0];
    plan_first_to   = sl_strobe_cyc[seq_a] + v[0] + v[1] - 1;
    while (cyc < sl_strobe_cyc[seq_a] + 100) tick(1);

    // Slot B, whose summary queues behind A's
    seq_b = n_strobes;
    strobe();
    tick(1);
    check(sl_open[seq_a] == 1 && sl_open[seq_b] == 1, "spill slots not both opened");
    while (cyc < sl_strobe_cyc[seq_b] + 150) tick(1);
    take = cyc + 20;
    plan_second_from = take + v[2];
    plan_second_to = take + v[3];
    take_at = take;
    while (cyc < take + 12) tick(1);

    // The case must have happened as planned
    check(sl_take_cyc[seq_a] == take, $sformatf(
          "summary of slot %0d taken in cycle %0d, planned %0d", seq_a, sl_take_cyc[seq_a], take));
    check(
        sl_show_cyc[seq_b] == take + 1, $sformatf(
        "summary of slot %0d presented %0d cycles after the take", seq_b, sl_show_cyc[seq_b] - take
        ));
    check(v[1] == 0 || sl_show_cyc[seq_a] > plan_first_to, "phase 1 not before the first summary");
    check(sl_show_cyc[seq_a] < take + v[2], "phase 2 not after the first summary is presented");
    stall <= 1'b0;

    // Slot C takes the rest
    while (tb_busy[0] || tb_busy[1]) tick(1);
    tick(5);
    seq_c = n_strobes;
    strobe();
    wait_idle();
    check(sl_sum_beats[seq_a] == v[4] && sl_sum_beats[seq_b] == v[5] && sl_sum_beats[seq_c] == v[6],
          $sformatf(
          "summary BEATS %0d %0d %0d, expected %0d %0d %0d",
          sl_sum_beats[seq_a],
          sl_sum_beats[seq_b],
          sl_sum_beats[seq_c],
          v[4],
          v[5],
          v[6]
          ));
    $display(
        "spill plan %0d: summaries presented %0d and %0d cycles after their strobes, BEATS %0d %0d %0d",
        plan, sl_show_cyc[seq_a] - sl_strobe_cyc[seq_a], sl_show_cyc[seq_b] - sl_strobe_cyc[seq_b],
        sl_sum_beats[seq_a], sl_sum_beats[seq_b], sl_sum_beats[seq_c]);
  endtask

  task automatic run_random();
    run_random_for(150);
    stall   <= 1'b0;
    disc_en <= 1'b0;
    tick(5);
    strobe();
  endtask

  task automatic run_random_for(int strobes);
    disc_pct = 5;
    tlast_lo = 20;
    tlast_hi = 3000;
    for (int i = 0; i < strobes; i++) begin
      int pick;
      pick = rnd(0, 99);
      if (pick < 30) commit(rnd(0, n_banks - 1));
      if (pick >= 30 && pick < 34) abort();
      stall   <= (rnd(0, 9) == 0);
      disc_en <= (rnd(0, 3) == 0);
      tick(rnd(1, 30));
      strobe();
      tick(rnd(50, 1500));
    end
  endtask

  // A strobe in the second cycle of each bank's expansion, inside the UCI pass
  // when G is 2 or more, and strobes in the three cycles around its end of
  // 96 + G cycles: only the one right after the end opens a slot
  task automatic run_exp_edge();
    for (int b = 0; b < n_banks; b++) begin
      int seq;
      int opened;
      longint exp_end;
      commit(b);
      tick(3);
      seq = n_strobes;
      strobe();
      tick(1);
      exp_end = sl_strobe_cyc[seq] + 96 + ex_groups[b];
      strobe();
      tick(1);
      check(n_strobes == seq + 2 && sl_open[seq+1] == 0, $sformatf(
            "bank %0d: strobe in the second cycle of expansion not dropped", b));
      seq++;
      while (cyc < exp_end - 1) tick(1);
      strobe();
      strobe();
      strobe();
      tick(1);
      opened = 0;
      for (int k = 1; k <= 3; k++) begin
        if (sl_open[seq+k] == 1) begin
          opened++;
          check(sl_strobe_cyc[seq+k] == exp_end + 1, $sformatf(
                "bank %0d: slot opened %0d cycles after the strobe, expected %0d",
                b,
                sl_strobe_cyc[seq+k] - sl_strobe_cyc[seq-1],
                97 + ex_groups[b]
                ));
        end
      end
      check(opened == 1 && sl_open[seq-1] == 1, $sformatf(
            "bank %0d: %0d of the strobes around the end of expansion opened", b, opened));
      wait_idle();
      tick(200);
      wait_idle();
    end
  endtask

  // Reset in mid-traffic, then a strobe in the first cycle after it
  task automatic run_reset();
    run_random_for(40);
    tick(rnd(1, 700));
    rst_n <= 1'b0;
    slot_strobe <= 1'b0;
    abort_req <= 1'b0;
    commit_req <= 1'b0;
    stall <= 1'b0;
    disc_en <= 1'b0;
    tick(1);
    model_reset();
    tick(rnd(1, 4));
    rst_n <= 1'b1;
    strobe();
    tick(1);
    check(n_opened == 1 && sl_ctx[0] == 0 && sl_gen[0] == 0, "first strobe after reset");
    tick(150);
    run_random_for(40);
    stall   <= 1'b0;
    disc_en <= 1'b0;
    tick(5);
    strobe();
  endtask

  // Reset for one cycle in mid-expansion, then a strobe in the first cycle
  // after it and a whole slot
  task automatic run_reset_expansion(int offset);
    commit(0);
    tick(3);
    strobe();
    tick(offset - 1);
    rst_n <= 1'b0;
    tick(1);
    model_reset();
    rst_n <= 1'b1;
    strobe();
    tick(1);
    check(n_opened == 1 && sl_ctx[0] == 0 && sl_gen[0] == 0, "first strobe after reset");
    tick(200);
    wait_idle();
  endtask

  // Screen tests: traffic with the screen on, with commits and, when asked,
  // aborts, then a strobe that ends the last packet
  task automatic run_screen();
    int strobes;
    int abort_pct;
    int gap_lo;
    int gap_hi;
    if (!$value$plusargs("strobes=%d", strobes)) strobes = 30;
    if (!$value$plusargs("abort_pct=%d", abort_pct)) abort_pct = 0;
    if (!$value$plusargs("gap_lo=%d", gap_lo)) gap_lo = 200;
    if (!$value$plusargs("gap_hi=%d", gap_hi)) gap_hi = 1500;
    disc_pct = 5;
    tlast_lo = 20;
    tlast_hi = 3000;
    for (int i = 0; i < strobes; i++) begin
      int pick;
      pick = rnd(0, 99);
      if (pick < 30) commit(rnd(0, n_banks - 1));
      if (rnd(0, 99) < abort_pct) abort();
      stall   <= (rnd(0, 9) == 0);
      disc_en <= (rnd(0, 3) == 0);
      tick(rnd(1, 30));
      strobe();
      tick(rnd(gap_lo, gap_hi));
    end
    stall   <= 1'b0;
    disc_en <= 1'b0;
    tick(5);
    strobe();
  endtask

  // ABORT while the screen decodes a job of the slot
  task automatic run_screen_abort();
    tlast_lo = 20;
    tlast_hi = 300;
    for (int i = 0; i < 8; i++) begin
      longint limit;
      commit(rnd(0, n_banks - 1));
      tick(rnd(1, 5));
      strobe();
      limit = cyc + 3000;
      while (!scr_busy && cyc < limit) tick(1);
      tick(rnd(0, 20));
      abort();
      wait_idle();
    end
    tick(5);
    strobe();
  endtask

  // Reset while the screen decodes a job, then a strobe in the first cycle
  // after it, with the screen free from that cycle on
  task automatic run_screen_reset();
    for (int i = 0; i < 3; i++) begin
      longint limit;
      commit(rnd(0, n_banks - 1));
      tick(rnd(1, 5));
      strobe();
      limit = cyc + 3000;
      while (!scr_busy && cyc < limit) tick(1);
      tick(rnd(0, 20));
      if (scr_busy) n_reset_screen++;
      rst_n <= 1'b0;
      slot_strobe <= 1'b0;
      abort_req <= 1'b0;
      commit_req <= 1'b0;
      stall <= 1'b0;
      disc_en <= 1'b0;
      tick(1);
      model_reset();
      tick(rnd(1, 4));
      rst_n <= 1'b1;
      strobe();
      tick(1);
      check(n_opened == 1 && sl_ctx[0] == 0 && sl_gen[0] == 0, "first strobe after reset");
      tick(1500);
      wait_idle();
    end
    tick(5);
    strobe();
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "expand";
    if (!$value$plusargs("cases=%s", case_name)) case_name = "expand";
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/sched";
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 3000000;
    load_cases({build_dir, "/cases/", case_name, ".txt"});

    // Screen knobs. SCREEN_EN is set in every bank, or in every other one.
    scr_mode = $test$plusargs("scr");
    if (!$value$plusargs("plan=%s", scr_plan)) scr_plan = "time";
    if (!$value$plusargs("scr_lo=%d", scr_lo)) scr_lo = 20;
    if (!$value$plusargs("scr_hi=%d", scr_hi)) scr_hi = 450;
    if (!$value$plusargs("after_lo=%d", after_lo)) after_lo = 1;
    if (!$value$plusargs("after_hi=%d", after_hi)) after_hi = 40;
    if (!$value$plusargs("rej_pct=%d", rej_pct)) rej_pct = 50;
    if (!$value$plusargs("scr_ready_pct=%d", scr_ready_pct)) scr_ready_pct = 80;
    if (scr_mode) begin
      for (int b = 0; b < n_banks; b++) begin
        banks[b].glob.screen_en = $test$plusargs("screen_alt") ? (b % 2 == 0) : 1'b1;
      end
    end

    prep_lo = 2;
    prep_hi = 40;
    core_lo = 5;
    core_hi = 60;
    result_lo = 1;
    result_hi = 10;
    ready_pct = 80;
    tlast_lo = 20;
    tlast_hi = 400;
    disc_pct = 3;
    rr_open_at = 0;
    rr_gate_armed = 0;
    watch_cyc = NEVER;
    plan_first_from = NEVER;
    plan_first_to = 0;
    plan_second_from = NEVER;
    plan_second_to = 0;
    take_at = NEVER;

    model_reset();
    errors = 0;

    rst_n = 1'b0;
    slot_strobe = 1'b0;
    abort_req = 1'b0;
    commit_req = 1'b0;
    commit_idx = 0;
    stall = 1'b0;
    disc_en = 1'b0;
    tick(5);
    rst_n <= 1'b1;
    tick(3);

    if (scr_mode) begin
      if (!$value$plusargs("core_lo=%d", core_lo)) core_lo = 5;
      if (!$value$plusargs("core_hi=%d", core_hi)) core_hi = 60;
    end

    case (mode)
      "screen": run_screen();
      "screen_abort": run_screen_abort();
      "screen_reset": run_screen_reset();
      "expand": run_expand();
      "merge": run_merge();
      "commit": run_commit();
      "deadline": run_deadline();
      "deadline_early": run_deadline_early();
      "abort": begin
        int offset;
        if (!$value$plusargs("abort_at=%d", offset)) offset = 1;
        run_abort(offset);
      end
      "strobe_abort": run_strobe_abort();
      "abort_deadline": run_abort_deadline();
      "abort_after_deadline": begin
        int bank;
        int after;
        if (!$value$plusargs("bank=%d", bank)) bank = 0;
        if (!$value$plusargs("after=%d", after)) after = 2;
        run_abort_after_deadline(bank, after);
      end
      "deadline_exact": begin
        int bank;
        int free_at;
        int abort_at_expiry;
        int next;
        if (!$value$plusargs("bank=%d", bank)) bank = 0;
        if (!$value$plusargs("free_at=%d", free_at)) free_at = -1;
        if (!$value$plusargs("abort_at_expiry=%d", abort_at_expiry)) abort_at_expiry = 0;
        if (!$value$plusargs("next=%d", next)) next = -1;
        run_deadline_exact(bank, free_at, abort_at_expiry != 0, next);
      end
      "overrun": run_overrun();
      "late_beats": run_late_beats();
      "spill": begin
        int plan;
        if (!$value$plusargs("plan=%d", plan)) plan = 0;
        run_spill(plan);
      end
      "random": run_random();
      "reset": run_reset();
      "reset_expansion": begin
        int offset;
        if (!$value$plusargs("reset_at=%d", offset)) offset = 2;
        run_reset_expansion(offset);
      end
      "exp_edge": run_exp_edge();
      default: fail({"unknown mode ", mode});
    endcase

    final_checks();
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
