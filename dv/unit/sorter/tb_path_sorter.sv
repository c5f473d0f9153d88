// Unit testbench of the path sorter
module tb_path_sorter;
  import cmr_tb_pkg::*;
  import cmr_pkg::*;

  localparam int unsigned NUM_CAND = 2 * LMAX;
  localparam int unsigned MAX_CASES = 8192;

  typedef struct {
    list_code_e                     list_code;
    logic [LMAX-1:0]                occupied;
    logic [NUM_CAND-1:0]            cand_valid;
    logic [LMAX-1:0][PM_W-1:0]      metric;
    logic [NUM_CAND-1:0][PEN_W-1:0] penalty;
    logic [LMAX-1:0]                surv_valid;
    logic [LMAX-1:0][CAND_W-1:0]    surv_cand;
    logic [LMAX-1:0][PM_W-1:0]      surv_metric;
    logic [CMET_W-1:0]              best_metric;
  } sort_case_t;

  logic                                       clk;
  logic                                       rst_n;
  logic                                       in_valid;
  list_code_e                                 list_code;
  logic            [    LMAX-1:0][  PM_W-1:0] metric;
  logic            [    LMAX-1:0]             occupied;
  logic            [NUM_CAND-1:0]             cand_valid;
  logic            [NUM_CAND-1:0][ PEN_W-1:0] penalty;
  logic            [    LMAX-1:0][SLOT_W-1:0] tag;
  logic                                       out_valid;
  logic            [    LMAX-1:0]             surv_valid;
  logic            [    LMAX-1:0][CAND_W-1:0] surv_cand;
  logic            [    LMAX-1:0][  PM_W-1:0] surv_metric;
  logic            [    LMAX-1:0][SLOT_W-1:0] surv_tag;
  logic            [  CMET_W-1:0]             best_metric;

  sort_case_t                                 cases             [MAX_CASES];
  logic            [    LMAX-1:0][SLOT_W-1:0] case_tag          [MAX_CASES];
  int unsigned                                num_cases;
  int unsigned                                pending_index     [        $];
  longint unsigned                            pending_cycle     [        $];
  longint unsigned                            cycle;
  int unsigned                                checked;
  int unsigned                                errors;
  int unsigned                                latency_min;
  int unsigned                                latency_max;
  longint unsigned                            first_issue_cycle;
  longint unsigned                            last_output_cycle;
  longint unsigned                            last_issue_cycle;
  longint unsigned                            watchdog_limit;
  int unsigned                                in_index;
  int unsigned                                dropped;

  string                                      build_dir;
  string                                      case_name;
  int unsigned                                seed;
  int unsigned                                max_gap;
  bit                                         mid_reset;

  cmr_path_sorter u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (in_valid),
      .i_list_code  (list_code),
      .i_metric     (metric),
      .i_occupied   (occupied),
      .i_cand_valid (cand_valid),
      .i_penalty    (penalty),
      .i_tag        (tag),
      .o_valid      (out_valid),
      .o_surv_valid (surv_valid),
      .o_surv_cand  (surv_cand),
      .o_surv_metric(surv_metric),
      .o_surv_tag   (surv_tag),
      .o_best_metric(best_metric)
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

  // Case file reader
  task automatic load_cases(input string path);
    int fd;
    int count;
    int unsigned value;
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    if ($fscanf(fd, "%h", num_cases) != 1) fail("case count missing");
    if (num_cases > MAX_CASES) fail("too many cases");
    for (int i = 0; i < num_cases; i++) begin
      count = 0;
      count += $fscanf(fd, "%h", value);
      cases[i].list_code = list_code_e'(value[2:0]);
      count += $fscanf(fd, "%h", value);
      cases[i].occupied = value[LMAX-1:0];
      count += $fscanf(fd, "%h", value);
      cases[i].cand_valid = value[NUM_CAND-1:0];
      for (int s = 0; s < LMAX; s++) begin
        count += $fscanf(fd, "%h", value);
        cases[i].metric[s] = value[PM_W-1:0];
      end
      for (int c = 0; c < NUM_CAND; c++) begin
        count += $fscanf(fd, "%h", value);
        cases[i].penalty[c] = value[PEN_W-1:0];
      end
      count += $fscanf(fd, "%h", value);
      cases[i].surv_valid = value[LMAX-1:0];
      for (int r = 0; r < LMAX; r++) begin
        count += $fscanf(fd, "%h", value);
        cases[i].surv_cand[r] = value[CAND_W-1:0];
      end
      for (int r = 0; r < LMAX; r++) begin
        count += $fscanf(fd, "%h", value);
        cases[i].surv_metric[r] = value[PM_W-1:0];
      end
      count += $fscanf(fd, "%h", value);
      cases[i].best_metric = value[CMET_W-1:0];
      if (count != 4 + 2 * LMAX + NUM_CAND + LMAX + 1) begin
        fail($sformatf("case %0d is incomplete in %s", i, path));
      end
    end
    $fclose(fd);
  endtask

  // Driver
  task automatic drive_idle();
    in_valid <= 1'b0;
    list_code <= list_code_e'($urandom());
    metric <= {LMAX{12'($urandom())}};
    occupied <= LMAX'($urandom());
    cand_valid <= NUM_CAND'($urandom());
    penalty <= {NUM_CAND{16'($urandom())}};
    tag <= (LMAX * SLOT_W)'({$urandom(), $urandom()});
  endtask

  task automatic drive_case(input int unsigned index);
    in_valid <= 1'b1;
    list_code <= cases[index].list_code;
    metric <= cases[index].metric;
    occupied <= cases[index].occupied;
    cand_valid <= cases[index].cand_valid;
    penalty <= cases[index].penalty;
    // Tags are random, and each survivor must carry the one of its parent slot
    for (int s = 0; s < LMAX; s++) case_tag[index][s] = SLOT_W'($urandom());
    tag <= case_tag[index];
    in_index <= index;
  endtask

  task automatic pulse_reset(input int unsigned length);
    rst_n <= 1'b0;
    drive_idle();
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Monitor and checker. A reset drops every decision still in the pipeline.
  always @(posedge clk) begin
    if (!rst_n) begin
      dropped += pending_index.size();
      pending_index.delete();
      pending_cycle.delete();
    end else begin
      if (out_valid) check_output();
      if (in_valid) begin
        pending_index.push_back(in_index);
        pending_cycle.push_back(cycle);
        if (first_issue_cycle == 0) first_issue_cycle = cycle;
        last_issue_cycle = cycle;
      end
    end
  end

  task automatic check_output();
    int unsigned index;
    int unsigned latency;
    if (pending_index.size() == 0) fail("output without a pending decision");
    index   = pending_index.pop_front();
    latency = int'(cycle - pending_cycle.pop_front());
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    last_output_cycle = cycle;
    if (surv_valid !== cases[index].surv_valid) begin
      $display("case %0d: survivor flags %b, expected %b", index, surv_valid,
               cases[index].surv_valid);
      errors++;
    end
    for (int r = 0; r < LMAX; r++) begin
      if (cases[index].surv_valid[r]) begin
        if (surv_cand[r] !== cases[index].surv_cand[r]) begin
          $display("case %0d: survivor %0d candidate %0d, expected %0d", index, r, surv_cand[r],
                   cases[index].surv_cand[r]);
          errors++;
        end
        if (surv_tag[r] !== case_tag[index][cases[index].surv_cand[r][CAND_W-1:1]]) begin
          $display("case %0d: survivor %0d tag %0d, expected %0d", index, r, surv_tag[r],
                   case_tag[index][cases[index].surv_cand[r][CAND_W-1:1]]);
          errors++;
        end
        if (surv_metric[r] !== cases[index].surv_metric[r]) begin
          $display("case %0d: survivor %0d metric %0d, expected %0d", index, r, surv_metric[r],
                   cases[index].surv_metric[r]);
          errors++;
        end
      end
    end
    // Absent survivors and the best metric of an empty sort read zero, as in
    // the release with eight slots
    for (int r = 0; r < LMAX; r++) begin
      if (!cases[index].surv_valid[r] && (surv_cand[r] !== '0 || surv_metric[r] !== '0 ||
                                          surv_tag[r] !== '0)) begin
        $display("case %0d: absent survivor %0d reads candidate %0d, metric %0d, tag %0d", index,
                 r, surv_cand[r], surv_metric[r], surv_tag[r]);
        errors++;
      end
    end
    if (best_metric !== cases[index].best_metric) begin
      $display("case %0d: best metric %0d, expected %0d", index, best_metric,
               cases[index].best_metric);
      errors++;
    end
    checked++;
    if (errors > 10) fail("too many mismatches");
  endtask

  initial begin
    int unsigned gap;
    int unsigned reset_at;
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/sorter";
    if (!$value$plusargs("cases=%s", case_name)) fail("no +cases given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", max_gap)) max_gap = 0;
    if (!$value$plusargs("mid_reset=%d", mid_reset)) mid_reset = 0;
    void'($urandom(seed));
    load_cases({build_dir, "/cases/", case_name, ".txt"});
    watchdog_limit = 20 * num_cases + 1000;
    cycle = 0;
    checked = 0;
    errors = 0;
    latency_min = '1;
    latency_max = 0;
    first_issue_cycle = 0;
    reset_at = mid_reset ? num_cases / 2 : num_cases + 1;
    dropped = 0;

    rst_n <= 1'b0;
    drive_idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned i = 0; i < num_cases; i++) begin
      if (i == reset_at) begin
        // Reset with decisions in both stages, then a decision in the first cycle after it
        @(posedge clk);
        pulse_reset(3);
      end else begin
        gap = (max_gap == 0) ? 0 : $urandom_range(max_gap);
        repeat (gap) begin
          @(posedge clk);
          drive_idle();
        end
        @(posedge clk);
      end
      drive_case(i);
    end
    @(posedge clk);
    drive_idle();
    repeat (4) @(posedge clk);

    if (pending_index.size() != 0) fail("decisions left without output");
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (checked + dropped != num_cases) begin
      fail($sformatf("%0d outputs checked and %0d dropped of %0d", checked, dropped, num_cases));
    end
    if (mid_reset && (dropped == 0 || dropped > 2)) begin
      fail($sformatf("%0d decisions dropped by the reset", dropped));
    end
    if (latency_min != 2 || latency_max != 2) begin
      fail($sformatf("latency %0d to %0d cycles", latency_min, latency_max));
    end
    $display("sorter %s: %0d decisions checked, latency %0d cycles", case_name, checked,
             latency_max);
    if (max_gap == 0 && !mid_reset) begin
      $display("sorter %s: throughput %0d decisions accepted in %0d cycles", case_name, checked,
               last_issue_cycle - first_issue_cycle + 1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
