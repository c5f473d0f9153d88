// Unit testbench of the SC pre-screen against the reference model's P, M and
// verdicts. It stands in for rate recovery's buffers and M and for the code
// constructor's tables, two of each, and refills the buffer the screen does
// not read while a job runs.
module tb_screen;
  import cmr_tb_pkg::*;
  import cmr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned JOB_CYCLES_MAX = 2000;
  localparam int unsigned ABORT_CYCLES_MAX = 4;
  localparam int unsigned NUM_A = 2;

  logic clk;
  logic rst_n;

  // Screen ports
  logic start;
  job_t job;
  job_t job_want;
  job_t job_junk = '0;
  logic job_noise = 1'b0;
  logic ready;
  slot_cfg_t [1:0] ctx_cfg;
  logic [1:0] ctx_aborted;
  logic llr_buf;
  logic [SCR_RD_WORDS-1:0][LLR_ADDR_W-1:0] llr_addr;
  llr_t [SCR_RD_WORDS-1:0][LLR_WORD-1:0] llr_data;
  scr_conf_t [1:0] conf;
  node_t [1:0][NODE_MAX-1:0] nodes;
  logic [1:0][NODE_IDX_W-1:0] node_count;
  logic verdict_valid;
  verdict_t verdict;

  // Channel LLR buffer stand-in
  llr_t chan[2][NMAX];

  cmr_screen u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_job          (job),
      .o_ready        (ready),
      .i_ctx_cfg      (ctx_cfg),
      .i_ctx_aborted  (ctx_aborted),
      .o_llr_buf      (llr_buf),
      .o_llr_addr     (llr_addr),
      .i_llr_data     (llr_data),
      .i_conf         (conf),
      .i_nodes        (nodes),
      .i_node_count   (node_count),
      .o_verdict_valid(verdict_valid),
      .o_verdict      (verdict)
  );

  always_comb begin
    for (int w = 0; w < SCR_RD_WORDS; w++)
    for (int lane = 0; lane < LLR_WORD; lane++)
    llr_data[w][lane] = chan[llr_buf][LLR_WORD*llr_addr[w]+lane];
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Job port: the token in the start cycle, else held or random garbage
  always @(posedge clk) begin
    if (job_noise)
      for (int w = 0; w < ($bits(job_t) + 31) / 32; w++) job_junk[32*w+:32] <= $urandom();
  end
  assign job = (job_noise && !start) ? job_junk : job_want;

  // Watchdog and cycle count
  longint unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) fail("watchdog expired");
  end

  // Control outputs known from the first cycle after a reset
  logic reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    else if (reset_seen && $isunknown({ready, verdict_valid}))
      fail($sformatf("ready, verdict_valid %b %b after reset", ready, verdict_valid));
  end

  // Verdicts seen, to find one without a job
  int verdicts;
  always @(posedge clk) begin
    if (rst_n && verdict_valid) verdicts <= verdicts + 1;
  end

  // Main-thread steps land just after a clock edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // One case of the case file
  typedef struct {
    int n_log;
    int a;
    int al;
    int ctx;
    int thr;
    int m;
    int p;
    int reject;
    int abort_at;
    int budget;
    string kind;
  } case_t;

  string build;
  string test_name;
  int seed;
  int fd;
  int reset_at;
  int reset_cycles;
  logic reset_on_edge;
  int gap_max;
  logic other_abort_noise;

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

  // Loads a case into one buffer and table set, as a refill does
  task automatic read_case(input int buffer, output case_t c);
    int count;
    expect_word("case");
    c.n_log = read_int();
    c.a = read_int();
    c.al = read_int();
    c.ctx = read_int();
    c.thr = read_int();
    c.m = read_int();
    c.p = read_int();
    c.reject = read_int();
    c.abort_at = read_int();
    c.budget = read_int();
    if ($fscanf(fd, "%s", c.kind) != 1) fail("case file: job kind expected");
    expect_word("llr");
    for (int i = 0; i < NMAX; i++) chan[buffer][i] = llr_t'($urandom());
    for (int i = 0; i < (1 << c.n_log); i++) chan[buffer][i] = llr_t'(read_int());
    expect_word("nodes");
    count = read_int();
    if (count > NODE_MAX)
      fail($sformatf("case with %0d nodes, the list holds %0d", count, NODE_MAX));
    node_count[buffer] = NODE_IDX_W'(count);
    for (int i = 0; i < NODE_MAX; i++) nodes[buffer][i] = node_t'({$urandom(), $urandom()});
    for (int i = 0; i < count; i++) begin
      nodes[buffer][i].kind = node_type_e'(read_int());
      nodes[buffer][i].size_log = 4'(read_int());
      nodes[buffer][i].start = NLOG_MAX'(read_int());
      nodes[buffer][i].k0 = k_len_t'(read_int());
    end
    conf[buffer] = scr_conf_t'(c.m);
  endtask

  // Start in this cycle; the threshold of the job's level goes in first
  task automatic start_job(input int index, input int buffer, input case_t c);
    job_want = '0;
    job_want.ctx = 1'(c.ctx);
    job_want.job = job_idx_t'(index);
    job_want.al = al_code_t'(c.al);
    job_want.a = pay_len_t'(c.a);
    job_want.k = k_len_t'(c.a + CRC_W);
    job_want.e = e_len_t'(SB_PER_CCE << c.al);
    job_want.n_log = n_log_t'(c.n_log);
    job_want.list_code = LIST_8;
    job_want.buf_sel = 1'(buffer);
    job_want.screen = 1'b1;
    ctx_cfg[c.ctx].glob.screen_en = 1'b1;
    ctx_cfg[c.ctx].glob.screen_thr[c.al] = scr_thr_t'(c.thr);
    if (ready !== 1'b1) fail("screen not ready at a start");
    start = 1'b1;
    step();
    start = 1'b0;
  endtask

  // Waits for the job's verdict and checks it; the other context's abort may
  // toggle meanwhile. An abort of the job's own context comes at abort_at.
  int worst[string];
  int jobs_done;
  task automatic finish_job(input int index, input case_t c, input longint unsigned started,
                            output longint unsigned taken);
    verdict_t got;
    int waited;
    longint unsigned abort_cycle;
    logic aborted;
    waited = 0;
    aborted = 1'b0;
    abort_cycle = 0;
    while (verdict_valid !== 1'b1) begin
      if (c.abort_at > 0 && waited == c.abort_at) begin
        ctx_aborted[c.ctx] = 1'b1;
        aborted = 1'b1;
        abort_cycle = cycle;
      end
      if (other_abort_noise) ctx_aborted[1-c.ctx] = 1'($urandom_range(0, 1));
      step();
      waited++;
      if (waited > JOB_CYCLES_MAX) fail($sformatf("case %0d: no verdict", index));
    end
    got = verdict;
    jobs_done++;
    ctx_aborted = '0;
    taken = cycle - started;
    if (got.ctx !== 1'(c.ctx) || got.job !== job_idx_t'(index))
      fail($sformatf("case %0d: verdict of ctx %0d job %0d", index, got.ctx, got.job));
    if (aborted) begin
      if (cycle - abort_cycle > ABORT_CYCLES_MAX)
        fail($sformatf("case %0d: abort took %0d cycles", index, cycle - abort_cycle));
      if (got.reject !== 1'b0 || got.p !== '0 || got.m !== '0)
        fail(
            $sformatf(
            "case %0d: aborted job's verdict reject %b P %0d M %0d", index, got.reject, got.p, got.m
            ));
      $display("ABORT test=%s case=%0d abort_at=%0d verdict_after=%0d", test_name, index,
               c.abort_at, cycle - abort_cycle);
      return;
    end
    if (got.p !== scr_metric_t'(c.p) || got.m !== scr_conf_t'(c.m) || got.reject !== 1'(c.reject))
      fail($sformatf(
           "case %0d (%s A=%0d AL=%0d T=%0d): P %0d M %0d reject %b, model P %0d M %0d reject %0d",
           index,
           c.kind,
           c.a,
           1 << c.al,
           c.thr,
           got.p,
           got.m,
           got.reject,
           c.p,
           c.m,
           c.reject
           ));
    $display(
        "VERDICT test=%s case=%0d %s N=%0d A=%0d AL=%0d T=%0d P=%0d M=%0d reject=%0d cycles=%0d",
        test_name, index, c.kind, 1 << c.n_log, c.a, 1 << c.al, c.thr, c.p, c.m, c.reject, taken);
    if (c.budget > 0) begin
      string key;
      key = $sformatf("A=%0d AL=%0d", c.a, 1 << c.al);
      if (!worst.exists(key) || worst[key] < int'(taken)) worst[key] = int'(taken);
      if (taken > longint'(c.budget))
        fail($sformatf("case %0d: %0d cycles, budget %0d", index, taken, c.budget));
    end
  endtask

  initial begin
    case_t c[2];
    int cases;
    int buffer;
    string path;
    longint unsigned started;
    longint unsigned taken;

    start = 1'b0;
    job_want = '0;
    ctx_cfg = '0;
    ctx_aborted = '0;
    conf = '0;
    nodes = '0;
    node_count = '0;
    rst_n = 1'b0;

    if (!$value$plusargs("build=%s", build)) build = "build/screen/cases";
    if (!$value$plusargs("test=%s", test_name)) fail("no +test given");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    if (!$value$plusargs("gap=%d", gap_max)) gap_max = 4;
    job_noise = $test$plusargs("job_noise");
    other_abort_noise = $test$plusargs("other_abort");
    reset_on_edge = $test$plusargs("reset_on_edge");

    path = $sformatf("%s/screen_%s.txt", build, test_name);
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    expect_word("cases");
    cases = read_int();

    repeat (4) step();
    rst_n = 1'b1;
    repeat (2) step();

    // The next job's buffer is filled while the current job runs
    read_case(0, c[0]);
    for (int index = 0; index < cases; index++) begin
      buffer = index % 2;

      // Reset in mid-job, then the same job from the first cycle after it
      if (reset_at > 0) begin
        start_job(index, buffer, c[buffer]);
        repeat (reset_at) step();
        if (ready !== 1'b0) fail("screen idle when the reset came");
        rst_n = 1'b0;
        // A synchronous driver releases the reset at the clock edge itself
        if (reset_on_edge) begin
          repeat (reset_cycles) @(posedge clk);
          rst_n <= 1'b1;
          #1;
        end else begin
          repeat (reset_cycles) step();
          rst_n = 1'b1;
        end
        verdicts  = 0;
        jobs_done = 0;
        if (ready !== 1'b1 || verdict_valid !== 1'b0)
          fail("screen busy in the first cycle after reset");
      end

      started = cycle;
      start_job(index, buffer, c[buffer]);
      if (index + 1 < cases) read_case(1 - buffer, c[1-buffer]);
      finish_job(index, c[buffer], started, taken);

      // Back to back: the next start in the verdict's own cycle
      if (gap_max > 0) repeat ($urandom_range(0, gap_max)) step();
    end
    $fclose(fd);
    foreach (worst[key]) $display("WORST test=%s %s cycles=%0d", test_name, key, worst[key]);
    repeat (5) step();
    if (verdicts != jobs_done) fail($sformatf("%0d verdicts for %0d jobs", verdicts, jobs_done));
    $display("TEST PASSED: %s, %0d cases", test_name, cases);
    $finish;
  end

endmodule
