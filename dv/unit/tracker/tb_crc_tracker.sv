// Unit testbench of the CRC tracker
module tb_crc_tracker;
  import cmr_tb_pkg::*;
  import cmr_pkg::*;

  localparam int unsigned MAX_EVENTS = 256;

  typedef struct {
    logic [LMAX-1:0][SLOT_W-1:0]      parent;
    logic [LMAX-1:0]                  occupied;
    k_len_t                           k0;
    logic [5:0]                       nbits;
    logic [LMAX-1:0][SPECIAL_MAX-1:0] bits;
    logic [LMAX-1:0]                  alive;
    rnti_mask_t [LMAX-1:0]            mask;
  } crc_event_t;

  logic                                            clk;
  logic                                            rst_n;
  logic                                            start;
  logic            [   CRC_W-1:0]                  crc_init;
  rnti_mask_t                                      rnti_mask;
  rnti_t           [NUM_RNTI-1:0]                  rnti;
  pay_len_t                                        a_len;
  logic                                            ev_valid;
  logic                                            ev_ready;
  logic            [    LMAX-1:0][     SLOT_W-1:0] ev_parent;
  logic            [    LMAX-1:0]                  ev_occupied;
  k_len_t                                          ev_k0;
  logic            [         5:0]                  ev_nbits;
  logic            [    LMAX-1:0][SPECIAL_MAX-1:0] ev_bits;
  logic            [   K_MAX-1:0][      CRC_W-1:0] crc_col;
  logic            [   K_MAX-1:0][            7:0] pi;
  logic                                            idle;
  logic            [    LMAX-1:0]                  alive;
  rnti_mask_t      [    LMAX-1:0]                  mask;
  logic                                            any_alive;

  crc_event_t                                      events           [MAX_EVENTS];
  int unsigned                                     num_events;
  int unsigned                                     accepted;
  int unsigned                                     last_checked;
  int unsigned                                     checks;
  int unsigned                                     errors;
  int unsigned                                     stalls;
  longint unsigned                                 cycle;
  longint unsigned                                 watchdog_limit;
  longint unsigned                                 first_push_cycle;
  longint unsigned                                 last_push_cycle;
  longint unsigned                                 idle_cycle;
  longint unsigned                                 rate_events;
  longint unsigned                                 rate_cycles;
  longint unsigned                                 lag_max;

  string                                           build_dir;
  string                                           case_name;
  int unsigned                                     seed;
  int unsigned                                     max_gap;
  bit                                              wait_idle;
  bit                                              mid_reset;
  bit                                              mid_start;
  bit                                              expect_stalls;
  int                                              fd;

  cmr_crc_tracker u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_crc_init   (crc_init),
      .i_rnti_mask  (rnti_mask),
      .i_rnti       (rnti),
      .i_a          (a_len),
      .i_ev_valid   (ev_valid),
      .o_ev_ready   (ev_ready),
      .i_ev_parent  (ev_parent),
      .i_ev_occupied(ev_occupied),
      .i_ev_k0      (ev_k0),
      .i_ev_nbits   (ev_nbits),
      .i_ev_bits    (ev_bits),
      .i_crc_col    (crc_col),
      .i_pi         (pi),
      .o_idle       (idle),
      .o_alive      (alive),
      .o_mask       (mask),
      .o_any_alive  (any_alive)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Job reader: header, tables, then events with the state expected after each
  task automatic load_job();
    int count;
    int unsigned value;
    int unsigned k;
    count = 0;
    count += $fscanf(fd, "%h", num_events);
    count += $fscanf(fd, "%h", value);
    a_len = pay_len_t'(value);
    count += $fscanf(fd, "%h", value);
    crc_init = value[CRC_W-1:0];
    count += $fscanf(fd, "%h", value);
    rnti_mask = value[NUM_RNTI-1:0];
    for (int h = 0; h < NUM_RNTI; h++) begin
      count += $fscanf(fd, "%h", value);
      rnti[h] = value[RNTI_W-1:0];
    end
    count += $fscanf(fd, "%h", k);
    if (count != 5 + NUM_RNTI) fail("job header incomplete");
    if (num_events > MAX_EVENTS || k > K_MAX) fail("job too large");
    // Entries past K are never read, so they hold noise
    for (int i = 0; i < K_MAX; i++) begin
      crc_col[i] = CRC_W'($urandom());
      pi[i] = 8'($urandom());
    end
    for (int i = 0; i < k; i++) begin
      count = $fscanf(fd, "%h", value);
      pi[i] = value[7:0];
      count += $fscanf(fd, "%h", value);
      crc_col[i] = value[CRC_W-1:0];
      if (count != 2) fail("table incomplete");
    end
    for (int e = 0; e < num_events; e++) begin
      count = 0;
      for (int r = 0; r < LMAX; r++) begin
        count += $fscanf(fd, "%h", value);
        events[e].parent[r] = value[SLOT_W-1:0];
      end
      count += $fscanf(fd, "%h", value);
      events[e].occupied = value[LMAX-1:0];
      count += $fscanf(fd, "%h", value);
      events[e].k0 = k_len_t'(value);
      count += $fscanf(fd, "%h", value);
      events[e].nbits = value[5:0];
      for (int r = 0; r < LMAX; r++) begin
        count += $fscanf(fd, "%h", value);
        events[e].bits[r] = value;
      end
      count += $fscanf(fd, "%h", value);
      events[e].alive = value[LMAX-1:0];
      for (int r = 0; r < LMAX; r++) begin
        count += $fscanf(fd, "%h", value);
        events[e].mask[r] = value[NUM_RNTI-1:0];
      end
      if (count != 3 * LMAX + 4) fail($sformatf("event %0d incomplete", e));
    end
  endtask

  // Event driver
  task automatic drive_no_event();
    ev_valid = 1'b0;
    ev_parent = {LMAX{SLOT_W'($urandom())}};
    ev_occupied = LMAX'($urandom());
    ev_k0 = k_len_t'($urandom());
    ev_nbits = 6'($urandom());
  endtask

  // Inputs change on the falling edge, with blocking assignments, and every task starts
  // and ends on one. The ready seen there is the one the next rising edge samples,
  // because it comes from a flop.
  task automatic send_event(input int unsigned index);
    ev_valid = 1'b1;
    ev_parent = events[index].parent;
    ev_occupied = events[index].occupied;
    ev_k0 = events[index].k0;
    ev_nbits = events[index].nbits;
    ev_bits = events[index].bits;
    while (!ev_ready) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    drive_no_event();
  endtask

  task automatic start_job();
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  task automatic wait_for_idle();
    do begin
      @(negedge clk);
    end while (!(idle && last_checked == accepted));
  endtask

  task automatic pulse_reset(input int unsigned length);
    rst_n = 1'b0;
    drive_no_event();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Monitor and checker. Whenever the tracker is idle, its state must be the
  // state after the last accepted event.
  always @(posedge clk) begin
    if (!rst_n || start) begin
      accepted <= 0;
      last_checked <= 0;
    end else begin
      if (idle && accepted != last_checked) begin
        check_state(accepted - 1);
        last_checked <= accepted;
        if (accepted == num_events && idle_cycle == 0) idle_cycle = cycle;
      end
      if (ev_valid && ev_ready) begin
        accepted <= accepted + 1;
        if (first_push_cycle == 0) first_push_cycle = cycle;
        last_push_cycle = cycle;
      end
      if (ev_valid && !ev_ready) stalls++;
    end
  end

  task automatic check_state(input int unsigned index);
    checks++;
    if (alive !== events[index].alive) begin
      $display("event %0d: alive %b, expected %b", index, alive, events[index].alive);
      errors++;
    end
    for (int r = 0; r < LMAX; r++) begin
      if (events[index].occupied[r] && (mask[r] !== events[index].mask[r])) begin
        $display("event %0d: slot %0d mask %h, expected %h", index, r, mask[r],
                 events[index].mask[r]);
        errors++;
      end
    end
    if (any_alive !== (|events[index].alive)) begin
      $display("event %0d: any alive %b", index, any_alive);
      errors++;
    end
    if (errors > 10) fail("too many mismatches");
  endtask

  // Cut 1 resets the tracker half way through the job and cut 2 starts a new job
  // there. Either way the job is then run again from its start.
  task automatic run_job(input int unsigned cut);
    int unsigned gap;
    start_job();
    first_push_cycle = 0;
    idle_cycle = 0;
    for (int unsigned e = 0; e < num_events; e++) begin
      if (cut != 0 && e == num_events / 2) begin
        if (cut == 1) pulse_reset(3);
        return;
      end
      gap = (max_gap == 0) ? 0 : $urandom_range(max_gap);
      repeat (gap) @(negedge clk);
      send_event(e);
      if (wait_idle) wait_for_idle();
    end
    wait_for_idle();
    if (last_checked != num_events) fail("final state not checked");
    if (num_events != 0) begin
      rate_events += longint'(num_events);
      rate_cycles += last_push_cycle - first_push_cycle + 1;
      if (idle_cycle - last_push_cycle > lag_max) lag_max = idle_cycle - last_push_cycle;
    end
  endtask

  initial begin
    int unsigned num_jobs;
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/tracker";
    if (!$value$plusargs("cases=%s", case_name)) fail("no +cases given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", max_gap)) max_gap = 0;
    if (!$value$plusargs("wait_idle=%d", wait_idle)) wait_idle = 0;
    if (!$value$plusargs("mid_reset=%d", mid_reset)) mid_reset = 0;
    if (!$value$plusargs("mid_start=%d", mid_start)) mid_start = 0;
    if (!$value$plusargs("expect_stalls=%d", expect_stalls)) expect_stalls = 0;
    void'($urandom(seed));
    fd = $fopen({build_dir, "/cases/", case_name, ".txt"}, "r");
    if (fd == 0) fail("cannot open the case file");
    if ($fscanf(fd, "%h", num_jobs) != 1) fail("job count missing");
    watchdog_limit = 400000;
    cycle = 0;
    checks = 0;
    errors = 0;
    stalls = 0;
    rate_events = 0;
    rate_cycles = 0;
    lag_max = 0;
    num_events = 0;

    rst_n = 1'b0;
    start = 1'b0;
    drive_no_event();
    ev_bits = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned j = 0; j < num_jobs; j++) begin
      load_job();
      if (mid_reset && j == 1) run_job(1);
      if (mid_start && j == 1) run_job(2);
      run_job(0);
    end
    $fclose(fd);

    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (checks == 0) fail("nothing checked");
    if (expect_stalls && stalls == 0) fail("the event queue never filled");
    $display("tracker %s: %0d jobs, %0d state checks, %0d stalled cycles", case_name, num_jobs,
             checks, stalls);
    if (max_gap == 0 && !wait_idle && !mid_reset && !mid_start) begin
      $display("tracker %s: %0d events accepted in %0d cycles (%0.3f per cycle)", case_name,
               rate_events, rate_cycles, real'(rate_events) / real'(rate_cycles));
      $display("tracker %s: idle at most %0d cycles after the last event", case_name, lag_max);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
