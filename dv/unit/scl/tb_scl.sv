// Unit testbench of the SCL core against the reference model's reports. The
// phone build and the base-station build run side by side on every job that is
// not a UCI job and must answer alike in every cycle. UCI jobs run in the
// base-station build alone.
module tb_scl;
  import cmr_tb_pkg::*;
  import cmr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned JOB_CYCLES_MAX = 5000;

  logic clk;
  logic rst_n;

  // Core ports
  logic start;
  job_t job;
  job_t job_want;
  job_t job_junk = '0;
  logic job_noise = 1'b0;
  logic ready;
  slot_cfg_t [1:0] ctx_cfg;
  logic [1:0] ctx_aborted;
  logic cancel;
  logic llr_buf;
  logic [LLR_ADDR_W-1:0] llr_addr0;
  logic [LLR_ADDR_W-1:0] llr_addr1;
  llr_t [LLR_WORD-1:0] llr_data0;
  llr_t [LLR_WORD-1:0] llr_data1;
  logic llr_release;
  node_t [1:0][NODE_MAX-1:0] nodes;
  logic [1:0][NODE_IDX_W-1:0] node_count;
  logic [1:0][K_MAX-1:0][CRC_W-1:0] crc_col;
  logic [1:0][K_MAX-1:0][7:0] pi;
  logic [1:0][CRC_W-1:0] crc_init;
  logic [1:0][NMAX-1:0] flip;
  pc_table_t [1:0] pc;
  logic res_valid;
  logic res_ready;
  core_res_t res;

  // Each build's own outputs; the names above show the build under check
  logic use_uci = 1'b0;
  logic start_phone;
  logic ready_phone;
  logic ready_base;
  logic llr_buf_phone;
  logic llr_buf_base;
  logic [LLR_ADDR_W-1:0] llr_addr0_phone;
  logic [LLR_ADDR_W-1:0] llr_addr1_phone;
  logic [LLR_ADDR_W-1:0] llr_addr0_base;
  logic [LLR_ADDR_W-1:0] llr_addr1_base;
  llr_t [LLR_WORD-1:0] llr_data0_base;
  llr_t [LLR_WORD-1:0] llr_data1_base;
  logic llr_release_phone;
  logic llr_release_base;
  logic res_valid_phone;
  logic res_valid_base;
  core_res_t res_phone;
  core_res_t res_base;

  // Channel LLR buffer stand-in
  llr_t chan[2][NMAX];

  assign start_phone = start && !use_uci;

  cmr_scl_core u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start_phone),
      .i_job        (job),
      .o_ready      (ready_phone),
      .i_ctx_cfg    (ctx_cfg),
      .i_ctx_aborted(ctx_aborted),
      .i_cancel     (cancel),
      .o_llr_buf    (llr_buf_phone),
      .o_llr_addr0  (llr_addr0_phone),
      .o_llr_addr1  (llr_addr1_phone),
      .i_llr_data0  (llr_data0),
      .i_llr_data1  (llr_data1),
      .o_llr_release(llr_release_phone),
      .i_nodes      (nodes),
      .i_node_count (node_count),
      .i_crc_col    (crc_col),
      .i_pi         (pi),
      .i_crc_init   (crc_init),
      .i_flip       (flip),
      .i_pc         ('0),
      .o_res_valid  (res_valid_phone),
      .i_res_ready  (res_ready),
      .o_res        (res_phone)
  );

  cmr_scl_core #(
      .UCI_EN(1'b1)
  ) u_dut_uci (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_job        (job),
      .o_ready      (ready_base),
      .i_ctx_cfg    (ctx_cfg),
      .i_ctx_aborted(ctx_aborted),
      .i_cancel     (cancel),
      .o_llr_buf    (llr_buf_base),
      .o_llr_addr0  (llr_addr0_base),
      .o_llr_addr1  (llr_addr1_base),
      .i_llr_data0  (llr_data0_base),
      .i_llr_data1  (llr_data1_base),
      .o_llr_release(llr_release_base),
      .i_nodes      (nodes),
      .i_node_count (node_count),
      .i_crc_col    (crc_col),
      .i_pi         (pi),
      .i_crc_init   (crc_init),
      .i_flip       (flip),
      .i_pc         (pc),
      .o_res_valid  (res_valid_base),
      .i_res_ready  (res_ready),
      .o_res        (res_base)
  );

  assign ready = use_uci ? ready_base : ready_phone;
  assign llr_buf = use_uci ? llr_buf_base : llr_buf_phone;
  assign llr_addr0 = use_uci ? llr_addr0_base : llr_addr0_phone;
  assign llr_addr1 = use_uci ? llr_addr1_base : llr_addr1_phone;
  assign llr_release = use_uci ? llr_release_base : llr_release_phone;
  assign res_valid = use_uci ? res_valid_base : res_valid_phone;
  assign res = use_uci ? res_base : res_phone;

  always_comb begin
    for (int lane = 0; lane < LLR_WORD; lane++) begin
      llr_data0[lane] = chan[llr_buf_phone][LLR_WORD*llr_addr0_phone+lane];
      llr_data1[lane] = chan[llr_buf_phone][LLR_WORD*llr_addr1_phone+lane];
      llr_data0_base[lane] = chan[llr_buf_base][LLR_WORD*llr_addr0_base+lane];
      llr_data1_base[lane] = chan[llr_buf_base][LLR_WORD*llr_addr1_base+lane];
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Job port: the token in the start cycle, else held or random garbage
  always @(posedge clk) begin
    if (job_noise)
      for (int w = 0; w < ($bits(job_t) + 31) / 32; w++) job_junk[32*w+:32] <= $urandom();
  end
  assign job = (job_noise && !start) ? job_junk : job_want;

  // Watchdog
  longint unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) fail("watchdog expired");
  end

  // Control outputs known from the first cycle after a reset
  logic reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    else if (reset_seen && $isunknown({ready, res_valid, llr_release}))
      fail($sformatf(
           "ready, res_valid, llr_release %b %b %b after reset", ready, res_valid, llr_release));
  end

  // Without a UCI job the base-station build answers as the phone build in every
  // cycle. The buffer select is compared while busy, because an idle core keeps
  // that of its last job. The read addresses are not compared, because they
  // follow the walk registers between beats.
  always @(posedge clk) begin
    if (rst_n && reset_seen && !use_uci) begin
      if ({ready_base, res_valid_base, llr_release_base} !==
          {ready_phone, res_valid_phone, llr_release_phone})
        fail($sformatf(
             "builds differ: ready %b %b, res_valid %b %b, release %b %b",
             ready_phone,
             ready_base,
             res_valid_phone,
             res_valid_base,
             llr_release_phone,
             llr_release_base
             ));
      if (!ready_phone && (llr_buf_base !== llr_buf_phone))
        fail("builds differ in the channel buffer read");
      if (res_valid_phone && (res_base !== res_phone))
        fail($sformatf(
             "builds differ in the result: cycles %0d %0d", res_phone.cycles, res_base.cycles));
    end
  end

  int releases;
  bit cancel_runs;
  string build;
  string test_name;
  int seed;
  int fd;

  always @(posedge clk) begin
    if (rst_n && llr_release) releases <= releases + 1;
  end

  // Expected report of one case
  typedef struct {
    int n_log;
    int a;
    int k;
    int list_code;
    int et_en;
    int rnti_mask;
    int abort_after;
    int budget;
    int pbch;
    int tabs;
    int uci;
    int e;
    int crc_kind;
    int n_pc;
    int n_pc_wm;
    int metric_base;
    int aborted;
    int cancelled;
    int early_term;
    int offset;
    int occupied;
    int ref_cycles;
    int pair;
    int delta;
    int alive[LMAX];
    int mask[LMAX];
    int metric[LMAX];
    logic [K_MAX-1:0] info[LMAX];
  } case_t;

  task automatic expect_word(input string want);
    string word;
    int code;
    code = $fscanf(fd, "%s", word);
    if (code != 1 || word != want)
      fail($sformatf("case file: expected '%s', read '%s'", want, word));
  endtask

  function automatic int read_int();
    int value;
    int code;
    code = $fscanf(fd, "%d", value);
    if (code != 1) begin
      $display("TEST FAILED: case file: number expected");
      $fatal(1, "case file");
    end
    return value;
  endfunction

  task automatic read_case(input int buffer, output case_t c);
    int count;
    int code;
    expect_word("case");
    c.n_log = read_int();
    c.a = read_int();
    c.k = read_int();
    c.list_code = read_int();
    c.et_en = read_int();
    c.rnti_mask = read_int();
    c.abort_after = read_int();
    c.budget = read_int();
    c.pbch = read_int();
    c.tabs = read_int();
    expect_word("rnti");
    for (int h = 0; h < NUM_RNTI; h++) ctx_cfg[buffer].rnti[h] = rnti_t'(read_int());
    expect_word("llr");
    for (int i = 0; i < NMAX; i++) chan[buffer][i] = '0;
    for (int i = 0; i < (1 << c.n_log); i++) chan[buffer][i] = llr_t'(read_int());
    // Flip pattern as 32-bit words, lowest first, because Verilator read one
    // 512-bit hex number as zero
    expect_word("flip");
    for (int w = 0; w < NMAX / 32; w++) begin
      logic [31:0] word;
      code = $fscanf(fd, "%h", word);
      if (code != 1) fail("case file: flip word expected");
      flip[buffer][32*w+:32] = word;
    end
    expect_word("nodes");
    count = read_int();
    if (count > NODE_MAX)
      fail($sformatf("case with %0d nodes, the list holds %0d", count, NODE_MAX));
    node_count[buffer] = NODE_IDX_W'(count);
    for (int i = 0; i < NODE_MAX; i++) nodes[buffer][i] = '0;
    for (int i = 0; i < count; i++) begin
      nodes[buffer][i].kind = node_type_e'(read_int());
      nodes[buffer][i].size_log = 4'(read_int());
      nodes[buffer][i].start = NLOG_MAX'(read_int());
      nodes[buffer][i].k0 = k_len_t'(read_int());
    end
    expect_word("crc_init");
    crc_init[buffer] = CRC_W'(read_int());
    for (int i = 0; i < K_MAX; i++) begin
      pi[buffer][i] = '0;
      crc_col[buffer][i] = '0;
    end
    if (c.tabs > K_MAX) fail($sformatf("case with %0d table entries", c.tabs));
    for (int i = 0; i < c.tabs; i++) begin
      expect_word("tab");
      pi[buffer][i] = 8'(read_int());
      crc_col[buffer][i] = CRC_W'(read_int());
    end

    // A UCI job: E, CRC kind, n_PC, n_PC^wm, PC leaf masks and the metric base
    pc[buffer] = '0;
    c.uci = 0;
    c.e = 0;
    c.crc_kind = 0;
    c.n_pc = 0;
    c.n_pc_wm = 0;
    c.metric_base = 0;
    begin
      string word;
      if ($fscanf(fd, "%s", word) != 1) fail("case file: 'uci' or 'exp' expected");
      if (word == "uci") begin
        int leaves;
        c.uci = 1;
        c.e = read_int();
        c.crc_kind = read_int();
        c.n_pc = read_int();
        c.n_pc_wm = read_int();
        leaves = read_int();
        if (leaves > PC_MAX) fail($sformatf("case with %0d PC leaves", leaves));
        pc[buffer].count = 2'(leaves);
        for (int p = 0; p < PC_MAX; p++) begin
          logic [K_MAX-1:0] mask;
          code = $fscanf(fd, "%h", mask);
          if (code != 1) fail("case file: PC mask expected");
          pc[buffer].mask[p] = mask;
        end
        c.metric_base = read_int();
        expect_word("exp");
      end else if (word != "exp") begin
        fail($sformatf("case file: expected 'uci' or 'exp', read '%s'", word));
      end
    end
    c.aborted = read_int();
    c.cancelled = 0;
    c.early_term = read_int();
    c.offset = read_int();
    c.occupied = read_int();
    if (c.occupied >= (1 << LMAX)) fail($sformatf("case occupies slots past %0d", LMAX - 1));
    for (int s = 0; s < LMAX; s++) begin
      c.alive[s]  = 0;
      c.mask[s]   = 0;
      c.metric[s] = 0;
      c.info[s]   = '0;
    end

    // Slots past the core's own must be empty
    expect_word("slots");
    count = read_int();
    for (int s = 0; s < count; s++) begin
      int alive;
      int mask;
      int metric;
      logic [K_MAX-1:0] info;
      expect_word("slot");
      alive  = read_int();
      mask   = read_int();
      metric = read_int();
      code   = $fscanf(fd, "%h", info);
      if (code != 1) fail("case file: info expected");
      if (s < LMAX) begin
        c.alive[s]  = alive;
        c.mask[s]   = mask;
        c.metric[s] = metric;
        c.info[s]   = info;
      end else if (alive != 0 || mask != 0 || metric != 0 || info != '0) begin
        fail($sformatf("case reports slot %0d, the core has %0d", s, LMAX));
      end
    end

    // Release 1.1's count of the same job, and the cycle rule against an earlier case
    expect_word("cycles");
    c.ref_cycles = read_int();
    c.pair = read_int();
    c.delta = read_int();
  endtask

  task automatic check(input int index, input case_t c, input core_res_t r);
    string where;
    where = $sformatf("%s case %0d", test_name, index);
    if (r.aborted !== 1'(c.aborted))
      fail($sformatf("%s: aborted %0b, expected %0d", where, r.aborted, c.aborted));
    if (r.cancelled !== 1'(c.cancelled))
      fail($sformatf("%s: cancelled %0b, expected %0d", where, r.cancelled, c.cancelled));
    if (r.early_term !== 1'(c.early_term))
      fail($sformatf("%s: early_term %0b, expected %0d", where, r.early_term, c.early_term));
    if (r.offset !== OFFSET_W'(c.offset))
      fail($sformatf("%s: offset %0d, expected %0d", where, r.offset, c.offset));
    if (r.occupied !== LMAX'(c.occupied))
      fail($sformatf("%s: occupied %b, expected %b", where, r.occupied, LMAX'(c.occupied)));
    if (r.metric_base !== METRIC_ABS_W'(c.metric_base))
      fail($sformatf("%s: metric_base %0d, expected %0d", where, r.metric_base, c.metric_base));
    for (int s = 0; s < LMAX; s++) begin
      if (r.alive[s] !== 1'(c.alive[s]))
        fail($sformatf("%s: slot %0d alive %0b, expected %0d", where, s, r.alive[s], c.alive[s]));
      if (r.rnti_mask[s] !== rnti_mask_t'(c.mask[s]))
        fail($sformatf("%s: slot %0d mask %h, expected %h", where, s, r.rnti_mask[s], c.mask[s]));
      if (r.metric[s] !== PM_W'(c.metric[s]))
        fail($sformatf("%s: slot %0d metric %0d, expected %0d", where, s, r.metric[s], c.metric[s]
             ));
      if (r.info[s] !== c.info[s])
        fail($sformatf("%s: slot %0d info %h, expected %h", where, s, r.info[s], c.info[s]));
    end
  endtask

  // Report of an aborted job
  function automatic case_t aborted_report(input case_t c);
    case_t a;
    a = c;
    a.aborted = 1;
    a.early_term = 0;
    a.offset = 0;
    a.occupied = 0;
    a.metric_base = 0;
    for (int s = 0; s < LMAX; s++) begin
      a.alive[s]  = 0;
      a.mask[s]   = 0;
      a.metric[s] = 0;
      a.info[s]   = '0;
    end
    return a;
  endfunction

  // Report of a cancelled job, aborted as well when the abort came too
  function automatic case_t cancelled_report(input case_t c, input int aborted);
    case_t a;
    a = aborted_report(c);
    a.aborted = aborted;
    a.cancelled = 1;
    return a;
  endfunction

  // Cancel driver. The pulse comes in the first cycle that meets the point's
  // condition: a cycle counted from the start, the sorter's second stage in
  // the n-th sort, the second stage of the job's last sort, the cycle before
  // the result (counted from the start like the first, from the job's own
  // count), the first cycle of the result, or a cycle in which the core is idle.
  typedef enum int {
    CANCEL_AT,
    CANCEL_SORT,
    CANCEL_LAST_STAGE,
    CANCEL_FINISH,
    CANCEL_RESULT,
    CANCEL_IDLE
  } cancel_point_e;

  localparam int unsigned CANCEL_CYCLES = 12;

  longint unsigned start_cycle;
  cancel_point_e cancel_point;
  int cancel_at;
  int cancel_sort;
  int sorts_seen;
  logic cancel_armed;
  logic cancel_cond;
  logic sort_stage2;
  logic last_stage;
  logic cancel_fired;
  logic cancel_late;
  longint unsigned cancel_cycle;
  longint unsigned valid_cycle;
  int cancel_latency_max = 0;

  assign sort_stage2 = use_uci ? u_dut_uci.u_sorter.s1_valid_r : u_dut.u_sorter.s1_valid_r;
  assign last_stage = sort_stage2 && (use_uci ? (u_dut_uci.u_node.last_round_r &&
      (u_dut_uci.u_ctrl.nodes_left_r == '0) && u_dut_uci.node_busy) :
      (u_dut.u_node.last_round_r && (u_dut.u_ctrl.nodes_left_r == '0) && u_dut.node_busy));

  always_comb begin
    case (cancel_point)
      CANCEL_AT, CANCEL_FINISH: cancel_cond = (cycle == start_cycle + longint'(cancel_at));
      CANCEL_SORT: cancel_cond = sort_stage2 && (sorts_seen == cancel_sort);
      CANCEL_LAST_STAGE: cancel_cond = last_stage;
      CANCEL_RESULT: cancel_cond = res_valid;
      default: cancel_cond = ready;
    endcase
  end

  assign cancel = cancel_armed && cancel_cond;

  always @(posedge clk) begin
    if (!rst_n) begin
      sorts_seen <= 0;
    end else begin
      if (start) sorts_seen <= 0;
      else if (sort_stage2) sorts_seen <= sorts_seen + 1;
      if (cancel) begin
        cancel_armed <= 1'b0;
        cancel_fired <= 1'b1;
        cancel_late  <= res_valid || ready;
        cancel_cycle <= cycle;
      end
      if (res_valid && (valid_cycle == 0)) valid_cycle <= cycle;
    end
  end

  // Abort driver
  int   abort_at;
  logic abort_ctx;
  logic abort_armed;
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_aborted <= '0;
    end else if (abort_armed && (cycle >= start_cycle + longint'(abort_at))) begin
      ctx_aborted[abort_ctx] <= 1'b1;
    end else if (!abort_armed) begin
      ctx_aborted <= '0;
    end
  end

  // Result backpressure
  int ready_percent;
  int reset_at;
  int tail_lo;
  int tail_hi;
  always @(posedge clk) begin
    res_ready <= ($urandom_range(99) < ready_percent);
  end

  // One job from the start pulse to its result, aborted abort_after cycles
  // after the start when that is not negative
  task automatic run_job(input int index, input int buffer, input int abort_after,
                         output core_res_t r);
    int waited;
    int released_before;
    released_before = releases;
    valid_cycle = 0;
    start <= 1'b1;
    abort_ctx = 1'(buffer);
    abort_at = abort_after;
    start_cycle = cycle;
    abort_armed = abort_after >= 0;
    @(posedge clk);
    start <= 1'b0;

    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > JOB_CYCLES_MAX) fail($sformatf("%s case %0d: no result", test_name, index));
    end while (!(res_valid && res_ready));
    r = res;
    abort_armed = 1'b0;
    if (r.job !== job_want) fail($sformatf("%s case %0d: job token not echoed", test_name, index));
    @(posedge clk);
    if (releases != released_before + 1)
      fail($sformatf(
           "%s case %0d: %0d buffer releases", test_name, index, releases - released_before));
  endtask


  // One run of the job with a cancel at the given point, and with an abort in
  // the cancel's cycle when abort_too is set (cycle points only). A cancel that came while the
  // core was idle or its result valid leaves the report whole.
  task automatic cancel_run(input int index, input int buffer, input case_t c,
                            input cancel_point_e point, input int at, input bit abort_too,
                            input bit must_fire);
    core_res_t r;
    case_t want;
    int waited;
    string where;
    waited = 0;
    while (!ready) begin
      @(posedge clk);
      waited++;
      if (waited > 100) fail("core not ready");
    end
    cancel_point = point;
    cancel_at = at;
    cancel_sort = at;
    cancel_fired = 1'b0;
    cancel_late = 1'b0;
    cancel_armed = 1'b1;
    if (point == CANCEL_IDLE) begin
      // A pulse while idle, then the job whole
      @(posedge clk);
      if (!cancel_fired) fail("idle cancel not driven");
      cancel_point = CANCEL_AT;
      cancel_at = -1;
    end
    // The abort flag rises one cycle after the cycle its driver counts to, so
    // that it comes in the cancel's own cycle
    run_job(index, buffer, abort_too ? at - 1 : -1, r);
    where = $sformatf("%s case %0d cancel point %s at %0d", test_name, index, point.name(), at);
    if (cancel_armed) begin
      cancel_armed = 1'b0;
      if (must_fire) fail($sformatf("%s: the point was never reached", where));
      want = c;
    end else if (cancel_late) begin
      want = c;
    end else begin
      want = cancelled_report(c, int'(abort_too));
      if (valid_cycle - cancel_cycle > longint'(cancel_latency_max))
        cancel_latency_max = int'(valid_cycle - cancel_cycle);
      if (valid_cycle - cancel_cycle > longint'(CANCEL_CYCLES))
        fail($sformatf(
             "%s: result %0d cycles after the cancel, the bound is %0d",
             where,
             valid_cycle - cancel_cycle,
             CANCEL_CYCLES
             ));
    end
    if ((point == CANCEL_FINISH) && (!cancel_fired || cancel_late ||
        (valid_cycle != cancel_cycle + 1)))
      fail($sformatf("%s: the cancel did not come in the cycle before the result", where));
    check(index, want, r);
    $display(
        "CANCEL test=%s case=%0d point=%s at=%0d abort=%0b fired=%0b late=%0b cancelled=%0b latency=%0d",
        test_name, index, point.name(), at, abort_too, cancel_fired, cancel_late, r.cancelled,
        (cancel_fired && !cancel_late) ? int'(valid_cycle - cancel_cycle) : -1);
  endtask

  // The cancel points of one job: early, in the first, middle and last of its
  // sorts (counted in the sorter's second stage), in the last sorting stage,
  // in the cycle before the result and in its first cycle, while idle, with an
  // abort in the same cycle, and at each cycle of a window around the end
  task automatic run_cancels(input int index, input int buffer, input case_t c, input int cycles,
                             input int sorts);
    bit stops_early;
    stops_early = (c.et_en != 0) || (c.early_term != 0);
    for (int at = 0; at <= 5; at++) cancel_run(index, buffer, c, CANCEL_AT, at, 1'b0, 1'b1);
    cancel_run(index, buffer, c, CANCEL_SORT, 0, 1'b0, 1'b1);
    cancel_run(index, buffer, c, CANCEL_SORT, sorts / 2, 1'b0, 1'b1);
    cancel_run(index, buffer, c, CANCEL_SORT, sorts - 1, 1'b0, 1'b1);
    cancel_run(index, buffer, c, CANCEL_LAST_STAGE, 0, 1'b0, !stops_early);
    cancel_run(index, buffer, c, CANCEL_FINISH, cycles, 1'b0, 1'b1);
    cancel_run(index, buffer, c, CANCEL_RESULT, 0, 1'b0, 1'b1);
    cancel_run(index, buffer, c, CANCEL_IDLE, 0, 1'b0, 1'b1);
    cancel_run(index, buffer, c, CANCEL_AT, 5, 1'b1, 1'b1);
    for (int back = 24; back >= -2; back--) begin
      cancel_run(index, buffer, c, CANCEL_AT, cycles - back, 1'b0, 1'b0);
    end
    for (int back = 3; back >= 0; back--) begin
      cancel_run(index, buffer, c, CANCEL_AT, cycles - back, 1'b1, 1'b0);
    end
    $display("CANCEL_BOUND test=%s case=%0d latency_max=%0d bound=%0d", test_name, index,
             cancel_latency_max, CANCEL_CYCLES);
  endtask

  initial begin
    int cases;
    int case_cycles[];
    case_t c;
    core_res_t r;
    int waited;
    string path;
    int over_budget;

    releases = 0;
    over_budget = 0;
    cycle = 0;
    abort_armed = 1'b0;
    abort_at = 0;
    abort_ctx = 1'b0;
    ready_percent = 70;
    start = 1'b0;
    cancel_armed = 1'b0;
    cancel_point = CANCEL_AT;
    cancel_at = -1;
    cancel_sort = 0;
    cancel_fired = 1'b0;
    cancel_late = 1'b0;
    valid_cycle = 0;
    job_want = '0;
    ctx_cfg = '0;
    nodes = '0;
    node_count = '0;
    crc_col = '0;
    pi = '0;
    crc_init = '0;
    flip = '0;
    pc = '0;
    rst_n = 1'b0;

    if (!$value$plusargs("build=%s", build)) build = "build/scl/cases";
    if (!$value$plusargs("test=%s", test_name)) fail("no +test given");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("abort_tail_lo=%d", tail_lo)) tail_lo = 0;
    if (!$value$plusargs("abort_tail_hi=%d", tail_hi)) tail_hi = 0;
    cancel_runs = $test$plusargs("cancel_points");
    job_noise = $test$plusargs("job_noise");

    path = $sformatf("%s/scl_%s.txt", build, test_name);
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    // A test whose cases could not be made fails with the generator's reason
    begin
      string word;
      string reason;
      if ($fscanf(fd, "%s", word) != 1) fail("case file: empty");
      if (word == "unavailable") begin
        void'($fgets(reason, fd));
        fail($sformatf("no cases:%s", reason));
      end
      if (word != "cases") fail($sformatf("case file: expected 'cases', read '%s'", word));
    end
    cases = read_int();
    case_cycles = new[cases];

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int index = 0; index < cases; index++) begin
      int buffer;
      buffer = index % 2;
      read_case(buffer, c);

      // Job token
      job_want = '0;
      job_want.ctx = 1'(buffer);
      job_want.job = job_idx_t'(index);
      job_want.a = pay_len_t'(c.a);
      job_want.k = k_len_t'(c.k);
      job_want.n_log = n_log_t'(c.n_log);
      job_want.rnti_mask = rnti_mask_t'(c.rnti_mask);
      job_want.list_code = list_code_e'(c.list_code);
      job_want.et_en = 1'(c.et_en);
      job_want.pbch = 1'(c.pbch);
      job_want.buf_sel = 1'(buffer);
      if (c.uci != 0) begin
        job_want.uci = 1'b1;
        job_want.e = e_len_t'(c.e);
        job_want.crc_kind = crc_kind_e'(c.crc_kind);
        job_want.n_pc = 2'(c.n_pc);
        job_want.n_pc_wm = 1'(c.n_pc_wm);
        job_want.uci_a = UCI_A_W'(c.a);
      end
      use_uci = 1'(c.uci);

      waited  = 0;
      while (!ready) begin
        @(posedge clk);
        waited++;
        if (waited > 100) fail("core not ready");
      end
      // Reset in mid-job, then the same job from the first cycle after it
      if (reset_at > 0) begin
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
        repeat (reset_at) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        #1;
        if (ready !== 1'b1 || res_valid !== 1'b0 || llr_release !== 1'b0)
          fail("core busy in the first cycle after reset");
      end

      run_job(index, buffer, c.abort_after, r);
      check(index, c, r);
      $display(
          "CYCLES test=%s case=%0d N=%0d K=%0d L=%0d et=%0d pbch=%0d early=%0b aborted=%0b cycles=%0d",
          test_name, index, 1 << c.n_log, c.k, list_size(list_code_e'(c.list_code)), c.et_en,
          c.pbch, r.early_term, r.aborted, r.cycles);
      if (c.uci != 0)
        $display(
            "UCI test=%s case=%0d N=%0d A=%0d K=%0d E=%0d n_pc=%0d L=%0d et=%0d early=%0b cycles=%0d metric_base=%0d",
            test_name,
            index,
            1 << c.n_log,
            c.a,
            c.k,
            c.e,
            c.n_pc,
            list_size(
                list_code_e'(c.list_code)
            ),
            c.et_en,
            r.early_term,
            r.cycles,
            r.metric_base
        );
      case_cycles[index] = int'(r.cycles);
      if (c.budget != 0) begin
        $display("BUDGET test=%s case=%0d K=%0d L=%0d pbch=%0d cycles=%0d budget=%0d", test_name,
                 index, c.k, list_size(list_code_e'(c.list_code)), c.pbch, r.cycles, c.budget);
        // A job over its budget fails the test after the last case, so that
        // every later job is still checked and measured
        if (r.cycles > CYC_W'(c.budget)) begin
          $display("OVER_BUDGET test=%s case=%0d cycles=%0d budget=%0d", test_name, index,
                   r.cycles, c.budget);
          over_budget++;
        end
      end
      if (c.ref_cycles >= 0 && int'(r.cycles) != c.ref_cycles)
        fail($sformatf(
             "%s case %0d: %0d cycles, release 1.1 took %0d",
             test_name,
             index,
             r.cycles,
             c.ref_cycles
             ));
      if (c.pair >= 0) begin
        $display("RULE test=%s case=%0d base=%0d cycles=%0d base_cycles=%0d expected_extra=%0d",
                 test_name, index, c.pair, r.cycles, case_cycles[c.pair], c.delta);
        if (c.pair >= index || int'(r.cycles) != case_cycles[c.pair] + c.delta)
          fail($sformatf(
               "%s case %0d: %0d cycles, case %0d took %0d and the cycle rule adds %0d",
               test_name,
               index,
               r.cycles,
               c.pair,
               case_cycles[c.pair],
               c.delta
               ));
      end

      // The same job again, cancelled at each point
      if (cancel_runs) run_cancels(index, buffer, c, int'(r.cycles), sorts_seen);

      // The same job again, aborted at each cycle of a window before its end
      if (tail_hi > 0) begin
        case_t aborted_case;
        int job_cycles;
        aborted_case = aborted_report(c);
        job_cycles   = int'(r.cycles);
        for (int back = tail_hi; back >= tail_lo; back--) begin
          waited = 0;
          while (!ready) begin
            @(posedge clk);
            waited++;
            if (waited > 100) fail("core not ready");
          end
          run_job(index, buffer, job_cycles - back, r);
          check(index, aborted_case, r);
        end
        $display("ABORT_TAIL test=%s case=%0d cycles=%0d aborts %0d to %0d cycles before the end",
                 test_name, index, job_cycles, tail_lo, tail_hi);
      end
    end
    $fclose(fd);
    repeat (5) @(posedge clk);
    if (over_budget > 0)
      fail($sformatf("%s: %0d of %0d cases over budget", test_name, over_budget, cases));
    $display("TEST PASSED: %s, %0d cases", test_name, cases);
    $finish;
  end

endmodule
