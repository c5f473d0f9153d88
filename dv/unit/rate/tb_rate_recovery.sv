// Rate recovery testbench: slots are streamed into the soft-bit buffer and the
// job's channel LLR buffer is compared with the reference model's. The phone
// build and the base-station build (UCI_EN) run side by side on the same
// stream. Both take every PDCCH and PBCH job and must agree cycle for cycle,
// and UCI jobs go to the base-station build alone. The confidence sum of the
// buffer is checked from o_done on, and the screen port reads the buffer of
// the job before while rate recovery fills the other one.
module tb_rate_recovery;
  import cmr_tb_pkg::*;
  import cmr_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned LATENCY_BUDGET = 16;
  localparam int unsigned UCI_BUDGET_SLACK = 32;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // Soft-bit buffer
  logic sb_tvalid;
  logic sb_tready;
  logic [63:0] sb_tdata;
  logic [TUSER_W-1:0] sb_tuser;
  logic sb_tlast;
  logic slot_strobe;
  logic slot_accept;
  logic open_ctx;
  logic [1:0] frozen;
  logic [1:0] short_flag;
  logic disc_open;
  logic disc_drop;
  logic rd_start;
  logic rd_ctx;
  logic [SB_IDX_W-1:0] rd_first;
  e_len_t rd_count;
  logic rd_cancel;
  logic rd_idle;
  logic rd_valid;
  logic rd_ready;
  ch_sb_t [SB_PER_BEAT-1:0] rd_data;
  logic rd_last;

  // Rate recovery
  logic start;
  job_t job;
  logic ready;
  logic done;
  logic [1:0] ctx_aborted;
  logic llr_buf;
  logic [LLR_ADDR_W-1:0] llr_addr0;
  logic [LLR_ADDR_W-1:0] llr_addr1;
  llr_t [LLR_WORD-1:0] llr_data0;
  llr_t [LLR_WORD-1:0] llr_data1;
  logic scr_buf;
  logic [SCR_RD_WORDS-1:0][LLR_ADDR_W-1:0] scr_addr;
  llr_t [SCR_RD_WORDS-1:0][LLR_WORD-1:0] scr_data;
  scr_conf_t [1:0] conf;

  // Base-station build
  logic uci_tready;
  logic [1:0] uci_frozen;
  logic [1:0] uci_short_flag;
  logic uci_disc_open;
  logic uci_disc_drop;
  logic uci_rd_start;
  logic uci_rd_ctx;
  logic [SB_IDX_W-1:0] uci_rd_first;
  e_len_t uci_rd_count;
  logic uci_rd_cancel;
  logic uci_rd_idle;
  logic uci_rd_valid;
  logic uci_rd_ready;
  ch_sb_t [SB_PER_BEAT-1:0] uci_rd_data;
  logic uci_rd_last;
  logic start_phone;
  logic start_uci;
  logic uci_ready;
  logic uci_done;
  llr_t [LLR_WORD-1:0] uci_llr_data0;
  llr_t [LLR_WORD-1:0] uci_llr_data1;
  llr_t [SCR_RD_WORDS-1:0][LLR_WORD-1:0] uci_scr_data;
  scr_conf_t [1:0] uci_conf;

  cmr_softbit_buf u_softbit_buf (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_sb_tvalid  (sb_tvalid),
      .o_sb_tready  (sb_tready),
      .i_sb_tdata   (sb_tdata),
      .i_sb_tuser   (sb_tuser),
      .i_sb_tlast   (sb_tlast),
      .i_slot_strobe(slot_strobe),
      .i_slot_accept(slot_accept),
      .i_open_ctx   (open_ctx),
      .i_strobe_seq ('0),
      .o_frozen     (frozen),
      .o_short      (short_flag),
      .o_disc_open  (disc_open),
      .o_disc_drop  (disc_drop),
      .i_rd_start   (rd_start),
      .i_rd_ctx     (rd_ctx),
      .i_rd_first   (rd_first),
      .i_rd_count   (rd_count),
      .i_rd_cancel  (rd_cancel),
      .o_rd_idle    (rd_idle),
      .o_rd_valid   (rd_valid),
      .i_rd_ready   (rd_ready),
      .o_rd_data    (rd_data),
      .o_rd_last    (rd_last)
  );

  cmr_rate_recovery u_rate_recovery (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start_phone),
      .i_job         (job),
      .o_ready       (ready),
      .o_done        (done),
      .i_ctx_aborted (ctx_aborted),
      .o_sb_rd_start (rd_start),
      .o_sb_rd_ctx   (rd_ctx),
      .o_sb_rd_first (rd_first),
      .o_sb_rd_count (rd_count),
      .o_sb_rd_cancel(rd_cancel),
      .i_sb_rd_idle  (rd_idle),
      .i_sb_rd_valid (rd_valid),
      .o_sb_rd_ready (rd_ready),
      .i_sb_rd_data  (rd_data),
      .i_sb_rd_last  (rd_last),
      .i_llr_buf     (llr_buf),
      .i_llr_addr0   (llr_addr0),
      .i_llr_addr1   (llr_addr1),
      .o_llr_data0   (llr_data0),
      .o_llr_data1   (llr_data1),
      .i_scr_llr_buf (scr_buf),
      .i_scr_llr_addr(scr_addr),
      .o_scr_llr_data(scr_data),
      .o_conf        (conf)
  );

  cmr_softbit_buf u_softbit_uci (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_sb_tvalid  (sb_tvalid),
      .o_sb_tready  (uci_tready),
      .i_sb_tdata   (sb_tdata),
      .i_sb_tuser   (sb_tuser),
      .i_sb_tlast   (sb_tlast),
      .i_slot_strobe(slot_strobe),
      .i_slot_accept(slot_accept),
      .i_open_ctx   (open_ctx),
      .i_strobe_seq ('0),
      .o_frozen     (uci_frozen),
      .o_short      (uci_short_flag),
      .o_disc_open  (uci_disc_open),
      .o_disc_drop  (uci_disc_drop),
      .i_rd_start   (uci_rd_start),
      .i_rd_ctx     (uci_rd_ctx),
      .i_rd_first   (uci_rd_first),
      .i_rd_count   (uci_rd_count),
      .i_rd_cancel  (uci_rd_cancel),
      .o_rd_idle    (uci_rd_idle),
      .o_rd_valid   (uci_rd_valid),
      .i_rd_ready   (uci_rd_ready),
      .o_rd_data    (uci_rd_data),
      .o_rd_last    (uci_rd_last)
  );

  cmr_rate_recovery #(
      .UCI_EN(1'b1)
  ) u_rate_uci (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start_uci),
      .i_job         (job),
      .o_ready       (uci_ready),
      .o_done        (uci_done),
      .i_ctx_aborted (ctx_aborted),
      .o_sb_rd_start (uci_rd_start),
      .o_sb_rd_ctx   (uci_rd_ctx),
      .o_sb_rd_first (uci_rd_first),
      .o_sb_rd_count (uci_rd_count),
      .o_sb_rd_cancel(uci_rd_cancel),
      .i_sb_rd_idle  (uci_rd_idle),
      .i_sb_rd_valid (uci_rd_valid),
      .o_sb_rd_ready (uci_rd_ready),
      .i_sb_rd_data  (uci_rd_data),
      .i_sb_rd_last  (uci_rd_last),
      .i_llr_buf     (llr_buf),
      .i_llr_addr0   (llr_addr0),
      .i_llr_addr1   (llr_addr1),
      .o_llr_data0   (uci_llr_data0),
      .o_llr_data1   (uci_llr_data1),
      .i_scr_llr_buf (scr_buf),
      .i_scr_llr_addr(scr_addr),
      .o_scr_llr_data(uci_scr_data),
      .o_conf        (uci_conf)
  );

  // The stream input does not depend on the build
  always @(posedge clk) begin
    if (rst_n && (uci_tready !== sb_tready)) fail("the two builds differ in TREADY");
  end

  // Cycle count and watchdog
  longint unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) fail("watchdog expired");
  end

  // Current case
  int unsigned case_cce;
  int unsigned case_e;
  int unsigned case_k;
  int unsigned case_n_log;
  int unsigned case_cinit;
  int unsigned case_length;
  int unsigned case_end;
  int unsigned case_ctx;
  int unsigned case_buf;
  int unsigned case_throttle;
  int unsigned case_abort;
  int unsigned case_late;
  int unsigned case_pbch;
  int unsigned case_v;
  int unsigned case_uci;
  int unsigned case_first;
  logic [63:0] beats[MAX_BEATS];
  int expected[NMAX];
  int unsigned case_conf;

  // Confidence sums at o_done of the job, and per build (0 phone, 1
  // base-station) and buffer the sum and contents that must hold until the
  // buffer is filled again
  scr_conf_t [1:0] done_conf[2];
  bit conf_known[2][2];
  scr_conf_t conf_expect[2][2];
  bit held_known[2][2];
  int held_words[2][2];
  int held[2][2][NMAX];
  bit job_running = 1'b0;
  int conf_checks = 0;
  int screen_reads = 0;

  logic [TAG_W-1:0] slot_tag = '0;
  logic next_ctx = 1'b0;
  logic first_strobe_done = 1'b0;
  longint unsigned last_sb_cycle;
  bit last_sb_seen;
  longint unsigned done_cycle;
  bit restart_after_abort;
  longint unsigned start_cycle;
  bit packet_done;

  // Slot strobe BFM
  task automatic strobe(input bit accept);
    @(negedge clk);
    slot_strobe = 1'b1;
    slot_accept = accept;
    open_ctx = next_ctx;
    @(negedge clk);
    slot_strobe = 1'b0;
    slot_accept = 1'b0;
    slot_tag = first_strobe_done ? slot_tag + 1'b1 : '0;
    first_strobe_done = 1'b1;
    if (accept) next_ctx = ~next_ctx;
  endtask

  // Soft-bit stream BFM: one packet, optional gaps
  task automatic send_packet(input int unsigned length, input bit with_tlast,
                             input int unsigned throttle, input int unsigned mark_beat);
    for (int unsigned b = 0; b < length; b++) begin
      while ((throttle != 0) && ($urandom_range(0, 7) < throttle)) @(negedge clk);
      sb_tvalid = 1'b1;
      sb_tdata  = beats[b];
      sb_tuser  = (b == 0) ? {slot_tag, 1'b1} : '0;
      sb_tlast  = with_tlast && (b == length - 1);
      do @(posedge clk); while (!sb_tready);
      if (b == mark_beat) begin
        last_sb_cycle = cycle;
        last_sb_seen  = 1'b1;
      end
      @(negedge clk);
      sb_tvalid = 1'b0;
      sb_tuser  = '0;
      sb_tlast  = 1'b0;
    end
    packet_done = 1'b1;
  endtask

  task automatic run_job(output bit was_aborted, output bit restarted);
    int unsigned delay;
    job_t first_job;
    was_aborted = 1'b0;
    restarted   = 1'b0;
    if (case_late != 0) wait (packet_done);
    @(negedge clk);
    while (!(ready && uci_ready)) @(negedge clk);
    start = 1'b1;
    job = '0;
    job.ctx = next_ctx ^ 1'b1;
    job.cce = cce_t'(case_cce);
    job.al = '0;
    job.k = k_len_t'(case_k);
    job.e = e_len_t'(case_e);
    job.n_log = n_log_t'(case_n_log);
    job.cinit = CINIT_W'(case_cinit);
    job.buf_sel = case_buf[0];
    job.list_code = LIST_8;
    if (case_uci != 0) begin
      job.uci = 1'b1;
      job.cce = '0;
      job.first_sb = SB_IDX_W'(case_first);
      job.rnti_mask = rnti_mask_t'(1);
      job.crc_kind = (case_k > 24) ? CRC_11 : CRC_6;
    end
    if (case_pbch != 0) begin
      job.pbch = 1'b1;
      job.v = 3'(case_v);
      job.al = al_code_t'(PBCH_AL_CODE);
      job.a = pay_len_t'(PBCH_A);
      job.rnti_mask = rnti_mask_t'(1);
    end
    first_job = job;
    forget_buffer(case_buf[0]);
    job_running = 1'b1;
    @(posedge clk);
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    job   = job_t'($urandom);
    delay = $urandom_range(0, case_e / 8);
    while (1) begin
      @(posedge clk);
      done_conf[0] = conf;
      done_conf[1] = uci_conf;
      if (case_uci == 0) begin
        if (done !== uci_done) fail("the two builds finish a job in different cycles");
        if (done) break;
      end else begin
        if (done) fail("the phone build finished a job it never took");
        if (uci_done) break;
      end
      if ((case_abort != 0) && (delay == 0)) begin
        ctx_aborted[next_ctx^1'b1] = 1'b1;
        was_aborted = 1'b1;
        if (restart_after_abort && (case_uci != 0)) break;
      end
      if (delay != 0) delay--;
    end

    // The same UCI again, started in the first cycle that rate recovery is
    // ready after the abort, with the context no longer aborted
    if (was_aborted && restart_after_abort && (case_uci != 0)) begin
      @(negedge clk);
      while (!uci_ready) begin
        if (done) fail("the phone build finished a job it never took");
        @(negedge clk);
      end
      ctx_aborted = '0;
      start = 1'b1;
      job = first_job;
      forget_buffer(case_buf[0]);
      @(posedge clk);
      start_cycle = cycle;
      @(negedge clk);
      start = 1'b0;
      job   = job_t'($urandom);
      do begin
        @(posedge clk);
        done_conf[1] = uci_conf;
        if (done) fail("the phone build finished a job it never took");
      end while (!uci_done);
      was_aborted = 1'b0;
      restarted   = 1'b1;
    end
    done_cycle  = cycle;
    job_running = 1'b0;
    @(negedge clk);
    ctx_aborted = '0;
  endtask

  // The builds that take the current job
  function automatic bit takes_job(int build);
    return (build == 1) || (case_uci == 0);
  endfunction

  // A job into buffer b initializes it in the cycle after its start
  task automatic forget_buffer(input bit b);
    for (int build = 0; build < 2; build++) begin
      if (takes_job(build)) begin
        conf_known[build][b] = 1'b0;
        held_known[build][b] = 1'b0;
      end
    end
  endtask

  function automatic scr_conf_t conf_of(int build, bit b);
    return (build == 0) ? conf[b] : uci_conf[b];
  endfunction

  function automatic llr_t screen_lane(int build, int port, int lane);
    return (build == 0) ? scr_data[port][lane] : uci_scr_data[port][lane];
  endfunction

  // M of the job at o_done, then held until the buffer is initialized again
  task automatic check_conf(input int index);
    for (int build = 0; build < 2; build++) begin
      if (takes_job(build)) begin
        conf_checks++;
        if (int'(done_conf[build][case_buf[0]]) != int'(case_conf))
          fail($sformatf(
               "case %0d: %s build's confidence sum at o_done is %0d, expected %0d",
               index,
               (build == 0) ? "phone" : "base-station",
               done_conf[build][case_buf[0]],
               case_conf
               ));
        conf_expect[build][case_buf[0]] = scr_conf_t'(case_conf);
        conf_known[build][case_buf[0]]  = 1'b1;
        held_words[build][case_buf[0]]  = (1 << case_n_log) / LLR_WORD;
        for (int i = 0; i < NMAX; i++) held[build][case_buf[0]][i] = expected[i];
        held_known[build][case_buf[0]] = 1'b1;
      end
    end
  endtask

  always @(posedge clk) begin
    for (int build = 0; build < 2; build++) begin
      for (int b = 0; b < 2; b++) begin
        if (rst_n && conf_known[build][b] && (conf_of(build, b) !== conf_expect[build][b]))
          fail($sformatf(
               "%s build's confidence sum of buffer %0d changed to %0d before the buffer was filled again",
               (build == 0) ? "phone" : "base-station",
               b,
               conf_of(
                   build, b
               )
               ));
      end
    end
  end

  // Screen port reads of the other buffer while a job runs, at random words
  // of the job that filled it, with the core's ports on the buffer in fill
  always @(negedge clk) begin
    bit other;
    int limit;
    if (job_running) begin
      other = ~case_buf[0];
      llr_buf = case_buf[0];
      llr_addr0 = LLR_ADDR_W'($urandom);
      llr_addr1 = LLR_ADDR_W'($urandom);
      limit = LLR_WORDS;
      for (int build = 0; build < 2; build++) begin
        if (held_known[build][other] && (held_words[build][other] < limit))
          limit = held_words[build][other];
      end
      scr_buf = other;
      for (int port = 0; port < SCR_RD_WORDS; port++) begin
        scr_addr[port] = LLR_ADDR_W'($urandom_range(0, limit - 1));
      end
      #1;
      for (int build = 0; build < 2; build++) begin
        if (held_known[build][other]) begin
          for (int port = 0; port < SCR_RD_WORDS; port++) begin
            screen_reads++;
            for (int lane = 0; lane < LLR_WORD; lane++) begin
              if (int'(screen_lane(
                      build, port, lane
                  )) != held[build][other][int'(scr_addr[port])*LLR_WORD+lane])
                fail($sformatf(
                     "screen port of the %s build reads %0d at LLR %0d of buffer %0d, expected %0d",
                     (build == 0) ? "phone" : "base-station",
                     screen_lane(
                         build, port, lane
                     ),
                     int'(scr_addr[port]) * LLR_WORD + lane,
                     other,
                     held[build][other][int'(scr_addr[port])*LLR_WORD+lane]
                     ));
            end
          end
        end
      end
    end
  end

  assign start_phone = start && (case_uci == 0);
  assign start_uci   = start;

  task automatic check_buffer(input int index);
    int unsigned words;
    words = (1 << case_n_log) / LLR_WORD;
    for (int unsigned w = 0; w < words; w++) begin
      llr_buf   = case_buf[0];
      llr_addr0 = LLR_ADDR_W'(w);
      llr_addr1 = LLR_ADDR_W'(words - 1 - w);
      scr_buf   = case_buf[0];
      for (int port = 0; port < SCR_RD_WORDS; port++) begin
        scr_addr[port] = LLR_ADDR_W'((w + int'($urandom_range(0, words - 1)) * port) % words);
      end
      #1;
      for (int port = 0; port < SCR_RD_WORDS; port++) begin
        for (int build = 0; build < 2; build++) begin
          if (takes_job(build)) begin
            for (int lane = 0; lane < LLR_WORD; lane++) begin
              if (int'(screen_lane(
                      build, port, lane
                  )) != expected[int'(scr_addr[port])*LLR_WORD+lane])
                fail($sformatf(
                     "case %0d: screen port %0d of the %s build reads %0d at LLR %0d, expected %0d",
                     index,
                     port,
                     (build == 0) ? "phone" : "base-station",
                     screen_lane(
                         build, port, lane
                     ),
                     int'(scr_addr[port]) * LLR_WORD + lane,
                     expected[int'(scr_addr[port])*LLR_WORD+lane]
                     ));
            end
          end
        end
      end
      for (int lane = 0; lane < LLR_WORD; lane++) begin
        if ((case_uci == 0) && ((uci_llr_data0[lane] !== llr_data0[lane]) ||
                                (uci_llr_data1[lane] !== llr_data1[lane])))
          fail($sformatf("case %0d: the two builds differ in word %0d", index, w));
        if (case_uci != 0) begin
          if (int'(uci_llr_data0[lane]) != expected[w*LLR_WORD+lane])
            fail($sformatf(
                 "case %0d: UCI LLR %0d is %0d, expected %0d",
                 index,
                 w * LLR_WORD + lane,
                 uci_llr_data0[lane],
                 expected[w*LLR_WORD+lane]
                 ));
          if (int'(uci_llr_data1[lane]) != expected[(words-1-w)*LLR_WORD+lane])
            fail($sformatf(
                 "case %0d: UCI port 1 LLR %0d mismatch", index, (words - 1 - w) * LLR_WORD + lane
                 ));
        end else if (int'(llr_data0[lane]) != expected[w*LLR_WORD+lane])
          fail($sformatf(
               "case %0d: LLR %0d is %0d, expected %0d",
               index,
               w * LLR_WORD + lane,
               llr_data0[lane],
               expected[w*LLR_WORD+lane]
               ));
        if ((case_uci == 0) && (int'(llr_data1[lane]) != expected[(words-1-w)*LLR_WORD+lane]))
          fail($sformatf(
               "case %0d: port 1 LLR %0d mismatch", index, (words - 1 - w) * LLR_WORD + lane));
      end
    end
  endtask

  initial begin
    string build;
    string cases;
    string path;
    string word;
    int fd;
    int count;
    int checked;
    int aborted;
    int measured;
    longint unsigned overhead[2];
    int overhead_jobs[2];
    longint unsigned worst;
    bit was_aborted;
    bit restarted;
    int restarts;
    int unsigned mark;
    longint unsigned al8_cycles[int unsigned];
    longint unsigned job_cycles;
    int pairs;
    int min_pairs;
    int min_conf;
    int min_screen_reads;
    int uci_measured;
    int uci_full_measured;
    longint unsigned uci_slack;
    longint unsigned uci_full_worst;
    int unsigned side;
    longint unsigned budget;
    int unsigned uci_slack_e;
    int uci_hold_measured;
    longint unsigned uci_hold_worst;

    rst_n = 1'b0;
    sb_tvalid = 1'b0;
    sb_tdata = '0;
    sb_tuser = '0;
    sb_tlast = 1'b0;
    slot_strobe = 1'b0;
    slot_accept = 1'b0;
    open_ctx = 1'b0;
    start = 1'b0;
    job = '0;
    ctx_aborted = '0;
    llr_buf = 1'b0;
    llr_addr0 = '0;
    llr_addr1 = '0;
    scr_buf = 1'b0;
    scr_addr = '0;
    conf_known = '{default: 1'b0};
    held_known = '{default: 1'b0};

    if (!$value$plusargs("build=%s", build)) build = "build/rate";
    if (!$value$plusargs("cases=%s", cases)) cases = "al";
    if (!$value$plusargs("min_pairs=%d", min_pairs)) min_pairs = 0;
    if (!$value$plusargs("min_conf=%d", min_conf)) min_conf = 0;
    if (!$value$plusargs("min_screen_reads=%d", min_screen_reads)) min_screen_reads = 0;
    restart_after_abort = $test$plusargs("restart_after_abort");
    path = {build, "/rate_", cases, ".txt"};
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    count = 0;
    checked = 0;
    aborted = 0;
    restarts = 0;
    measured = 0;
    worst = 0;
    overhead = '{0, 0};
    overhead_jobs = '{0, 0};
    pairs = 0;
    uci_measured = 0;
    uci_full_measured = 0;
    uci_slack = '1;
    uci_full_worst = 0;
    uci_slack_e = 0;
    uci_hold_measured = 0;
    uci_hold_worst = 0;
    while (1) begin
      if ($fscanf(fd, "%s", word) != 1) fail("case file ends without 'end'");
      if (word == "end") break;
      if (word != "case") fail({"unexpected word in case file: ", word});
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              case_cce,
              case_e,
              case_k,
              case_n_log,
              case_cinit,
              case_length,
              case_end,
              case_ctx,
              case_buf,
              case_throttle,
              case_abort,
              case_late,
              case_pbch,
              case_v,
              case_uci,
              case_first
          ) != 16)
        fail("bad case line");
      for (int unsigned b = 0; b < case_length; b++) begin
        if ($fscanf(fd, "%h", beats[b]) != 1) fail("bad beat line");
      end
      for (int i = 0; i < NMAX; i++) begin
        if ($fscanf(fd, "%d", expected[i]) != 1) fail("bad expected line");
      end
      if (($fscanf(fd, "%s %d", word, case_conf) != 2) || (word != "conf"))
        fail("bad confidence sum line");

      mark = (case_uci != 0) ? (case_first + case_e - 1) / SB_PER_BEAT :
          (case_cce * SB_PER_CCE + case_e - 1) / SB_PER_BEAT;
      last_sb_seen = 1'b0;
      packet_done = 1'b0;
      strobe(1'b1);
      fork
        begin
          send_packet(case_length, case_end == 0, case_throttle, mark);
          // A packet without TLAST is ended by a strobe that drops its slot
          if (case_end != 0) strobe(1'b0);
        end
        run_job(was_aborted, restarted);
      join

      if (restarted) restarts++;
      if (was_aborted) begin
        aborted++;
      end else begin
        check_buffer(count);
        check_conf(count);
        checked++;
        // A UCI ends within ceil(E/8) + T + 32 cycles of its last soft bit
        if ((case_uci != 0) && last_sb_seen && (case_late == 0) && !restarted) begin
          side = 0;
          while (side * (side + 1) / 2 < case_e) side++;
          budget = longint'((case_e + 7) / 8 + side + UCI_BUDGET_SLACK);
          uci_measured++;
          if (done_cycle - last_sb_cycle > budget)
            fail($sformatf(
                 "case %0d: UCI of E = %0d done %0d cycles after its last soft bit, budget %0d",
                 count,
                 case_e,
                 done_cycle - last_sb_cycle,
                 budget
                 ));
          if (budget - (done_cycle - last_sb_cycle) < uci_slack) begin
            uci_slack   = budget - (done_cycle - last_sb_cycle);
            uci_slack_e = case_e;
          end
          if ((case_e == UCI_E_MAX) && (case_throttle == 0)) begin
            uci_full_measured++;
            if (done_cycle - last_sb_cycle > uci_full_worst)
              uci_full_worst = done_cycle - last_sb_cycle;
          end
        end
        // With its soft bits in the bank, a UCI of E = 8,192 holds rate recovery for E/4 + 2T cycles
        if ((case_uci != 0) && (case_late != 0) && (case_e == UCI_E_MAX) && (case_throttle == 0) &&
            !restarted) begin
          uci_hold_measured++;
          if (done_cycle - start_cycle > uci_hold_worst) uci_hold_worst = done_cycle - start_cycle;
        end
        if ((case_uci == 0) && (case_n_log == NLOG_MAX) && last_sb_seen && (case_late == 0)) begin
          measured++;
          if (done_cycle - last_sb_cycle > worst) worst = done_cycle - last_sb_cycle;
        end
        // Cycles beyond one per beat, for jobs whose soft bits were all written before the start
        if ((case_uci == 0) && (case_late != 0) && !was_aborted) begin
          int size;
          longint unsigned extra;
          size  = (case_n_log >= 8) ? 1 : 0;
          extra = done_cycle - start_cycle - longint'((case_e + 7) / 8);
          overhead_jobs[size]++;
          if (extra > overhead[size]) overhead[size] = extra;

          // A PBCH job takes as many cycles as an AL 8 PDCCH job at the same CCE
          job_cycles = done_cycle - start_cycle;
          if ((case_pbch == 0) && (case_e == PBCH_E) && (case_throttle == 0)) begin
            al8_cycles[case_cce] = job_cycles;
          end
          if ((case_pbch != 0) && (case_throttle == 0) && al8_cycles.exists(case_cce)) begin
            pairs++;
            if (job_cycles != al8_cycles[case_cce])
              fail($sformatf(
                   "case %0d: PBCH job took %0d cycles, the AL 8 job at CCE %0d took %0d",
                   count,
                   job_cycles,
                   case_cce,
                   al8_cycles[case_cce]
                   ));
          end
        end
      end
      count++;
    end
    $fclose(fd);

    $display("cases %0d, buffers checked %0d, aborted %0d", count, checked, aborted);
    if (restart_after_abort) begin
      $display("UCI jobs restarted right after their abort: %0d", restarts);
      if (restarts == 0) fail("no UCI job was restarted after an abort");
    end
    for (int size = 0; size < 2; size++) begin
      if (overhead_jobs[size] != 0)
        $display(
            "MEASURE rate_job_overhead %s jobs=%0d worst=%0d cycles beyond ceil(E/8)",
            (size != 0) ? "N>=256" : "N<=128",
            overhead_jobs[size],
            overhead[size]
        );
    end
    if (measured != 0) begin
      $display("MEASURE rate_done_after_last_soft_bit N=512 jobs=%0d worst=%0d cycles (budget %0d)",
               measured, worst, LATENCY_BUDGET);
      if (worst > longint'(LATENCY_BUDGET)) fail("rate recovery finished later than its budget");
    end
    if (uci_measured != 0)
      $display(
          "MEASURE rate_uci_done_after_last_soft_bit jobs=%0d least_slack=%0d cycles at E=%0d (budget ceil(E/8)+T+%0d)",
          uci_measured,
          uci_slack,
          uci_slack_e,
          UCI_BUDGET_SLACK
      );
    if (uci_hold_measured != 0) begin
      $display(
          "MEASURE rate_uci_start_to_done E=8192 data_in_bank jobs=%0d worst=%0d cycles (E/4+2T %0d)",
          uci_hold_measured, uci_hold_worst, UCI_E_MAX / 4 + 2 * 128);
      if (uci_hold_worst > longint'(UCI_E_MAX / 4 + 2 * 128))
        fail("a UCI of E = 8,192 held rate recovery longer than E/4 + 2T");
    end
    if (uci_full_measured != 0)
      $display(
          "MEASURE rate_uci_done_after_last_soft_bit E=8192 jobs=%0d worst=%0d cycles (budget %0d)",
          uci_full_measured,
          uci_full_worst,
          (UCI_E_MAX + 7) / 8 + 128 + UCI_BUDGET_SLACK
      );
    $display("MEASURE rate_conf_checks sums=%0d screen_port_reads=%0d", conf_checks, screen_reads);
    if (conf_checks < min_conf) fail("too few confidence sums checked");
    if (screen_reads < min_screen_reads) fail("too few screen port reads during a job");
    if (min_pairs != 0) begin
      $display("MEASURE rate_pbch_cycles_equal_al8 pairs=%0d", pairs);
      if (pairs < min_pairs) fail("too few PBCH jobs compared with an AL 8 job");
    end
    if (checked == 0) fail("no buffer was checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
