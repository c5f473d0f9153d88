// Unit testbench of the result unit
module tb_result;
  import cmr_tb_pkg::*;
  import cmr_pkg::*;

  localparam int unsigned PI_TABLE_W = K_MAX * 8;
  localparam int unsigned CFG_W = $bits(slot_cfg_t);
  localparam int unsigned OVR_W = $bits(overrun_t);
  localparam int unsigned PBCH_BUF_W = $bits(pbch_buf_t);
  localparam int unsigned OVERRUN_LATE_BEATS = 7;

  // Context setup before a slot: configuration, overrun entry, written length
  typedef enum int unsigned {
    SETUP_CFG,
    SETUP_OVERRUN,
    SETUP_WRITTEN
  } setup_kind_e;

  typedef struct {
    int unsigned before_token;
    setup_kind_e kind;
    int unsigned ctx;
    logic [CFG_W-1:0] value;
  } setup_t;

  logic clk;
  logic rst_n;

  // Ports of the selected build
  logic close_valid;
  logic close_ready;
  close_t close_token;
  logic core_valid;
  logic core_ready;
  core_res_t core_res;
  logic [1:0][K_MAX-1:0][7:0] pi;
  pbch_buf_t [1:0] pbch_buf;
  logic cc_release;
  logic [1:0] ctx_aborted;
  slot_cfg_t [1:0] ctx_cfg;
  overrun_t [1:0] overrun;
  logic [1:0] ctx_free;
  logic [1:0][BEAT_PTR_W-1:0] sb_written;
  logic verdict_valid;
  verdict_rel_t verdict;
  logic res_tvalid;
  logic res_tready;
  logic [RES_W-1:0] res_tdata;
  logic res_tlast;
  event_t events;

  // Both builds see the same inputs, and the one not selected is held in reset
  bit uci_build;
  logic phone_rst_n;
  logic base_rst_n;
  close_dec_t close_dec;
  logic [1:0] close_ready_of;
  logic [1:0] core_ready_of;
  logic [1:0] cc_release_of;
  logic [1:0][1:0] ctx_free_of;
  logic [1:0] res_tvalid_of;
  logic [1:0][RES_W-1:0] res_tdata_of;
  logic [1:0] res_tlast_of;
  event_t [1:0] events_of;

  // Scenario
  close_t token_q[$];
  core_res_t core_q[$];
  int unsigned core_token[$];
  int unsigned core_setups[$];
  int unsigned core_need[$];
  int unsigned core_decode[$];
  verdict_rel_t verdict_q[$];
  int unsigned verdict_releases[$];
  int verdict_after[$];
  logic decode_buf[$];
  logic [PI_TABLE_W-1:0] pi_q[$];
  pbch_buf_t pbch_q[$];
  setup_t setup_q[$];
  int abort_at[int unsigned];
  logic [RES_W-1:0] exp_data[$];
  bit exp_last[$];
  int unsigned num_slots;
  int unsigned exp_records;
  int unsigned exp_dcis;
  int unsigned exp_summaries;
  int unsigned exp_core;
  int unsigned exp_pbchs;
  int unsigned exp_ucis;
  int unsigned exp_decodes;
  int unsigned exp_verdicts;
  int unsigned exp_screened;

  // Progress
  longint unsigned cycle;
  longint unsigned max_cycles;
  int unsigned tokens_taken;
  int unsigned tokens_presented;
  int unsigned setups_done;
  int unsigned core_taken;
  int unsigned core_presented;
  int unsigned verdicts_presented;
  int unsigned unstarted_presented;
  int unsigned beats_seen;
  int unsigned releases;
  int unsigned frees;
  int unsigned records_seen;
  int unsigned dcis_seen;
  int unsigned summaries_seen;
  int unsigned pbchs_seen;
  int unsigned ucis_seen;
  int unsigned errors;
  longint unsigned present_cycle[$];
  longint unsigned first_last_cycle;

  // Options
  string build_dir;
  string scenario;
  int unsigned ready_pct;
  int unsigned token_gap_pct;
  int unsigned core_gap_pct;
  int unsigned latency_max;
  bit mid_reset;
  int unsigned reset_cycle;
  bit in_restart;
  int unsigned uci_wait_min;
  int unsigned uci_wait_cycles;
  int unsigned verdict_gap_pct;
  bit early_core;

  assign close_dec = close_decode(
      close_token.kind,
      close_token.status,
      close_token.job.ctx,
      close_token.job.pbch,
      close_token.job.a,
      close_token.job.uci
  );
  assign phone_rst_n = rst_n && !uci_build;
  assign base_rst_n = rst_n && uci_build;

  cmr_result u_dut (
      .i_clk(clk),
      .i_rst_n(phone_rst_n),
      .i_close_valid(close_valid),
      .o_close_ready(close_ready_of[0]),
      .i_close(close_token),
      .i_close_dec(close_dec),
      .i_core_valid(core_valid),
      .o_core_ready(core_ready_of[0]),
      .i_core_res(core_res),
      .i_pi(pi),
      .i_pbch(pbch_buf),
      .o_cc_release(cc_release_of[0]),
      .i_ctx_aborted(ctx_aborted),
      .i_ctx_cfg(ctx_cfg),
      .i_overrun(overrun),
      .o_ctx_free(ctx_free_of[0]),
      .i_sb_written(sb_written),
      .i_verdict_valid(verdict_valid),
      .i_verdict(verdict),
      .o_res_tvalid(res_tvalid_of[0]),
      .i_res_tready(res_tready),
      .o_res_tdata(res_tdata_of[0]),
      .o_res_tlast(res_tlast_of[0]),
      .o_events(events_of[0])
  );

  cmr_result #(
      .UCI_EN(1'b1)
  ) u_base (
      .i_clk(clk),
      .i_rst_n(base_rst_n),
      .i_close_valid(close_valid),
      .o_close_ready(close_ready_of[1]),
      .i_close(close_token),
      .i_close_dec(close_dec),
      .i_core_valid(core_valid),
      .o_core_ready(core_ready_of[1]),
      .i_core_res(core_res),
      .i_pi(pi),
      .i_pbch(pbch_buf),
      .o_cc_release(cc_release_of[1]),
      .i_ctx_aborted(ctx_aborted),
      .i_ctx_cfg(ctx_cfg),
      .i_overrun(overrun),
      .o_ctx_free(ctx_free_of[1]),
      .i_sb_written(sb_written),
      .i_verdict_valid(verdict_valid),
      .i_verdict(verdict),
      .o_res_tvalid(res_tvalid_of[1]),
      .i_res_tready(res_tready),
      .o_res_tdata(res_tdata_of[1]),
      .o_res_tlast(res_tlast_of[1]),
      .o_events(events_of[1])
  );

  assign close_ready = close_ready_of[uci_build];
  assign core_ready = core_ready_of[uci_build];
  assign cc_release = cc_release_of[uci_build];
  assign ctx_free = ctx_free_of[uci_build];
  assign res_tvalid = res_tvalid_of[uci_build];
  assign res_tdata = res_tdata_of[uci_build];
  assign res_tlast = res_tlast_of[uci_build];
  assign events = events_of[uci_build];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Scenario file, see gen_cases.py
  task automatic load_scenario(string path);
    int fd;
    string line;
    int widths[7];
    int unsigned ctx;
    int unsigned index;
    logic [$bits(close_t)-1:0] close_bits;
    logic [$bits(core_res_t)-1:0] core_bits;
    logic [PI_TABLE_W-1:0] pi_bits;
    logic [PBCH_BUF_W-1:0] pbch_bits;
    logic [CFG_W-1:0] value;
    setup_t setup;
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    while ($fgets(
        line, fd
    ) > 0) begin
      case (line.getc(
          0
      ))
        "W": begin
          void'($sscanf(
              line,
              "W %d %d %d %d %d %d %d",
              widths[0],
              widths[1],
              widths[2],
              widths[3],
              widths[4],
              widths[5],
              widths[6]
          ));
          if (widths[0] != $bits(
                  close_t
              ) || widths[1] != $bits(
                  core_res_t
              ) || widths[2] != CFG_W || widths[3] != OVR_W || widths[4] != PI_TABLE_W ||
                  widths[5] != PBCH_BUF_W || widths[6] != $bits(
                  verdict_rel_t
              )) begin
            fail("scenario widths do not match the package types");
          end
        end
        "N": begin
          void'($sscanf(
              line,
              "N %d %d %d %d %d %d %d %d %d %d",
              index,
              exp_records,
              exp_dcis,
              exp_summaries,
              exp_core,
              exp_pbchs,
              exp_ucis,
              exp_decodes,
              exp_verdicts,
              exp_screened
          ));
        end
        "G", "O", "L": begin
          value = '0;
          if (line.getc(0) == "G") begin
            void'($sscanf(line, "G %d %h", ctx, value));
            setup.kind = SETUP_CFG;
          end else if (line.getc(0) == "O") begin
            void'($sscanf(line, "O %d %h", ctx, value));
            setup.kind = SETUP_OVERRUN;
          end else begin
            void'($sscanf(line, "L %d %d", ctx, value));
            setup.kind = SETUP_WRITTEN;
          end
          setup.before_token = token_q.size();
          setup.ctx = ctx;
          setup.value = value;
          setup_q.push_back(setup);
          if (setup.kind == SETUP_CFG) num_slots++;
        end
        "T": begin
          void'($sscanf(line, "T %h", close_bits));
          token_q.push_back(close_t'(close_bits));
          if (token_q[token_q.size()-1].kind == CLOSE_DECODE) begin
            decode_buf.push_back(token_q[token_q.size()-1].job.buf_sel);
          end
        end
        "R": begin
          void'($sscanf(line, "R %h %h %h", core_bits, pi_bits, pbch_bits));
          core_q.push_back(core_res_t'(core_bits));
          core_token.push_back(token_q.size() - 1);
          core_setups.push_back(setup_q.size());
          core_need.push_back(0);
          core_decode.push_back(decode_buf.size() - 1);
          pi_q.push_back(pi_bits);
          pbch_q.push_back(pbch_buf_t'(pbch_bits));
        end
        "Q": begin
          void'($sscanf(line, "Q %d", index));
          core_need[core_need.size()-1] = index;
        end
        "V": begin
          int after;
          logic [$bits(verdict_rel_t)-1:0] verdict_bits;
          void'($sscanf(line, "V %d %d %h", index, after, verdict_bits));
          verdict_releases.push_back(index);
          verdict_after.push_back(after);
          verdict_q.push_back(verdict_rel_t'(verdict_bits));
        end
        "A": begin
          void'($sscanf(line, "A %d %d", ctx, index));
          abort_at[index] = int'(ctx);
        end
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  task automatic load_expected(string path);
    int fd;
    int unsigned last;
    logic [RES_W-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    while ($fscanf(
        fd, "%d %h", last, data
    ) == 2) begin
      exp_last.push_back(last != 0);
      exp_data.push_back(data);
    end
    $fclose(fd);
  endtask

  function automatic logic [PI_TABLE_W-1:0] random_table();
    logic [PI_TABLE_W-1:0] table_bits;
    for (int w = 0; w < PI_TABLE_W / 32; w++) table_bits[w*32+:32] = $urandom;
    return table_bits;
  endfunction

  function automatic pbch_buf_t random_pbch();
    logic [PBCH_BUF_W-1:0] buf_bits;
    for (int w = 0; w < (PBCH_BUF_W + 31) / 32; w++) buf_bits[w*32+:32] = $urandom;
    return pbch_buf_t'(buf_bits);
  endfunction

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail("watchdog");
  end

  // Close tokens, with the context setup that goes before each slot
  always @(posedge clk) begin
    automatic bit taken = close_valid && close_ready;
    automatic int unsigned next;
    if (!rst_n) begin
      close_valid <= 1'b0;
    end else begin
      if (taken) begin
        if (abort_at.exists(tokens_taken)) ctx_aborted[abort_at[tokens_taken]] <= 1'b1;
        // The scheduler may still add discarded beats to an entry after its summary
        if ((close_token.kind == CLOSE_SUMMARY) && overrun[close_token.ctx].pending) begin
          overrun[close_token.ctx].beats <= overrun[close_token.ctx].beats + OVERRUN_LATE_BEATS;
        end
        tokens_taken <= tokens_taken + 1;
        close_valid  <= 1'b0;
      end
      next = tokens_taken + int'(taken);
      if ((!close_valid || taken) && (setups_done < setup_q.size()) &&
          (setup_q[setups_done].before_token == next) && (tokens_taken == next)) begin
        case (setup_q[setups_done].kind)
          SETUP_OVERRUN: begin
            overrun[setup_q[setups_done].ctx] <= overrun_t'(setup_q[setups_done].value[OVR_W-1:0]);
          end
          SETUP_WRITTEN: begin
            sb_written[setup_q[setups_done].ctx] <= BEAT_PTR_W'(setup_q[setups_done].value);
          end
          default: ctx_cfg[setup_q[setups_done].ctx] <= slot_cfg_t'(setup_q[setups_done].value);
        endcase
        setups_done <= setups_done + 1;
      end else if ((!close_valid || taken) && (next < token_q.size()) &&
                   !((setups_done < setup_q.size()) &&
                     (setup_q[setups_done].before_token == next)) &&
                   ($urandom_range(
              99
          ) >= token_gap_pct)) begin
        close_token <= token_q[next];
        close_valid <= 1'b1;
        tokens_presented <= next + 1;
      end
    end
  end

  // Core results, each with its pi table and PBCH part in the buffer it names
  always @(posedge clk) begin
    automatic bit taken = core_valid && core_ready;
    automatic int unsigned next;
    if (!rst_n) begin
      core_valid <= 1'b0;
    end else begin
      if (taken) begin
        core_taken <= core_taken + 1;
        core_valid <= 1'b0;
      end
      next = core_taken + int'(taken);
      // A core result never comes before its slot has been opened, nor before the
      // verdicts that it must follow. With early_core it may come before its
      // token reaches the head, once the job two decode tokens back has released
      // the table set that it writes.
      if ((!core_valid || taken) && (next < core_q.size()) && (core_presented == next) &&
          (early_core ? ((setups_done >= core_setups[next]) && (releases + 1 >= core_decode[next])) :
           (tokens_presented > core_token[next]))
          && (verdicts_presented >= core_need[next]) && ($urandom_range(
              99
          ) >= core_gap_pct)) begin
        core_res <= core_q[next];
        pi[core_q[next].job.buf_sel] <= pi_q[next];
        pbch_buf[core_q[next].job.buf_sel] <= pbch_q[next];
        core_valid <= 1'b1;
        present_cycle.push_back(cycle);
        core_presented <= core_presented + 1;
      end
    end
  end

  // Screen verdicts in order, each once the table set of the job two decode
  // tokens back has been released and, where the case says so, once its job's
  // core result has been taken
  always @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid <= 1'b0;
    end else begin
      verdict_valid <= 1'b0;
      if ((verdicts_presented < verdict_q.size()) &&
          (releases >= verdict_releases[verdicts_presented]) &&
          ((verdict_after[verdicts_presented] < 0) ||
           (core_taken > verdict_after[verdicts_presented])) &&
          ($urandom_range(
              99
          ) >= verdict_gap_pct)) begin
        verdict <= verdict_q[verdicts_presented];
        verdict_valid <= 1'b1;
        if (!verdict_q[verdicts_presented].core_res) unstarted_presented <= unstarted_presented + 1;
        verdicts_presented <= verdicts_presented + 1;
      end
    end
  end

  // Code tables are scrambled once released, one release per decode token
  always @(posedge clk) begin
    if (rst_n && cc_release) begin
      if (releases >= core_taken + unstarted_presented) begin
        fail("o_cc_release without a core result or a verdict of a job the core never started");
      end
      pi[decode_buf[releases]] <= random_table();
      pbch_buf[decode_buf[releases]] <= random_pbch();
      releases <= releases + 1;
    end
  end

  // Context release clears the abort flag and the overrun entry
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < 2; c++) begin
        if (ctx_free[c]) begin
          ctx_aborted[c] <= 1'b0;
          overrun[c] <= '0;
          frees <= frees + 1;
        end
      end
    end
  end

  // Sink with random backpressure
  always @(posedge clk) begin
    if (rst_n && res_tvalid && res_tready) begin
      if (beats_seen >= exp_data.size()) begin
        fail($sformatf("unexpected beat %h", res_tdata));
      end else if ((res_tdata !== exp_data[beats_seen]) ||
                   (res_tlast !== exp_last[beats_seen])) begin
        $display("beat %0d: got last %0b data %h, expected last %0b data %h", beats_seen,
                 res_tlast, res_tdata, exp_last[beats_seen], exp_data[beats_seen]);
        errors++;
        if (errors > 10) fail("too many mismatches");
      end
      if (res_tlast && (first_last_cycle == 0)) first_last_cycle = cycle;
      beats_seen <= beats_seen + 1;
    end
    if (rst_n && events.record) records_seen <= records_seen + 1;
    if (rst_n && events.dci) dcis_seen <= dcis_seen + 1;
    if (rst_n && events.summary) summaries_seen <= summaries_seen + 1;
    if (rst_n && events.pbch) pbchs_seen <= pbchs_seen + 1;
    if (rst_n && events.uci) ucis_seen <= ucis_seen + 1;
    res_tready <= ($urandom_range(99) < ready_pct);
  end

  // Deepest FIFO fill, to show that backpressure reached it
  int unsigned fill_max;
  int unsigned fill_now;
  always @(posedge clk) begin
    fill_now = uci_build ? int'(u_base.u_fifo.count_r) : int'(u_dut.u_fifo.count_r);
    if (rst_n && (fill_now > fill_max)) fill_max = fill_now;
  end

  // Cycles in which a five-beat UCI record waits for room in the FIFO
  always @(posedge clk) begin
    if (base_rst_n && u_base.rec_valid && u_base.is_uci && !u_base.fire &&
        (int'(u_base.rec_count) == REC_MAX_BEATS)) begin
      uci_wait_cycles++;
    end
  end

  // Stream rules seen from the sink
  logic prev_stall;
  logic [RES_W:0] prev_beat;
  always @(posedge clk) begin
    if (rst_n && prev_stall && (!res_tvalid || ({res_tlast, res_tdata} !== prev_beat))) begin
      fail("result beat changed while stalled");
    end
    prev_stall <= rst_n && res_tvalid && !res_tready;
    prev_beat  <= {res_tlast, res_tdata};
    if (!rst_n && res_tvalid) fail("o_res_tvalid high in reset");
  end

  task automatic clear_progress();
    tokens_taken = 0;
    tokens_presented = 0;
    setups_done = 0;
    core_taken = 0;
    core_presented = 0;
    verdicts_presented = 0;
    unstarted_presented = 0;
    beats_seen = 0;
    releases = 0;
    frees = 0;
    records_seen = 0;
    dcis_seen = 0;
    summaries_seen = 0;
    pbchs_seen = 0;
    ucis_seen = 0;
    errors = 0;
    present_cycle.delete();
    first_last_cycle = 0;
    ctx_aborted = '0;
    overrun = '0;
    ctx_cfg = '0;
    sb_written = {2{BEAT_PTR_W'(MAX_BEATS)}};
  endtask

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/result";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "packing";
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("token_gap_pct=%d", token_gap_pct)) token_gap_pct = 0;
    if (!$value$plusargs("core_gap_pct=%d", core_gap_pct)) core_gap_pct = 0;
    if (!$value$plusargs("latency_max=%d", latency_max)) latency_max = 0;
    if (!$value$plusargs("mid_reset=%d", mid_reset)) mid_reset = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("uci_build=%d", uci_build)) uci_build = 1'b0;
    if (!$value$plusargs("uci_wait_min=%d", uci_wait_min)) uci_wait_min = 0;
    if (!$value$plusargs("verdict_gap_pct=%d", verdict_gap_pct)) verdict_gap_pct = 0;
    early_core = $test$plusargs("early_core");
    uci_wait_cycles = 0;
    exp_ucis = 0;
    cycle = 0;
    fill_max = 0;
    in_restart = 1'b0;
    clear_progress();
    close_valid = 1'b0;
    core_valid = 1'b0;
    verdict_valid = 1'b0;
    verdict = '0;
    close_token = '0;
    core_res = '0;
    pi = '0;
    pbch_buf = '0;
    res_tready = 1'b0;
    load_scenario({build_dir, "/cases/", scenario, ".scn"});
    load_expected({build_dir, "/cases/", scenario, ".exp"});
    $display(
        "scenario %s: %0d tokens, %0d core results, %0d verdicts, %0d SCREENED records, %0d beats",
        scenario, token_q.size(), core_q.size(), verdict_q.size(), exp_screened, exp_data.size());

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in mid-traffic, then the whole scenario again from its start
    if (mid_reset) begin
      reset_cycle = 100 + $urandom_range(exp_data.size() * 4);
      while ((cycle < reset_cycle) && (beats_seen < exp_data.size())) @(posedge clk);
      $display("reset at cycle %0d after %0d beats", cycle, beats_seen);
      rst_n <= 1'b0;
      @(posedge clk);
      in_restart = 1'b1;
      @(posedge clk);
      in_restart = 1'b0;
      if (res_tvalid) fail("o_res_tvalid high in reset");
      @(posedge clk);
      clear_progress();
      rst_n <= 1'b1;
    end

    while (!((beats_seen == exp_data.size()) && (tokens_taken == token_q.size()) &&
             (core_taken == core_q.size()) && (verdicts_presented == verdict_q.size()))) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    if (errors != 0) fail($sformatf("%0d beat mismatches", errors));
    if (beats_seen != exp_data.size()) fail("extra beats after the last record");
    if (releases != decode_buf.size()) fail($sformatf("%0d code table releases", releases));
    if ((decode_buf.size() != exp_decodes) || (verdict_q.size() != exp_verdicts)) begin
      fail("scenario file: decode token or verdict count");
    end
    if (frees != num_slots) fail($sformatf("%0d context releases for %0d slots", frees, num_slots));
    if (records_seen != exp_records) fail($sformatf("%0d record events", records_seen));
    if (dcis_seen != exp_dcis) fail($sformatf("%0d dci events", dcis_seen));
    if (summaries_seen != exp_summaries) fail($sformatf("%0d summary events", summaries_seen));
    if (pbchs_seen != exp_pbchs) fail($sformatf("%0d pbch events", pbchs_seen));
    if (ucis_seen != exp_ucis) fail($sformatf("%0d uci events", ucis_seen));
    if (uci_wait_cycles < uci_wait_min) begin
      fail($sformatf("a five-beat UCI record waited for room in %0d cycles", uci_wait_cycles));
    end
    if (res_tvalid) fail("stream still valid at the end");
    if (present_cycle.size() != 0) begin
      $display("latency from the first core result to its record's last beat: %0d cycles",
               first_last_cycle - present_cycle[0]);
      if ((latency_max != 0) && (first_last_cycle - present_cycle[0] > latency_max)) begin
        fail("latency budget missed");
      end
    end
    $display("%0d beats, %0d records, %0d summaries checked, FIFO fill up to %0d beats",
             beats_seen, records_seen, summaries_seen, fill_max);
    $display("%s build, %0d UCI events, five-beat UCI record waiting for room in %0d cycles",
             uci_build ? "base-station" : "phone", ucis_seen, uci_wait_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
