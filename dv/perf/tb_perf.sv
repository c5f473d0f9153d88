// Measurement testbench: the instance player of the top-level tests plus cycle counters
module tb_perf;

  // Player: drives the scenario files and checks every record against the model
  tb_top player ();

  localparam int unsigned MAX_ITEMS = 256;
  localparam int unsigned MAX_RUN_RECORDS = 4096;
  localparam longint unsigned SUMMARY_JOB = 64'hFFFF;

  // AL field of an early-termination request that selects PBCH records
  localparam int ET_PBCH_ONLY = -2;

  // Measurement requests from perf.txt
  typedef enum int {
    ITEM_LATENCY,
    ITEM_SLOT,
    ITEM_ET,
    ITEM_CORE,
    ITEM_ROW_PASS,
    ITEM_DEADLINE
  } item_kind_e;

  item_kind_e item_kind[MAX_ITEMS];
  string item_name[MAX_ITEMS];
  int item_epoch[MAX_ITEMS];
  int item_slot[MAX_ITEMS];
  int item_job[MAX_ITEMS];
  int item_beat[MAX_ITEMS];
  int item_other[MAX_ITEMS];
  int item_al[MAX_ITEMS];
  int item_expiry[MAX_ITEMS];
  real item_limit[MAX_ITEMS];
  int item_count = 0;
  bit dump_records = 0;
  bit keep_runs = 0;
  int dump_file = 0;

  string folder;
  string test_case;

  // Soft-bit beats of interest and record ends, keyed by epoch, slot and index
  longint unsigned beat_time[longint unsigned];
  longint unsigned last_beat_time[longint unsigned];
  longint unsigned record_time[longint unsigned];
  longint unsigned record_cycles[longint unsigned];
  longint unsigned rate_done_time[$];
  longint unsigned read_start_time[$];
  longint unsigned strobe_time[longint unsigned];
  int record_status[longint unsigned];
  bit deadline_decoded = 0;
  bit deadline_last_cycle = 0;
  bit deadline_items = 0;
  bit wanted_beat[longint unsigned];

  int epoch = 0;
  int strobes = 0;
  bit in_packet = 0;
  int packet_slot = 0;
  int packet_beats = 0;

  // Job and PBCH records per epoch, in arrival order, for the early-termination
  // comparison
  logic [63:0] run_beat0[2][MAX_RUN_RECORDS];
  logic [63:0] run_beat1[2][MAX_RUN_RECORDS];
  logic [63:0] run_payload[2][MAX_RUN_RECORDS][3];
  int run_count[2];

  logic [63:0] received[8];
  int received_beats = 0;
  bit was_reset = 1;

  function automatic longint unsigned key(input int epoch_index, input int slot, input longint unsigned index);
    return (longint'(epoch_index) << 40) | (longint'(slot & 16'hFFFF) << 16) | (index & 16'hFFFF);
  endfunction

  task automatic load_items();
    int file;
    string line;
    string kind;
    string name;
    int fields;
    file = $fopen({folder, "/", test_case, "/perf.txt"}, "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open %s/%s/perf.txt", folder, test_case);
      return;
    end
    while (!$feof(file)) begin
      if ($fgets(line, file) == 0) break;
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#" || line == "end") continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "D") begin
        dump_records = 1;
        continue;
      end
      if (item_count == MAX_ITEMS) begin
        $display("TEST FAILED: perf.txt holds more than %0d items", MAX_ITEMS);
        break;
      end
      if (kind == "L") begin
        item_kind[item_count] = ITEM_LATENCY;
        fields = $sscanf(line, "L %s %d %d %d %d %f", name, item_epoch[item_count],
                         item_slot[item_count], item_job[item_count], item_beat[item_count],
                         item_limit[item_count]);
        if (fields == 6) wanted_beat[key(item_epoch[item_count], item_slot[item_count],
                                         item_beat[item_count])] = 1;
      end else if (kind == "S") begin
        item_kind[item_count] = ITEM_SLOT;
        fields = $sscanf(line, "S %s %d %d %f", name, item_epoch[item_count],
                         item_slot[item_count], item_limit[item_count]) + 2;
      end else if (kind == "C") begin
        item_kind[item_count] = ITEM_CORE;
        fields = $sscanf(line, "C %s %d %d %d %f", name, item_epoch[item_count],
                         item_slot[item_count], item_job[item_count], item_limit[item_count]) + 1;
      end else if (kind == "R") begin
        item_kind[item_count] = ITEM_ROW_PASS;
        fields = $sscanf(line, "R %s %d %d %d %d %f", name, item_epoch[item_count],
                         item_slot[item_count], item_beat[item_count], item_other[item_count],
                         item_limit[item_count]);
        if (fields == 6) begin
          wanted_beat[key(item_epoch[item_count], item_slot[item_count], 0)] = 1;
          wanted_beat[key(item_epoch[item_count], item_slot[item_count],
                          item_beat[item_count])] = 1;
        end
      end else if (kind == "U") begin
        item_kind[item_count] = ITEM_DEADLINE;
        deadline_items = 1;
        fields = $sscanf(line, "U %s %d %d %d %d %d %f", name, item_epoch[item_count],
                         item_slot[item_count], item_job[item_count], item_other[item_count],
                         item_expiry[item_count], item_limit[item_count]) - 1;
      end else if (kind == "E") begin
        item_kind[item_count] = ITEM_ET;
        keep_runs = 1;
        fields = $sscanf(line, "E %s %d %d %d %f", name, item_epoch[item_count],
                         item_other[item_count], item_al[item_count], item_limit[item_count]) + 1;
      end else begin
        fields = 0;
      end
      if (fields != 6) begin
        $display("TEST FAILED: perf.txt: cannot parse '%s'", line);
        continue;
      end
      item_name[item_count] = name;
      item_count++;
    end
    $fclose(file);
  endtask

  initial begin
    if (!$value$plusargs("build=%s", folder)) folder = "build/top";
    if (!$value$plusargs("case=%s", test_case)) test_case = "";
    run_count[0] = 0;
    run_count[1] = 0;
    load_items();
    if (dump_records) begin
      dump_file = $fopen({folder, "/", test_case, "/received.txt"}, "w");
      if (dump_file == 0) $display("TEST FAILED: cannot write %s/%s/received.txt", folder, test_case);
    end
  end

  // Epochs and slot numbers follow the resets and strobes seen at the ports. A
  // beat taken in a strobe cycle already belongs to the new slot.
  always @(posedge player.clk) begin
    if (!player.rst_n) begin
      if (!was_reset) begin
        epoch++;
        strobes = 0;
        in_packet = 0;
      end
      was_reset = 1;
    end else begin
      was_reset = 0;
      if (player.slot_strobe) begin
        strobe_time[key(epoch, strobes, 0)] = player.cycle;
        strobes++;
      end
      if (cmr_tb_probe_pkg::read_start === 1'b1) read_start_time.push_back(player.cycle);
      if (player.sb_tvalid && player.sb_tready) take_beat();
      if (cmr_tb_probe_pkg::rate_done === 1'b1) rate_done_time.push_back(player.cycle);
    end
  end

  task automatic take_beat();
    if (player.sb_tuser[0]) begin
      in_packet = 1;
      packet_slot = strobes - 1;
      packet_beats = 0;
    end
    if (!in_packet) return;
    if (wanted_beat.exists(key(epoch, packet_slot, packet_beats)))
      beat_time[key(epoch, packet_slot, packet_beats)] = player.cycle;
    if (player.sb_tlast) begin
      last_beat_time[key(epoch, packet_slot, 0)] = player.cycle;
      in_packet = 0;
    end
    packet_beats++;
  endtask

  // Records leaving the instance
  always @(posedge player.clk) begin
    if (!player.rst_n) received_beats = 0;
    else if (player.res_tvalid && player.res_tready) begin
      if (received_beats < 8) received[received_beats] = player.res_tdata;
      received_beats++;
      if (player.res_tlast) begin
        end_record();
        received_beats = 0;
      end
    end
  end

  task automatic end_record();
    int slot;
    int kind;
    slot = int'(received[0][55:40]);
    kind = int'(received[0][63:60]);
    if (kind == 1 || kind == 3) begin
      record_time[key(epoch, slot, received[0][23:18])] = player.cycle;
      if (keep_runs && epoch < 2 && run_count[epoch] == MAX_RUN_RECORDS)
        $display("TEST FAILED: more than %0d job and PBCH records in run %0d", MAX_RUN_RECORDS,
                 epoch);
      else if (keep_runs && epoch < 2) begin
        run_beat0[epoch][run_count[epoch]] = received[0];
        run_beat1[epoch][run_count[epoch]] = received[1];
        for (int b = 0; b < 3; b++)
          run_payload[epoch][run_count[epoch]][b] = b + 2 < received_beats ? received[b+2] : '0;
        run_count[epoch]++;
      end
    end else if (kind == 4) begin
      record_time[key(epoch, slot, received[0][23:18])] = player.cycle;
      record_cycles[key(epoch, slot, received[0][23:18])] = received[1][15:0];
      record_status[key(epoch, slot, received[0][23:18])] = int'(received[0][59:57]);
    end else if (kind == 2 && !received[0][57]) begin
      record_time[key(epoch, slot, SUMMARY_JOB)] = player.cycle;
    end
    if (dump_file != 0) begin
      $fwrite(dump_file, "%0d %0d", epoch, player.cycle);
      for (int b = 0; b < received_beats && b < 8; b++) $fwrite(dump_file, " %016h", received[b]);
      $fwrite(dump_file, "\n");
    end
  endtask

  // Figures

  // A negative limit marks a figure that is only reported
  function automatic void judge(input string name, input real value, input real limit, input bit whole);
    if (whole) $display("FIGURE %s %0d", name, longint'(value));
    else $display("FIGURE %s %.3f", name, value);
    if (limit >= 0 && value > limit) begin
      if (whole) $display("TARGET MISSED %s: %0d, target at most %0d", name, longint'(value),
                          longint'(limit));
      else $display("TARGET MISSED %s: %.3f, target at most %.3f", name, value, limit);
      $display("TEST FAILED: target of %s missed", name);
    end
  endfunction

  function automatic void report_latency(input int i);
    longint unsigned first;
    longint unsigned start;
    longint unsigned stop;
    first = key(item_epoch[i], item_slot[i], item_beat[i]);
    start = beat_time.exists(first) ? beat_time[first] : 0;
    stop = record_time.exists(key(item_epoch[i], item_slot[i], item_job[i])) ?
        record_time[key(item_epoch[i], item_slot[i], item_job[i])] : 0;
    if (!beat_time.exists(first) || stop == 0 || stop < start) begin
      $display("TEST FAILED: latency %s not measured (soft-bit beat %0d or record of job %0d of slot %0d missing)",
               item_name[i], item_beat[i], item_job[i], item_slot[i]);
      return;
    end
    judge({"latency_", item_name[i]}, real'(stop - start), item_limit[i], 1);
  endfunction

  function automatic void report_slot(input int i);
    longint unsigned start;
    longint unsigned stop;
    if (!last_beat_time.exists(key(item_epoch[i], item_slot[i], 0)) ||
        !record_time.exists(key(item_epoch[i], item_slot[i], SUMMARY_JOB))) begin
      $display("TEST FAILED: slot figure %s not measured (TLAST or summary of slot %0d missing)",
               item_name[i], item_slot[i]);
      return;
    end
    start = last_beat_time[key(item_epoch[i], item_slot[i], 0)];
    stop = record_time[key(item_epoch[i], item_slot[i], SUMMARY_JOB)];
    judge(item_name[i], real'(stop - start), item_limit[i], 1);
  endfunction

  // Every field but CYCLES must agree between the two runs, record by record
  function automatic void report_et(input int i);
    int off;
    int on;
    longint unsigned cycles_off;
    longint unsigned cycles_on;
    int jobs;
    int wrong;
    off = item_epoch[i];
    on = item_other[i];
    if (off > 1 || on > 1 || run_count[off] == 0 || run_count[off] != run_count[on]) begin
      $display("TEST FAILED: early-termination runs %0d and %0d hold %0d and %0d records",
               off, on, off < 2 ? run_count[off] : -1, on < 2 ? run_count[on] : -1);
      return;
    end
    cycles_off = 0;
    cycles_on = 0;
    jobs = 0;
    wrong = 0;
    for (int r = 0; r < run_count[off]; r++) begin
      bit same;
      same = run_beat0[off][r] == run_beat0[on][r] &&
          run_beat1[off][r][63:16] == run_beat1[on][r][63:16];
      for (int b = 0; b < 3; b++) same &= run_payload[off][r][b] == run_payload[on][r][b];
      if (!same) begin
        wrong++;
        if (wrong <= 5)
          $display("  record %0d differs beyond CYCLES: %016h %016h against %016h %016h", r,
                   run_beat0[off][r], run_beat1[off][r], run_beat0[on][r], run_beat1[on][r]);
      end
      if (item_al[i] >= 0 && (run_beat0[off][r][63:60] != 4'd1 ||
                              run_beat0[off][r][4:2] != item_al[i]))
        continue;
      if (item_al[i] == ET_PBCH_ONLY && run_beat0[off][r][63:60] != 4'd3) continue;
      if (run_beat0[off][r][59:58] > 1) continue;
      cycles_off += run_beat1[off][r][15:0];
      cycles_on += run_beat1[on][r][15:0];
      jobs++;
    end
    if (wrong > 0) begin
      $display("TEST FAILED: %0d records differ between early termination off and on",
               wrong);
      return;
    end
    if (jobs == 0 || cycles_off == 0) begin
      $display("TEST FAILED: no decoded job for %s", item_name[i]);
      return;
    end
    $display("%s: %0d jobs, mean decode cycles %.1f off, %.1f on", item_name[i], jobs,
             real'(cycles_off) / jobs, real'(cycles_on) / jobs);
    judge(item_name[i], real'(cycles_on) / real'(cycles_off), item_limit[i], 0);
  endfunction

  // CYCLES of a UCI record, which counts the core's decode cycles
  function automatic void report_core(input int i);
    longint unsigned index;
    index = key(item_epoch[i], item_slot[i], item_job[i]);
    if (!record_cycles.exists(index) || record_cycles[index] == 0) begin
      $display("TEST FAILED: core cycles %s not measured (no decoded UCI record of job %0d of slot %0d)",
               item_name[i], item_job[i], item_slot[i]);
      return;
    end
    judge(item_name[i], real'(record_cycles[index]), item_limit[i], 1);
  endfunction

  // Rate recovery takes jobs one at a time in job order, and the slots of these
  // tests hold no job of an older slot, so the UCI's own end is the given one
  // among the ends after the packet's first beat
  function automatic void report_row_pass(input int i);
    longint unsigned opening;
    longint unsigned last;
    int seen;
    opening = key(item_epoch[i], item_slot[i], 0);
    last = key(item_epoch[i], item_slot[i], item_beat[i]);
    if (!beat_time.exists(opening) || !beat_time.exists(last)) begin
      $display("TEST FAILED: row pass %s not measured (soft-bit beat 0 or %0d of slot %0d missing)",
               item_name[i], item_beat[i], item_slot[i]);
      return;
    end
    seen = 0;
    foreach (rate_done_time[d]) begin
      if (rate_done_time[d] <= beat_time[opening]) continue;
      if (seen == item_other[i]) begin
        if (rate_done_time[d] <= beat_time[last]) break;
        judge(item_name[i], real'(rate_done_time[d] - beat_time[last]), item_limit[i], 1);
        return;
      end
      seen++;
    end
    $display("TEST FAILED: row pass %s not measured (rate recovery end %0d of slot %0d missing or before beat %0d)",
             item_name[i], item_other[i], item_slot[i], item_beat[i]);
  endfunction

  // A UCI job that starts just before its slot's deadline. The read start is
  // the given one among those after the slot's strobe, and the expiry is given
  // in cycles after the next strobe, which loads the deadline. A job that the
  // deadline retired has no figure.
  localparam int STATUS_DEADLINE = 2;

  function automatic void report_deadline(input int i);
    longint unsigned job;
    longint unsigned summary;
    longint unsigned opening;
    longint unsigned loading;
    longint unsigned start;
    longint lead;
    int seen;
    bit found;
    job = key(item_epoch[i], item_slot[i], item_job[i]);
    summary = key(item_epoch[i], item_slot[i], SUMMARY_JOB);
    opening = key(item_epoch[i], item_slot[i], 0);
    loading = key(item_epoch[i], item_slot[i] + 1, 0);
    if (!record_status.exists(job) || !record_time.exists(summary) ||
        !strobe_time.exists(opening) || !strobe_time.exists(loading)) begin
      $display("TEST FAILED: deadline figure %s not measured (strobe, record of job %0d or summary of slot %0d missing)",
               item_name[i], item_job[i], item_slot[i]);
      return;
    end
    if (record_status[job] == STATUS_DEADLINE) begin
      $display("%s: job %0d of slot %0d retired by the deadline", item_name[i], item_job[i],
               item_slot[i]);
      return;
    end
    seen = 0;
    found = 0;
    foreach (read_start_time[r]) begin
      if (read_start_time[r] <= strobe_time[opening]) continue;
      if (seen == item_other[i]) begin
        start = read_start_time[r];
        found = 1;
        break;
      end
      seen++;
    end
    if (!found) begin
      $display("TEST FAILED: deadline figure %s not measured (read start %0d of slot %0d missing)",
               item_name[i], item_other[i], item_slot[i]);
      return;
    end
    deadline_decoded = 1;
    lead = longint'(strobe_time[loading]) + item_expiry[i] - longint'(start);
    judge({item_name[i], "_start_after_strobe"}, real'(start - strobe_time[opening]), -1, 1);
    judge({item_name[i], "_start_before_expiry"}, real'(lead), -1, 1);
    if (lead < 1)
      $display("TEST FAILED: %s read its first soft bit %0d cycles after its deadline expired",
               item_name[i], -lead);
    if (lead == 1) deadline_last_cycle = 1;
    judge({item_name[i], "_start_to_record"}, real'(record_time[job] - start), -1, 1);
    judge({item_name[i], "_start_to_summary"}, real'(record_time[summary] - start),
          item_limit[i], 1);
  endfunction

  final begin
    for (int i = 0; i < item_count; i++) begin
      case (item_kind[i])
        ITEM_LATENCY: report_latency(i);
        ITEM_SLOT: report_slot(i);
        ITEM_CORE: report_core(i);
        ITEM_ROW_PASS: report_row_pass(i);
        ITEM_DEADLINE: report_deadline(i);
        default: report_et(i);
      endcase
    end
    if (deadline_items && !deadline_decoded)
      $display("TEST FAILED: the deadline retired every measured job, so no figure was taken");
    // The expiries are placed from a read start seen on an earlier run. When the
    // design's timing moves, the case must be placed again (perf_bs.py --calibrate).
    if (deadline_items && deadline_decoded && !deadline_last_cycle)
      $display("TEST FAILED: no measured job read its first soft bit in the last cycle before its deadline");
    if (dump_file != 0) $fclose(dump_file);
  end

endmodule
