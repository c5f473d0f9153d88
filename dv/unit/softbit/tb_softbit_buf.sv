// Soft-bit buffer testbench: framing scenarios from the reference model are
// replayed on the stream, and every closed slot is read back through the read
// stream and compared, together with its flags, written length and the discard
// counts. Job reads also check the INCOMPLETE rule on the exported length.
module tb_softbit_buf;
  import cmr_tb_pkg::*;
  import cmr_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned HOLD_CYCLES = 4;
  localparam int unsigned TAKE_TIMEOUT = 40;
  localparam int unsigned CHUNK = 1724;
  localparam int unsigned TAIL = 100;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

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
  logic [1:0][BEAT_PTR_W-1:0] written;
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

  cmr_softbit_buf u_dut (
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
      .o_written    (written),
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

  // Monitors: cycle count, transfers, discard pulses, quiet reset
  longint unsigned cycle = 0;
  int unsigned taken = 0;
  bit last_taken = 1'b0;
  int unsigned open_pulses = 0;
  int unsigned drop_pulses = 0;
  bit strobe_since_reset = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) fail("watchdog expired");
    last_taken = sb_tvalid && sb_tready;
    if (last_taken) taken++;
    if (!rst_n && sb_tready) fail("stream ready during reset");
    if (rst_n && !strobe_since_reset && sb_tready) fail("stream ready before the first strobe");
    if (rst_n && slot_strobe) strobe_since_reset = 1'b1;
    if (!rst_n) strobe_since_reset = 1'b0;
    if (!rst_n) open_pulses = 0;
    if (!rst_n) drop_pulses = 0;
    if (rst_n && disc_open) open_pulses++;
    if (rst_n && disc_drop) drop_pulses++;
    if (disc_open && disc_drop) fail("both discard pulses in one cycle");
  end

  // Expected ready: closed until the first strobe after reset, and from the
  // cycle after an early first beat is taken until two cycles after the strobe
  // that makes its slot current
  bit ready_started = 1'b0;
  bit ready_hold = 1'b0;
  logic [TUSER_W-2:0] ready_slot_tag = '0;
  logic [TUSER_W-2:0] ready_hold_tag = '0;
  logic [TUSER_W-2:0] ready_distance;
  int unsigned holds_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_started = 1'b0;
      ready_hold = 1'b0;
      ready_slot_tag = '0;
    end else begin
      if (sb_tready !== (ready_started && !ready_hold))
        fail($sformatf("o_sb_tready is %b in cycle %0d, expected %b", sb_tready, cycle, !sb_tready
             ));
      if (ready_hold) begin
        if (ready_hold_tag == ready_slot_tag) ready_hold = 1'b0;
      end else if (sb_tvalid && sb_tready && sb_tuser[0]) begin
        ready_distance = sb_tuser[TUSER_W-1:1] - ready_slot_tag;
        if ((ready_distance >= 1) && (ready_distance <= 7)) begin
          ready_hold = 1'b1;
          ready_hold_tag = sb_tuser[TUSER_W-1:1];
          holds_seen++;
        end
      end
      if (slot_strobe) begin
        ready_slot_tag = ready_started ? ready_slot_tag + 1'b1 : '0;
        ready_started  = 1'b1;
      end
    end
  end

  // Stream driver: presents queued beats in order, each after its gap
  typedef struct {
    logic [63:0] data;
    logic [TUSER_W-1:0] tuser;
    logic last;
    int unsigned gap;
  } beat_t;

  beat_t beat_queue[$];
  int unsigned pushed = 0;
  bit junk = 1'b0;

  initial begin
    beat_t next;
    int unsigned wait_left;
    sb_tvalid = 1'b0;
    sb_tdata  = '0;
    sb_tuser  = '0;
    sb_tlast  = 1'b0;
    wait_left = 0;
    forever begin
      @(negedge clk);
      if (junk) begin
        sb_tvalid = 1'b1;
        sb_tdata  = {$urandom, $urandom};
        sb_tuser  = TUSER_W'($urandom);
        sb_tlast  = 1'($urandom);
      end else begin
        if (sb_tvalid && last_taken) begin
          sb_tvalid = 1'b0;
          sb_tuser  = '0;
          sb_tlast  = 1'b0;
        end
        if (!sb_tvalid && (beat_queue.size() != 0)) begin
          if (wait_left == 0) wait_left = beat_queue[0].gap + 1;
          wait_left--;
          if (wait_left == 0) begin
            next = beat_queue.pop_front();
            sb_tvalid = 1'b1;
            sb_tdata = next.data;
            sb_tuser = next.tuser;
            sb_tlast = next.last;
          end
        end
      end
    end
  end

  task automatic push_beat(logic [63:0] data, int unsigned tuser, bit last, int unsigned gap);
    beat_t item;
    item.data  = data;
    item.tuser = TUSER_W'(tuser);
    item.last  = last;
    item.gap   = gap;
    beat_queue.push_back(item);
    pushed++;
  endtask

  task automatic drain_stream();
    int unsigned idle;
    int unsigned seen;
    idle = 0;
    seen = taken;
    while (taken != pushed) begin
      @(posedge clk);
      #1;
      if (taken != seen) idle = 0;
      else idle++;
      seen = taken;
      if (idle > TAKE_TIMEOUT)
        fail($sformatf("beat not taken (%0d of %0d taken, cycle %0d)", taken, pushed, cycle));
    end
  endtask

  // Read-back jobs, served in order by one reader
  typedef struct {
    logic ctx;
    int unsigned first;
    int unsigned count;
    int unsigned cancel;
    int unsigned base;
    int unsigned valid;
    int unsigned index;
    bit check_flag;
    bit want_incomplete;
    int unsigned last_beat;
  } read_t;

  int fd;
  read_t read_queue[$];
  logic [63:0] expected[$];
  int reads_done = 0;
  int flags_checked = 0;
  bit [1:0] reading = '0;

  function automatic ch_sb_t expected_soft(read_t job, int unsigned index);
    int unsigned offset;
    logic [63:0] word;
    offset = index - job.first;
    if (offset >= job.valid) return '0;
    word = expected[job.index+offset/8];
    return ch_sb_t'(word[(offset%8)*8+:CH_W]);
  endfunction

  task automatic read_chunk(read_t job, int unsigned first, int unsigned count, bit final_chunk,
                            output bit cancelled);
    int unsigned beats;
    int unsigned got;
    cancelled = 1'b0;
    beats = (count + 7) / 8;
    @(negedge clk);
    while (!rd_idle) @(negedge clk);
    rd_start = 1'b1;
    rd_ctx   = job.ctx;
    rd_first = SB_IDX_W'(first);
    rd_count = e_len_t'(count);
    @(negedge clk);
    rd_start = 1'b0;
    got = 0;
    while (got < beats) begin
      rd_ready = ($urandom_range(0, 9) < 7);
      @(posedge clk);
      if (rd_valid && rd_ready) begin
        for (int unsigned lane = 0; lane < SB_PER_BEAT; lane++) begin
          ch_sb_t want;
          want = (8 * got + lane < count) ? expected_soft(job, first + 8 * got + lane) : '0;
          if (rd_data[lane] !== want)
            fail($sformatf(
                 "read of ctx %0d: soft bit %0d is %0d, expected %0d",
                 job.ctx,
                 first + 8 * got + lane,
                 rd_data[lane],
                 want
                 ));
        end
        if (rd_last !== (got == beats - 1)) fail("read stream last flag wrong");
        // With the job's last beat read, the written length must tell its flag
        if (job.check_flag && final_chunk && (got == beats - 1) &&
            ((job.last_beat >= int'(written[job.ctx])) != job.want_incomplete))
          fail($sformatf(
               "job ending in beat %0d of ctx %0d: written length %0d, expected INCOMPLETE %0d",
               job.last_beat,
               job.ctx,
               written[job.ctx],
               job.want_incomplete
               ));
        if (job.check_flag && final_chunk && (got == beats - 1)) flags_checked++;
        got++;
        if ((job.cancel != 0) && (got == job.cancel)) begin
          @(negedge clk);
          rd_ready  = 1'b0;
          rd_cancel = 1'b1;
          @(negedge clk);
          rd_cancel = 1'b0;
          if (!rd_idle || rd_valid) fail("read stream still busy after cancel");
          cancelled = 1'b1;
          return;
        end
      end
      @(negedge clk);
    end
    rd_ready = 1'b0;
  endtask

  initial begin
    read_t job;
    bit cancelled;
    rd_start = 1'b0;
    rd_ctx = 1'b0;
    rd_first = '0;
    rd_count = '0;
    rd_cancel = 1'b0;
    rd_ready = 1'b0;
    forever begin
      wait (read_queue.size() != 0);
      job = read_queue[0];
      for (int unsigned first = job.first; first < job.first + job.count; first += CHUNK) begin
        int unsigned count;
        count = (job.first + job.count - first < CHUNK) ? job.first + job.count - first : CHUNK;
        read_chunk(job, first, count, first + CHUNK >= job.first + job.count, cancelled);
        if (cancelled) break;
      end
      void'(read_queue.pop_front());
      reads_done++;
    end
  end

  function automatic bit reader_uses(logic ctx);
    foreach (read_queue[i]) if (read_queue[i].ctx == ctx) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_reads();
    while (read_queue.size() != 0) @(posedge clk);
  endtask

  // Sequencer
  task automatic strobe(bit accept, logic ctx, bit with_beat, logic [63:0] data, int unsigned tuser,
                        bit last);
    drain_stream();
    if (accept) while (reader_uses(ctx)) @(posedge clk);
    @(negedge clk);
    slot_strobe = 1'b1;
    slot_accept = accept;
    open_ctx = ctx;
    if (with_beat) begin
      sb_tvalid = 1'b1;
      sb_tdata  = data;
      sb_tuser  = TUSER_W'(tuser);
      sb_tlast  = last;
      pushed++;
    end
    @(posedge clk);
    if (with_beat && !sb_tready) fail("beat in the strobe cycle not taken");
    @(negedge clk);
    slot_strobe = 1'b0;
    slot_accept = 1'b0;
  endtask

  // Strobes in two consecutive cycles, the beat on hold already taken
  task automatic strobe_pair(bit accept, logic ctx, bit second_accept, logic second_ctx);
    drain_stream();
    while (reader_uses(ctx) || (second_accept && reader_uses(second_ctx))) @(posedge clk);
    @(negedge clk);
    slot_strobe = 1'b1;
    slot_accept = accept;
    open_ctx = ctx;
    @(negedge clk);
    slot_accept = second_accept;
    open_ctx = second_ctx;
    @(negedge clk);
    slot_strobe = 1'b0;
    slot_accept = 1'b0;
  endtask

  task automatic read_expected(int unsigned words, output int unsigned index);
    logic [63:0] word;
    index = expected.size();
    for (int unsigned i = 0; i < words; i++) begin
      if ($fscanf(fd, "%h", word) != 1) fail("bad expected beat");
      expected.push_back(word);
    end
  endtask

  initial begin
    string build;
    string name;
    string path;
    string word;
    logic [63:0] data;
    int unsigned tuser;
    int unsigned last;
    int unsigned gap;
    int unsigned accept;
    int unsigned ctx;
    int unsigned second_accept;
    int unsigned second_ctx;
    int unsigned want_frozen;
    int unsigned want_short;
    int unsigned length;
    int unsigned want_open;
    int unsigned want_drop;
    int unsigned snap_open;
    int unsigned snap_drop;
    int unsigned count;
    int unsigned first;
    int unsigned cancel;
    int unsigned index;
    int unsigned checks;
    int unsigned want_incomplete;
    int unsigned last_beat;
    bit held;
    read_t job;

    rst_n = 1'b0;
    slot_strobe = 1'b0;
    slot_accept = 1'b0;
    open_ctx = 1'b0;
    if (!$value$plusargs("build=%s", build)) build = "build/softbit";
    if (!$value$plusargs("scenario=%s", name)) name = "straddle";
    path = {build, "/softbit_", name, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    held   = 1'b0;
    checks = 0;
    while (1) begin
      if ($fscanf(fd, "%s", word) != 1) fail("scenario ends without 'end'");
      if (word == "end") break;
      if (word == "beat") begin
        if ($fscanf(fd, "%h %d %d %d", data, tuser, last, gap) != 4) fail("bad beat line");
        if (held) held = 1'b0;
        else push_beat(data, tuser, last != 0, gap);
      end else if (word == "wait") begin
        // Port closed before the first strobe: the beat waits on the stream
        if ($fscanf(fd, "%h %d %d", data, tuser, last) != 3) fail("bad wait line");
        if (!held) begin
          drain_stream();
          push_beat(data, tuser, last != 0, 0);
          held = 1'b1;
        end
        repeat (HOLD_CYCLES) @(posedge clk);
        #1;
        if (taken == pushed) fail("a beat was taken before the first strobe");
      end else if (word == "hold") begin
        // Early first beat: taken at once, then the port stays closed
        if ($fscanf(fd, "%h %d %d", data, tuser, last) != 3) fail("bad hold line");
        if (!held) begin
          drain_stream();
          push_beat(data, tuser, last != 0, 0);
          held = 1'b1;
        end
        repeat (HOLD_CYCLES) @(posedge clk);
        #1;
        if (taken != pushed) fail("an early first beat was not taken into the hold");
        if (sb_tready) fail("stream ready while a beat is held");
      end else if (word == "strobe") begin
        if ($fscanf(fd, "%d %d", accept, ctx) != 2) fail("bad strobe line");
        if (held) begin
          if (accept != 0) while (reader_uses(1'(ctx))) @(posedge clk);
          @(negedge clk);
          slot_strobe = 1'b1;
          slot_accept = (accept != 0);
          open_ctx = 1'(ctx);
          @(negedge clk);
          slot_strobe = 1'b0;
          slot_accept = 1'b0;
        end else begin
          strobe(accept != 0, 1'(ctx), 1'b0, '0, 0, 1'b0);
        end
      end else if (word == "beatstrobe") begin
        if ($fscanf(fd, "%h %d %d %d %d", data, tuser, last, accept, ctx) != 5)
          fail("bad beatstrobe line");
        strobe(accept != 0, 1'(ctx), 1'b1, data, tuser, last != 0);
      end else if (word == "holdstrobe") begin
        if ($fscanf(fd, "%h %d %d %d %d", data, tuser, last, accept, ctx) != 5)
          fail("bad holdstrobe line");
        strobe(accept != 0, 1'(ctx), 1'b1, data, tuser, last != 0);
        held = 1'b1;
      end else if (word == "strobepair") begin
        if ($fscanf(fd, "%d %d %d %d", accept, ctx, second_accept, second_ctx) != 4)
          fail("bad strobepair line");
        strobe_pair(accept != 0, 1'(ctx), second_accept != 0, 1'(second_ctx));
        held = 1'b0;
      end else if (word == "check") begin
        if ($fscanf(
                fd, "%d %d %d %d %d %d", ctx, want_frozen, want_short, length, want_open, want_drop
            ) != 6)
          fail("bad check line");
        read_expected((length + 7) / 8, index);
        // Flags settle two cycles after the strobe, pulses one cycle after the beat
        @(posedge clk);
        #1;
        snap_open = open_pulses;
        snap_drop = drop_pulses;
        if (frozen[ctx] !== 1'(want_frozen) || short_flag[ctx] !== 1'(want_short))
          fail($sformatf(
               "ctx %0d flags frozen %0d short %0d, expected %0d %0d",
               ctx,
               frozen[ctx],
               short_flag[ctx],
               want_frozen,
               want_short
               ));
        if (snap_open != want_open || snap_drop != want_drop)
          fail($sformatf(
               "discards open %0d drop %0d at the strobe, expected %0d %0d",
               snap_open,
               snap_drop,
               want_open,
               want_drop
               ));
        job.ctx = 1'(ctx);
        job.first = 0;
        job.count = (length + TAIL < MAX_SB) ? length + TAIL : MAX_SB;
        if (written[ctx] !== BEAT_PTR_W'((length + 7) / 8))
          fail($sformatf(
               "ctx %0d written length %0d beats, expected %0d", ctx, written[ctx], (length + 7) / 8
               ));
        job.cancel = 0;
        job.valid = length;
        job.index = index;
        job.check_flag = 1'b0;
        read_queue.push_back(job);
        checks++;
      end else if (word == "follow") begin
        if ($fscanf(fd, "%d %d %d %d", ctx, first, count, cancel) != 4) fail("bad follow line");
        read_expected((count + 7) / 8, index);
        job.ctx = 1'(ctx);
        job.first = first;
        job.count = count;
        job.cancel = cancel;
        job.valid = count;
        job.index = index;
        job.check_flag = 1'b0;
        read_queue.push_back(job);
      end else if (word == "job") begin
        if ($fscanf(fd, "%d %d %d %d %d", ctx, first, count, want_incomplete, last_beat) != 5)
          fail("bad job line");
        read_expected((count + 7) / 8, index);
        job.ctx = 1'(ctx);
        job.first = first;
        job.count = count;
        job.cancel = 0;
        job.valid = count;
        job.index = index;
        job.check_flag = 1'b1;
        job.want_incomplete = (want_incomplete != 0);
        job.last_beat = last_beat;
        read_queue.push_back(job);
      end else if (word == "reset") begin
        drain_stream();
        wait_reads();
        @(negedge clk);
        rst_n = 1'b0;
        junk  = 1'b1;
        repeat (4) @(negedge clk);
        // Release just after an edge, so that a beat queued next is presented in
        // the first cycle after reset
        @(posedge clk);
        #1;
        junk = 1'b0;
        sb_tvalid = 1'b0;
        rst_n = 1'b1;
        held = 1'b0;
      end else if (word == "counts") begin
        if ($fscanf(fd, "%d %d", want_open, want_drop) != 2) fail("bad counts line");
        drain_stream();
        repeat (3) @(posedge clk);
        #1;
        if (open_pulses != want_open || drop_pulses != want_drop)
          fail($sformatf(
               "discards open %0d drop %0d, expected %0d %0d",
               open_pulses,
               drop_pulses,
               want_open,
               want_drop
               ));
      end else begin
        fail({"unknown scenario line ", word});
      end
    end
    wait_reads();
    $fclose(fd);
    $display(
        "scenario %s: %0d beats, %0d held, %0d slot checks, %0d reads (%0d INCOMPLETE checks), discards open %0d drop %0d",
        name, taken, holds_seen, checks, reads_done, flags_checked, open_pulses, drop_pulses);
    if (checks == 0) fail("no slot was checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
