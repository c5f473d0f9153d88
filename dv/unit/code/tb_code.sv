// Unit testbench of the code constructor
module tb_code;
  import cmr_tb_pkg::*;
  import cmr_pkg::*;

  localparam int unsigned MAX_CASES = 128;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned CYCLE_BUDGET = 120;

  logic                                       clk;
  logic                                       rst_n;
  logic                                       start;
  job_t                                       job;
  logic                                       ready;
  logic                                       done;
  logic      [1:0]                            ctx_aborted;
  logic      [1:0][      NMAX-1:0]            frozen;
  node_t     [1:0][  NODE_MAX-1:0]            nodes;
  logic      [1:0][NODE_IDX_W-1:0]            node_count;
  logic      [1:0][     K_MAX-1:0][CRC_W-1:0] crc_col;
  logic      [1:0][     K_MAX-1:0][      7:0] pi;
  logic      [1:0][     CRC_W-1:0]            crc_init;
  slot_cfg_t [1:0]                            ctx_cfg;
  logic      [1:0][      NMAX-1:0]            flip;
  pbch_buf_t [1:0]                            pbch_buf;
  pc_table_t [1:0]                            pc;
  logic                                       phone_start;

  // Base-station build, checked against the phone build on every other job
  logic                                       uci_start;
  logic                                       uci_ready;
  logic                                       uci_done;
  logic      [1:0][      NMAX-1:0]            uci_frozen;
  node_t     [1:0][  NODE_MAX-1:0]            uci_nodes;
  logic      [1:0][NODE_IDX_W-1:0]            uci_node_count;
  logic      [1:0][     K_MAX-1:0][CRC_W-1:0] uci_crc_col;
  logic      [1:0][     K_MAX-1:0][      7:0] uci_pi;
  logic      [1:0][     CRC_W-1:0]            uci_crc_init;
  logic      [1:0][      NMAX-1:0]            uci_flip;
  pbch_buf_t [1:0]                            uci_pbch_buf;
  pc_table_t [1:0]                            uci_pc;

  assign phone_start = start && !job.uci;
  assign uci_start   = start;

  cmr_code_constructor u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (phone_start),
      .i_job        (job),
      .o_ready      (ready),
      .o_done       (done),
      .i_ctx_aborted(ctx_aborted),
      .i_ctx_cfg    (ctx_cfg),
      .o_frozen     (frozen),
      .o_nodes      (nodes),
      .o_node_count (node_count),
      .o_crc_col    (crc_col),
      .o_pi         (pi),
      .o_crc_init   (crc_init),
      .o_flip       (flip),
      .o_pbch       (pbch_buf),
      .o_pc         (pc)
  );

  cmr_code_constructor #(
      .UCI_EN(1'b1)
  ) u_dut_uci (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (uci_start),
      .i_job        (job),
      .o_ready      (uci_ready),
      .o_done       (uci_done),
      .i_ctx_aborted(ctx_aborted),
      .i_ctx_cfg    (ctx_cfg),
      .o_frozen     (uci_frozen),
      .o_nodes      (uci_nodes),
      .o_node_count (uci_node_count),
      .o_crc_col    (uci_crc_col),
      .o_pi         (uci_pi),
      .o_crc_init   (uci_crc_init),
      .o_flip       (uci_flip),
      .o_pbch       (uci_pbch_buf),
      .o_pc         (uci_pc)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Expected tables
  typedef struct {
    int unsigned a;
    int unsigned k;
    int unsigned e;
    int unsigned n_log;
    int unsigned node_count;
    logic pbch;
    int unsigned n_id;
    int unsigned lmax;
    logic [PBCH_A-1:0] known_mask;
    logic [PBCH_A-1:0] known_val;
    int unsigned entries;
    logic [NMAX-1:0] frozen;
    node_t nodes[NODE_MAX];
    logic [7:0] pi[K_MAX];
    logic [CRC_W-1:0] crc_col[K_MAX];
    logic [CRC_W-1:0] crc_init;
    logic [NMAX-1:0] flip;
    logic [PBCH_A-1:0] applied;
    logic [PBCH_A-1:0] known_pos;
    logic [PBCH_A-1:0] known_bits;
    logic [PBCH_CHIPS-1:0] chips;
    logic uci;
    int unsigned crc_len;
    int unsigned n_pc;
    logic n_pc_wm;
    int unsigned pc_count;
    logic [PC_K_MAX-1:0] pc_mask[PC_MAX];
  } case_t;

  case_t cases[MAX_CASES];
  int unsigned case_count;
  int unsigned errors;
  int unsigned seed;
  string build;
  string set_name;
  string mode;

  task automatic load_cases(input string path);
    int fd;
    int got;
    int unsigned kind;
    int unsigned size_log;
    int unsigned node_start;
    int unsigned k0;
    int unsigned value;
    logic [CRC_W-1:0] column;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    got = $fscanf(fd, "%d", case_count);
    if (got != 1 || case_count == 0 || case_count > MAX_CASES)
      fail($sformatf("bad case count in %s", path));
    for (int c = 0; c < int'(case_count); c++) begin
      got = $fscanf(
          fd,
          "%d %d %d %d %d",
          cases[c].a,
          cases[c].k,
          cases[c].e,
          cases[c].n_log,
          cases[c].node_count
      );
      if (got != 5) fail($sformatf("bad header of case %0d", c));
      got = $fscanf(
          fd,
          "%d %d %d %h %h %d",
          cases[c].pbch,
          cases[c].n_id,
          cases[c].lmax,
          cases[c].known_mask,
          cases[c].known_val,
          cases[c].entries
      );
      if (got != 6 || cases[c].entries > cases[c].k)
        fail($sformatf("bad PBCH header of case %0d", c));
      got = $fscanf(fd, "%h", cases[c].frozen);
      if (got != 1) fail($sformatf("bad frozen mask of case %0d", c));
      if (cases[c].node_count > NODE_MAX)
        fail($sformatf("case %0d has %0d nodes", c, cases[c].node_count));
      for (int i = 0; i < int'(cases[c].node_count); i++) begin
        got = $fscanf(fd, "%d %d %d %d", kind, size_log, node_start, k0);
        if (got != 4) fail($sformatf("bad node %0d of case %0d", i, c));
        cases[c].nodes[i].kind = node_type_e'(kind);
        cases[c].nodes[i].size_log = 4'(size_log);
        cases[c].nodes[i].start = NLOG_MAX'(node_start);
        cases[c].nodes[i].k0 = k_len_t'(k0);
      end
      for (int i = 0; i < int'(cases[c].entries); i++) begin
        got = $fscanf(fd, "%d %h", value, column);
        if (got != 2) fail($sformatf("bad table row %0d of case %0d", i, c));
        cases[c].pi[i] = 8'(value);
        cases[c].crc_col[i] = column;
      end
      got = $fscanf(fd, "%h", cases[c].crc_init);
      if (got != 1) fail($sformatf("bad crc_init of case %0d", c));
      got = $fscanf(fd, "%h", cases[c].flip);
      if (got != 1) fail($sformatf("bad flip pattern of case %0d", c));
      if (cases[c].pbch) begin
        got = $fscanf(
            fd,
            "%h %h %h %h",
            cases[c].applied,
            cases[c].known_pos,
            cases[c].known_bits,
            cases[c].chips
        );
        if (got != 4) fail($sformatf("bad PBCH buffer of case %0d", c));
      end
      got = $fscanf(
          fd,
          "%d %d %d %d %d %h %h %h",
          cases[c].uci,
          cases[c].crc_len,
          cases[c].n_pc,
          cases[c].n_pc_wm,
          cases[c].pc_count,
          cases[c].pc_mask[0],
          cases[c].pc_mask[1],
          cases[c].pc_mask[2]
      );
      if (got != 8) fail($sformatf("bad UCI line of case %0d", c));
    end
    $fclose(fd);
  endtask

  // Compare one buffer with a case. A UCI case is read from the base-station
  // build, any other case from both builds.
  task automatic check_buffer(input int unsigned c, input logic buf_sel, input string what);
    if (cases[c].uci) begin
      check_tables(c, buf_sel, what, uci_frozen, uci_nodes, uci_node_count, uci_pi, uci_crc_col,
                   uci_crc_init, uci_flip, uci_pbch_buf);
      if (uci_pc[buf_sel].count !== 2'(cases[c].pc_count)) begin
        errors++;
        $display("%s case %0d (A %0d E %0d): %0d PC leaves, expected %0d", what, c, cases[c].a,
                 cases[c].e, uci_pc[buf_sel].count, cases[c].pc_count);
      end
      for (int leaf = 0; leaf < PC_MAX; leaf++) begin
        if (uci_pc[buf_sel].mask[leaf] !== K_MAX'(cases[c].pc_mask[leaf])) begin
          errors++;
          $display("%s case %0d (A %0d E %0d): PC leaf %0d mask %0h, expected %0h", what, c,
                   cases[c].a, cases[c].e, leaf, uci_pc[buf_sel].mask[leaf],
                   cases[c].pc_mask[leaf]);
        end
      end
    end else begin
      check_tables(c, buf_sel, what, frozen, nodes, node_count, pi, crc_col, crc_init, flip,
                   pbch_buf);
      check_tables(c, buf_sel, {what, " base-station build"}, uci_frozen, uci_nodes, uci_node_count,
                   uci_pi, uci_crc_col, uci_crc_init, uci_flip, uci_pbch_buf);
      if (uci_pc[buf_sel].count !== '0) begin
        errors++;
        $display("%s case %0d: the base-station build gives %0d PC leaves", what, c,
                 uci_pc[buf_sel].count);
      end
    end
  endtask

  task automatic check_tables(
      input int unsigned c, input logic buf_sel, input string what,
      input logic [1:0][NMAX-1:0] frozen, input node_t [1:0][NODE_MAX-1:0] nodes,
      input logic [1:0][NODE_IDX_W-1:0] node_count, input logic [1:0][K_MAX-1:0][7:0] pi,
      input logic [1:0][K_MAX-1:0][CRC_W-1:0] crc_col, input logic [1:0][CRC_W-1:0] crc_init,
      input logic [1:0][NMAX-1:0] flip, input pbch_buf_t [1:0] pbch_buf);
    if (frozen[buf_sel] !== cases[c].frozen) begin
      errors++;
      $display("%s case %0d (A %0d E %0d): frozen mask differs", what, c, cases[c].a, cases[c].e);
    end
    if (node_count[buf_sel] !== NODE_IDX_W'(cases[c].node_count)) begin
      errors++;
      $display("%s case %0d: node count %0d, expected %0d", what, c, node_count[buf_sel],
               cases[c].node_count);
    end else begin
      for (int i = 0; i < int'(cases[c].node_count); i++) begin
        if (nodes[buf_sel][i] !== cases[c].nodes[i]) begin
          errors++;
          $display("%s case %0d: node %0d is %p, expected %p", what, c, i, nodes[buf_sel][i],
                   cases[c].nodes[i]);
        end
      end
    end
    for (int i = 0; i < int'(cases[c].entries); i++) begin
      if (pi[buf_sel][i] !== cases[c].pi[i] || crc_col[buf_sel][i] !== cases[c].crc_col[i]) begin
        errors++;
        $display("%s case %0d: index %0d pi %0d col %06h, expected %0d %06h", what, c, i,
                 pi[buf_sel][i], crc_col[buf_sel][i], cases[c].pi[i], cases[c].crc_col[i]);
      end
    end
    if (crc_init[buf_sel] !== cases[c].crc_init) begin
      errors++;
      $display("%s case %0d: crc_init %06h, expected %06h", what, c, crc_init[buf_sel],
               cases[c].crc_init);
    end
    if (flip[buf_sel] !== cases[c].flip) begin
      errors++;
      $display("%s case %0d: flip pattern differs in %0d positions", what, c,
               $countones(flip[buf_sel] ^ cases[c].flip));
    end
    if (cases[c].pbch) begin
      if (pbch_buf[buf_sel].lmax !== lmax_code_e'(cases[c].lmax) ||
          pbch_buf[buf_sel].mask !== cases[c].applied ||
          pbch_buf[buf_sel].known_pos !== cases[c].known_pos ||
          pbch_buf[buf_sel].known_bits !== cases[c].known_bits ||
          pbch_buf[buf_sel].chips !== cases[c].chips) begin
        errors++;
        $display("%s case %0d (N_ID %0d L_max code %0d mask %08h): PBCH buffer %p, expected", what,
                 c, cases[c].n_id, cases[c].lmax, cases[c].known_mask, pbch_buf[buf_sel]);
        $display("  mask %08h known_pos %08h known_bits %08h chips %029h", cases[c].applied,
                 cases[c].known_pos, cases[c].known_bits, cases[c].chips);
      end
    end
  endtask

  // Start one job and return the cycles to o_done
  task automatic run_job(input int unsigned c, input logic buf_sel, input logic ctx,
                         input int abort_after, output int unsigned cycles);
    job_t token;
    token = '0;
    token.ctx = ctx;
    token.a = pay_len_t'(cases[c].a);
    token.k = k_len_t'(cases[c].k);
    token.e = e_len_t'(cases[c].e);
    token.n_log = n_log_of(k_len_t'(cases[c].k), e_len_t'(cases[c].e), NLOG_MAX);
    token.buf_sel = buf_sel;
    token.pbch = cases[c].pbch;
    if (cases[c].uci) begin
      token.uci = 1'b1;
      token.crc_kind = (cases[c].crc_len == CRC6_W) ? CRC_6 : CRC_11;
      token.n_pc = 2'(cases[c].n_pc);
      token.n_pc_wm = cases[c].n_pc_wm;
      token.uci_a = UCI_A_W'(cases[c].a);
      token.rnti_mask = rnti_mask_t'(1);
      token.n_log = n_log_of(k_len_t'(cases[c].k), e_len_t'(cases[c].e), UCI_NLOG_MAX);
    end
    if (int'(token.n_log) != int'(cases[c].n_log)) begin
      errors++;
      $display("case %0d: n_log_of gives %0d, the model %0d", c, token.n_log, cases[c].n_log);
    end
    while (!ready || !uci_ready) @(posedge clk);
    // The other context holds a different cell, which must not leak in
    ctx_cfg[ctx].pbch.n_id <= NID_W'(cases[c].n_id);
    ctx_cfg[ctx].pbch.lmax <= lmax_code_e'(cases[c].lmax);
    ctx_cfg[ctx].pbch.known_mask <= cases[c].known_mask;
    ctx_cfg[ctx].pbch.known_val <= cases[c].known_val;
    ctx_cfg[~ctx].pbch.n_id <= NID_W'($urandom_range(0, NID_MAX));
    ctx_cfg[~ctx].pbch.lmax <= lmax_code_e'($urandom_range(0, 2));
    ctx_cfg[~ctx].pbch.known_mask <= $urandom;
    ctx_cfg[~ctx].pbch.known_val <= $urandom;
    if (abort_after == 0) ctx_aborted[ctx] <= 1'b1;
    start <= 1'b1;
    job   <= token;
    @(posedge clk);
    start <= 1'b0;
    job   <= '0;
    cycles = 0;
    while (!(cases[c].uci ? uci_done : done)) begin
      cycles++;
      if (abort_after >= 0 && cycles == abort_after) ctx_aborted[ctx] <= 1'b1;
      @(posedge clk);
    end
    ctx_aborted <= '0;
  endtask

  // Watchdog
  int unsigned tick;
  always @(posedge clk) begin
    tick <= tick + 1;
    if (tick > WATCHDOG) fail("watchdog");
  end

  // Set from a UCI start to its done, while the phone build stays idle
  logic uci_job_r;
  always @(posedge clk) begin
    if (!rst_n) uci_job_r <= 1'b0;
    else if (start && job.uci) uci_job_r <= 1'b1;
    else if (uci_done) uci_job_r <= 1'b0;
  end

  // Only one done per start, and the base-station build keeps the phone
  // build's cycles on every job that is not a UCI
  int unsigned started;
  int unsigned finished;
  int unsigned uci_started;
  int unsigned uci_finished;
  int unsigned build_mismatch;
  always @(posedge clk) begin
    if (rst_n && phone_start) started <= started + 1;
    if (rst_n && done) finished <= finished + 1;
    if (rst_n && uci_start) uci_started <= uci_started + 1;
    if (rst_n && uci_done) uci_finished <= uci_finished + 1;
    if (rst_n && !uci_job_r && !(start && job.uci) && (ready !== uci_ready || done !== uci_done)) begin
      build_mismatch <= build_mismatch + 1;
    end
  end


  initial begin
    int unsigned cycles;
    int unsigned worst;
    int unsigned uci_worst;
    int held[2];
    logic buf_sel;
    tick = 0;
    errors = 0;
    started = 0;
    finished = 0;
    uci_started = 0;
    uci_finished = 0;
    build_mismatch = 0;
    start = 1'b0;
    job = '0;
    ctx_aborted = '0;
    ctx_cfg = '0;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("build=%s", build)) build = "build/code";
    if (!$value$plusargs("cases=%s", set_name)) fail("no +cases");
    if (!$value$plusargs("mode=%s", mode)) mode = "check";
    void'($urandom(seed));
    load_cases({build, "/cases_", set_name, ".txt"});
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    worst = 0;
    uci_worst = 0;
    held[0] = -1;
    held[1] = -1;
    for (int c = 0; c < int'(case_count); c++) begin
      buf_sel = 1'($urandom_range(0, 1));
      if (mode == "abort") begin
        // An aborted job first, then the same buffer rebuilt
        run_job(c, buf_sel, 1'(c), int'($urandom_range(0, 110)), cycles);
        repeat (int'($urandom_range(0, 2))) @(posedge clk);
      end
      run_job(c, buf_sel, 1'(c), -1, cycles);
      @(posedge clk);
      check_buffer(c, buf_sel, "current");
      if (held[~buf_sel] >= 0) check_buffer(held[~buf_sel], ~buf_sel, "other buffer");
      held[buf_sel] = c;
      if (cases[c].n_log == NLOG_MAX && cycles > worst) worst = cycles;
      if (cases[c].uci && cycles > uci_worst) uci_worst = cycles;
      if (mode == "cycles") begin
        $display("A %0d K %0d E %0d N %0d: %0d cycles from i_start to o_done", cases[c].a,
                 cases[c].k, cases[c].e, 1 << cases[c].n_log, cycles);
      end
      repeat (int'($urandom_range(0, 1))) @(posedge clk);
    end

    if (started != finished || uci_started != uci_finished) begin
      errors++;
      $display("%0d starts but %0d done pulses, base-station build %0d and %0d", started, finished,
               uci_started, uci_finished);
    end
    if (build_mismatch != 0) begin
      errors++;
      $display("the base-station build's ready or done differed in %0d cycles", build_mismatch);
    end
    if (uci_worst > 0)
      $display("worst cycles per UCI job: %0d (budget %0d)", uci_worst, CYCLE_BUDGET);
    if (mode == "cycles" && uci_worst > CYCLE_BUDGET) begin
      errors++;
      $display("UCI cycle budget exceeded");
    end
    if (worst > 0)
      $display("worst cycles per job at N = 512: %0d (budget %0d)", worst, CYCLE_BUDGET);
    if (mode == "cycles" && worst > CYCLE_BUDGET) begin
      errors++;
      $display("cycle budget exceeded");
    end
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    $display("TEST PASSED (%0d cases)", case_count);
    $finish;
  end

endmodule
