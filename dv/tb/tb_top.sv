// Instance testbench: plays the files that the vector writer made for one scenario
module tb_top;

  localparam int unsigned MAX_RECORDS = 16384;
  localparam int unsigned MAX_BEATS = 65536;
  localparam int unsigned MAX_QUEUES = 1024;
  localparam int unsigned MAX_CONTROL = 1024;
  localparam int unsigned MAX_GROUPS = 256;
  localparam int unsigned RESET_CYCLES = 8;

  // Clock, reset and slot strobe
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic slot_strobe = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        sb_tvalid;
  logic        sb_tready;
  logic [63:0] sb_tdata;
  logic [ 4:0] sb_tuser;
  logic        sb_tlast;
  logic        res_tvalid;
  logic        res_tready;
  logic [63:0] res_tdata;
  logic        res_tlast;
  logic        irq;
  logic        sink_stall = 1'b0;

  // The base-station suite defines CMR_TB_UCI_EN in its file list
`ifdef CMR_TB_UCI_EN
  localparam bit UCI_EN = 1'b1;
`else
  localparam bit UCI_EN = 1'b0;
`endif

  // A netlist has no parameters left to set
  cmr_top
`ifdef CMR_TB_UCI_EN
`ifndef CMR_TB_NETLIST
  #(
      .UCI_EN(UCI_EN)
  )
`endif
`endif
  dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .i_slot_strobe(slot_strobe),
      .i_sb_tvalid  (sb_tvalid),
      .o_sb_tready  (sb_tready),
      .i_sb_tdata   (sb_tdata),
      .i_sb_tuser   (sb_tuser),
      .i_sb_tlast   (sb_tlast),
      .o_res_tvalid (res_tvalid),
      .i_res_tready (res_tready),
      .o_res_tdata  (res_tdata),
      .o_res_tlast  (res_tlast),
      .o_irq        (irq)
  );

  cmr_tb_apb apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  cmr_tb_sb_source source (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(sb_tvalid),
      .i_tready(sb_tready),
      .o_tdata (sb_tdata),
      .o_tuser (sb_tuser),
      .o_tlast (sb_tlast)
  );

  cmr_tb_res_sink sink (
      .i_clk   (clk),
      .i_stall (sink_stall),
      .o_tready(res_tready)
  );

  cmr_tb_port_checks checks (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_pready    (pready),
      .i_pslverr   (pslverr),
      .i_sb_tready (sb_tready),
      .i_res_tvalid(res_tvalid),
      .i_res_tready(res_tready),
      .i_res_tdata (res_tdata),
      .i_res_tlast (res_tlast),
      .i_irq       (irq)
  );

  cmr_tb_invariants invariants (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pready     (pready),
      .i_pslverr    (pslverr),
      .i_slot_strobe(slot_strobe),
      .i_res_tvalid (res_tvalid),
      .i_res_tready (res_tready),
      .i_res_tdata  (res_tdata),
      .i_res_tlast  (res_tlast)
  );

  logic decode_owed = 1'b0;
  logic read_start;
  logic half_one;
  logic deadline_expiry = 1'b0;
  logic start_due = 1'b0;

  assign read_start = cmr_tb_probe_pkg::read_start === 1'b1;
  assign half_one   = cmr_tb_probe_pkg::half_one_beat === 1'b1;

  cmr_tb_cover cover_points (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pready         (pready),
      .i_pslverr        (pslverr),
      .i_slot_strobe    (slot_strobe),
      .i_sb_tvalid      (sb_tvalid),
      .i_sb_tready      (sb_tready),
      .i_sb_first       (sb_tuser[0]),
      .i_sb_tlast       (sb_tlast),
      .i_decode_owed    (decode_owed),
      .i_half_one       (half_one),
      .i_read_start     (read_start),
      .i_deadline_expiry(deadline_expiry),
      .i_start_due      (start_due),
      .i_res_tvalid     (res_tvalid),
      .i_res_tready     (res_tready),
      .i_res_tdata      (res_tdata),
      .i_res_tlast      (res_tlast)
  );

  cmr_tb_screen_cover screen_cover_points (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable)
  );

  cmr_tb_uci_cover uci_cover_points (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pready     (pready),
      .i_pslverr    (pslverr),
      .i_slot_strobe(slot_strobe)
  );

  // Test parameters
  string folder;
  string test_case;
  int unsigned seed = 1;
  int unsigned backpressure = 0;
  int unsigned idle_percent = 0;
  longint unsigned watchdog = 400000;
  int unsigned drain = 3000;
  bit verbose = 0;
  longint unsigned covers_required = 0;

  // Required covers of ABORT and reset in the UCI phases take one bit a phase,
  // upwards from these
  localparam int unsigned COVER_UCI_ABORT = 262144;
  localparam int unsigned COVER_UCI_RESET = 4194304;
  localparam int UCI_PHASES = 4;

  // Required covers of the screen's races take one bit each, upwards from this
  localparam longint unsigned COVER_SCREEN = 64'h1_0000_0000;
  localparam int SCREEN_RACES = 9;

  int unsigned screen_hits[SCREEN_RACES];

  string screen_race_name[SCREEN_RACES] = '{
      "reject of a job that the core never starts",
      "reject while the core decodes the job",
      "reject in the cycle the core's result is presented",
      "reject after the core's result",
      "pass after the core's result",
      "core result ended by early termination before the verdict",
      "cancel in the core's last sort",
      "ABORT while the screen holds a job of the context",
      "reset while the screen holds a job, with an access in the first cycle after it"
  };

  string uci_abort_place[UCI_PHASES] = '{
      "in the column pass",
      "in the row pass",
      "seen by the core in a PC leaf",
      "seen by the core in the last sort"
  };
  string uci_reset_place[UCI_PHASES] = '{
      "the column pass",
      "the row pass",
      "a PC leaf",
      "the last sort"
  };

  // Control events (strobes and resets) as they happened
  longint unsigned control_time[MAX_CONTROL];
  int control_epoch[MAX_CONTROL];
  int control_count = 0;
  int control_known = 0;
  int apb_lines_done = 0;
  longint unsigned start_time = 0;
  int epoch = 0;
  int strobes_in_epoch = 0;
  longint unsigned latest_strobe = 0;

  // Expected records
  logic [63:0] expect_data[MAX_BEATS];
  logic [63:0] expect_mask[MAX_BEATS];
  int record_flags[MAX_RECORDS];
  int record_group[MAX_RECORDS];
  int record_beats[MAX_RECORDS];
  int record_alt_beats[MAX_RECORDS];
  int record_alt2_beats[MAX_RECORDS];
  int record_base[MAX_RECORDS];
  string record_text[MAX_RECORDS];
  int record_count = 0;
  int beat_count = 0;
  int queue_first[MAX_QUEUES];
  int queue_size[MAX_QUEUES];
  int queue_next[MAX_QUEUES];
  int queue_epoch[MAX_QUEUES];
  bit queue_alt_seen[MAX_QUEUES];
  bit queue_alt2_seen[MAX_QUEUES];
  int queue_status_count[MAX_QUEUES][8];

  // Bounds on the number of job records of one status in a slot queue
  int bound_queue[MAX_QUEUES];
  int bound_status[MAX_QUEUES];
  int bound_min[MAX_QUEUES];
  int bound_max[MAX_QUEUES];
  int bound_count = 0;
  int queue_dci_count[MAX_QUEUES];
  int queue_found_count[MAX_QUEUES];
  int queue_uci_count[MAX_QUEUES];
  int queue_screened_count[MAX_QUEUES];
  int queue_count = 0;
  longint group_expect[MAX_GROUPS];
  longint group_actual[MAX_GROUPS];
  bit group_used[MAX_GROUPS];
  bit group_split[MAX_GROUPS];

  localparam int FLAG_OPTIONAL = 1;
  localparam int FLAG_JOB = 2;
  localparam int FLAG_SUMMARY = 4;

  // Received record
  logic [63:0] received[8];
  int received_beats = 0;
  int records_seen = 0;
  int records_retired = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  function automatic string path(input string name);
    return {folder, "/", test_case, "/", name};
  endfunction

  // Next line of a file that is not a comment, or "" at its end
  task automatic next_line(input int file, output string line);
    line = "";
    while (!$feof(
        file
    )) begin
      string text;
      if ($fgets(text, file) == 0) break;
      if (text.len() > 0 && text[text.len()-1] == "\n") text = text.substr(0, text.len() - 2);
      if (text.len() == 0 || text[0] == "#") continue;
      if (text == "end") begin
        line = "";
        return;
      end
      line = text;
      return;
    end
  endtask

  task automatic open_file(input string name, output int file);
    file = $fopen(path(name), "r");
    if (file == 0) fail($sformatf("cannot open %s", path(name)));
  endtask

  // Soft-bit read starts that the scenario gives, each as a control event and
  // a cycle offset from it. A run that lists any checks every read start
  // against them in order. The start cycles were observed from the design, and
  // the model only decides from them which jobs the deadline retires.
  localparam int unsigned MAX_STARTS = 256;
  int start_anchor[MAX_STARTS];
  longint unsigned start_offset[MAX_STARTS];
  int start_count = 0;
  int start_next = 0;
  int read_starts_seen = 0;
  int due_anchor[MAX_STARTS];
  longint unsigned due_offset[MAX_STARTS];
  int due_count = 0;
  int expiry_anchor[MAX_STARTS];
  longint unsigned expiry_offset[MAX_STARTS];
  int expiry_count = 0;

  // Start windows: bounds on the read starts of a slot's jobs that the scenario
  // derives from the specified cycle counts, in job order from their strobe on
  int window_anchor[MAX_STARTS];
  longint unsigned window_low[MAX_STARTS];
  longint unsigned window_high[MAX_STARTS];
  int window_count = 0;
  int window_next = 0;

  task automatic load_starts();
    int file;
    string line;
    string kind;
    int anchor;
    longint unsigned offset;
    open_file("starts.txt", file);
    forever begin
      next_line(file, line);
      if (line == "") break;
      if (line[0] == "W") begin
        if (window_count == MAX_STARTS) fail("starts.txt: more windows than the player holds");
        if ($sscanf(line, "W %d %d %d", window_anchor[window_count], window_low[window_count],
                    window_high[window_count]) != 3)
          fail({"starts.txt: cannot parse ", line});
        window_count++;
        continue;
      end
      if ($sscanf(line, "%s %d %d", kind, anchor, offset) != 3)
        fail({"starts.txt: cannot parse ", line});
      if (start_count == MAX_STARTS || due_count == MAX_STARTS || expiry_count == MAX_STARTS)
        fail("starts.txt: more lines than the player holds");
      if (kind == "S") begin
        start_anchor[start_count] = anchor;
        start_offset[start_count] = offset;
        start_count++;
      end else if (kind == "D") begin
        due_anchor[due_count] = anchor;
        due_offset[due_count] = offset;
        due_count++;
      end else if (kind == "X") begin
        expiry_anchor[expiry_count] = anchor;
        expiry_offset[expiry_count] = offset;
        expiry_count++;
      end else begin
        fail({"starts.txt: cannot parse ", line});
      end
    end
    $fclose(file);
  endtask

  // A listed cycle counts only in the epoch of its control event
  function automatic bit listed_at(input int anchor, input longint unsigned offset,
                                   input longint unsigned now);
    return control_count > anchor && control_epoch[anchor] == epoch &&
        control_time[anchor] + offset == now;
  endfunction

  function automatic bit expiry_now(input longint unsigned now);
    for (int i = 0; i < expiry_count; i++)
    if (listed_at(expiry_anchor[i], expiry_offset[i], now)) return 1;
    return 0;
  endfunction

  function automatic bit due_now(input longint unsigned now);
    for (int i = 0; i < due_count; i++) if (listed_at(due_anchor[i], due_offset[i], now)) return 1;
    return 0;
  endfunction

  // Cover inputs for the cycle that starts at this negedge
  always @(negedge clk) begin
    deadline_expiry <= expiry_now(cycle + 1);
    start_due <= due_now(cycle + 1);
  end

  always @(posedge clk) begin
    if (rst_n && read_start && window_next < window_count &&
        control_count > window_anchor[window_next] &&
        control_epoch[window_anchor[window_next]] == epoch) begin
      longint unsigned since;
      since = cycle + 1 - control_time[window_anchor[window_next]];
      if (since < window_low[window_next] || since > window_high[window_next])
        fail($sformatf(
             "soft-bit read start %0d cycles after control event %0d, outside its window of %0d to %0d",
             since,
             window_anchor[window_next],
             window_low[window_next],
             window_high[window_next]
             ));
      window_next++;
    end
    if (rst_n && read_start && (start_count > 0 || window_count > 0 || verbose)) begin
      longint unsigned now;
      now = cycle + 1;
      $display("%0d: soft-bit read start %0d, %0d cycles after the latest strobe", now,
               read_starts_seen, now - latest_strobe);
      read_starts_seen++;
    end
    if (rst_n && start_count > 0) begin
      longint unsigned now;
      bit due;
      now = cycle + 1;
      due = start_next < start_count &&
          listed_at(start_anchor[start_next], start_offset[start_next], now);
      if (read_start && !due)
        fail($sformatf(
             "soft-bit read start in cycle %0d, %0d cycles after the latest strobe, where the model expects none",
             now,
             now - latest_strobe
             ));
      if (!read_start && due)
        fail($sformatf(
             "no soft-bit read start in cycle %0d, %0d cycles after control event %0d, where the model expects one",
             now,
             start_offset[start_next],
             start_anchor[start_next]
             ));
      if (due) start_next++;
    end
  end

  // Parameters and expected records

  task automatic load_params();
    int file;
    string line;
    string key;
    longint value;
    open_file("params.txt", file);
    forever begin
      next_line(file, line);
      if (line == "") break;
      if ($sscanf(line, "%s %d", key, value) != 2) fail({"params.txt: cannot parse ", line});
      case (key)
        "seed": seed = int'(value);
        "backpressure": backpressure = int'(value);
        "gaps": idle_percent = int'(value);
        "watchdog": watchdog = value;
        "drain": drain = int'(value);
        "covers": covers_required = value;
        "disagreements":
        fail($sformatf("the model disagrees with %0d outcomes that the scenario states (see gen.log)",
                       value));
        default: fail({"params.txt: unknown key ", key});
      endcase
    end
    $fclose(file);
  endtask

  task automatic load_expected();
    int file;
    string line;
    string kind;
    int q;
    int e;
    int n;
    int flags;
    int group;
    int beats;
    int alt;
    int alt2;
    longint total;
    int split;
    logic [63:0] data;
    logic [63:0] mask;
    open_file("expect.txt", file);
    forever begin
      next_line(file, line);
      if (line == "") break;
      void'($sscanf(line, "%s", kind));
      if (kind == "Q") begin
        if ($sscanf(line, "Q %d %d %d", q, e, n) != 3 || q != queue_count)
          fail({"expect.txt: bad queue line ", line});
        queue_first[q] = record_count;
        queue_size[q] = n;
        queue_next[q] = 0;
        queue_epoch[q] = e;
        queue_alt_seen[q] = 0;
        queue_alt2_seen[q] = 0;
        for (int s = 0; s < 8; s++) queue_status_count[q][s] = 0;
        queue_dci_count[q]   = 0;
        queue_found_count[q] = 0;
        queue_uci_count[q]   = 0;
        queue_screened_count[q] = 0;
        queue_count++;
        for (int r = 0; r < n; r++) begin
          int hash;
          next_line(file, line);
          if ($sscanf(line, "R %d %d %d %d %d", flags, group, beats, alt, alt2) != 5)
            fail({"expect.txt: bad record line ", line});
          hash = 0;
          for (int c = 0; c < line.len(); c++)
          if (line[c] == "#") begin
            hash = c;
            break;
          end
          if (record_count >= MAX_RECORDS) fail("expect.txt: more records than the player holds");
          record_text[record_count] = hash > 0 ? line.substr(hash + 2, line.len() - 1) : "";
          record_flags[record_count] = flags;
          record_group[record_count] = group;
          record_beats[record_count] = beats;
          record_alt_beats[record_count] = alt;
          record_alt2_beats[record_count] = alt2;
          record_base[record_count] = beat_count;
          for (int b = 0; b < beats + alt + alt2; b++) begin
            next_line(file, line);
            if ($sscanf(line, "%h %h", data, mask) != 2) fail({"expect.txt: bad beat ", line});
            expect_data[beat_count] = data;
            expect_mask[beat_count] = mask;
            beat_count++;
          end
          record_count++;
        end
      end else if (kind == "C") begin
        if (bound_count == MAX_QUEUES) fail("expect.txt: more count bounds than the player holds");
        if ($sscanf(line, "C %d %d %d %d", bound_queue[bound_count], bound_status[bound_count],
                    bound_min[bound_count], bound_max[bound_count]) != 4)
          fail({"expect.txt: bad count bound ", line});
        bound_count++;
      end else if (kind == "G") begin
        // A third number asks that every record of the group reports part of the total.
        // The two forms are read apart, because Verilator's $sscanf gives no count
        // of the items read when the line ends before the format.
        if ($sscanf(line, "G %d %d", group, total) != 2) fail({"expect.txt: bad group ", line});
        if ($sscanf(line, "G %d %d %d", group, total, split) != 3) split = 0;
        group_expect[group] = total;
        group_used[group]   = 1;
        group_split[group]  = split != 0;
      end else begin
        fail({"expect.txt: cannot parse ", line});
      end
    end
    $fclose(file);
  endtask

  // Record fields for messages

  // Job, PBCH and UCI records share the first beat down to JOB, and STATUS
  // reaches down to bit status_low
  function automatic string header_field(input int bit_index, input int status_low);
    if (bit_index >= 60) return "TYPE";
    if (bit_index >= status_low) return "STATUS";
    if (bit_index == 57) return "reserved";
    if (bit_index == 56) return "INCOMPLETE";
    if (bit_index >= 40) return "SLOT";
    if (bit_index >= 24) return "GEN";
    return "JOB";
  endfunction

  function automatic string field_name(input int kind, input int beat, input int bit_index);
    if (kind == 1 && beat == 0) begin
      if (bit_index >= 18) return header_field(bit_index, 58);
      if (bit_index >= 12) return "DESC";
      if (bit_index >= 5) return "CCE";
      if (bit_index >= 2) return "AL";
      return "SIZE";
    end
    if (kind == 1 && beat == 1) begin
      if (bit_index >= 56) return "A";
      if (bit_index >= 52) return "RIDX";
      if (bit_index >= 36) return "RNTI";
      if (bit_index >= 16) return "METRIC";
      return "CYCLES";
    end
    if (kind == 1) return $sformatf("PAYLOAD[%0d]", (beat - 2) * 64 + 63 - bit_index);
    if (kind == 3 && beat == 0) begin
      if (bit_index >= 18) return header_field(bit_index, 58);
      if (bit_index >= 14) return "reserved";
      if (bit_index >= 12) return "PDESC";
      if (bit_index >= 5) return "CCE";
      if (bit_index >= 3) return "reserved";
      return "V";
    end
    if (kind == 3 && beat == 1) begin
      if (bit_index >= 56) return "A";
      if (bit_index >= 54) return "reserved";
      if (bit_index >= 52) return "LMAX";
      if (bit_index >= 36) return "reserved";
      if (bit_index >= 16) return "METRIC";
      return "CYCLES";
    end
    if (kind == 3 && beat == 2) begin
      if (bit_index >= 32) return $sformatf("PAYLOAD[%0d]", 63 - bit_index);
      return $sformatf("MASK[%0d]", 31 - bit_index);
    end
    if (kind == 2 && beat == 0) begin
      if (bit_index >= 60) return "TYPE";
      if (bit_index == 59) return "reserved";
      if (bit_index == 58) return "ABORTED";
      if (bit_index == 57) return "OVERRUN";
      if (bit_index == 56) return "SHORT";
      if (bit_index >= 40) return "SLOT";
      if (bit_index >= 24) return "GEN";
      if (bit_index >= 18) return "JOBS";
      if (bit_index >= 12) return "DCIS";
      if (bit_index >= 6) return "DEADLINE";
      return "ABORTS";
    end
    if (kind == 2 && beat == 1) begin
      if (bit_index >= 48) return "BEATS";
      if (bit_index >= 38) return "SKIPPED";
      if (bit_index >= 35) return "reserved";
      if (bit_index >= 32) return "PBCHS";
      if (bit_index >= 16) return "DROPPED";
      if (bit_index >= 12) return "reserved";
      if (bit_index >= 6) return "SCREENED";
      return "UCIS";
    end
    if (kind == 4 && beat == 0) begin
      if (bit_index >= 18) return header_field(bit_index, 57);
      if (bit_index == 17) return "reserved";
      if (bit_index >= 12) return "UDESC";
      return "reserved";
    end
    if (kind == 4 && beat == 1) begin
      if (bit_index >= 53) return "A";
      if (bit_index >= 32) return "reserved";
      if (bit_index >= 16) return "METRIC";
      return "CYCLES";
    end
    if (kind == 4) return $sformatf("PAYLOAD[%0d]", (beat - 2) * 64 + 63 - bit_index);
    return "beat";
  endfunction

  function automatic logic [63:0] field_value(input logic [63:0] word, input int kind,
                                              input int beat, input int bit_index, output int low);
    string name;
    int high;
    name = field_name(kind, beat, bit_index);
    high = bit_index;
    while (high < 63 && field_name(kind, beat, high + 1) == name) high++;
    low = bit_index;
    while (low > 0 && field_name(kind, beat, low - 1) == name) low--;
    return (word >> low) & ((64'd1 << (high - low + 1)) - 1);
  endfunction

  task automatic show_differences(input int record);
    int kind;
    int base;
    int low;
    string last_name;
    kind = int'(expect_data[record_base[record]][63:60]);
    base = record_base[record];
    $display("  expected: %s", record_text[record]);
    if (received_beats != record_beats[record])
      $display("  beats: expected %0d, received %0d", record_beats[record], received_beats);
    for (int b = 0; b < received_beats && b < record_beats[record]; b++) begin
      logic [63:0] wrong;
      wrong = (received[b] ^ expect_data[base+b]) & expect_mask[base+b];
      last_name = "";
      for (int i = 63; i >= 0; i--) begin
        if (wrong[i]) begin
          string name;
          name = field_name(kind, b, i);
          if (name != last_name) begin
            $display("  beat %0d field %s: expected %0d (0x%0h), received %0d (0x%0h)", b, name,
                     field_value(expect_data[base+b], kind, b, i, low), field_value(
                     expect_data[base+b], kind, b, i, low), field_value(
                     received[b], kind, b, i, low), field_value(received[b], kind, b, i, low));
            last_name = name;
          end
        end
      end
    end
  endtask

  // Scoreboard

  function automatic bit beats_match(input int base, input int count);
    if (count != received_beats) return 0;
    for (int b = 0; b < count; b++)
    if (((received[b] ^ expect_data[base+b]) & expect_mask[base+b]) != 0) return 0;
    return 1;
  endfunction

  function automatic bit queue_done(input int q);
    if (queue_epoch[q] != epoch) return 1;
    for (int r = queue_next[q]; r < queue_size[q]; r++)
    if (!(record_flags[queue_first[q]+r] & FLAG_OPTIONAL)) return 0;
    return 1;
  endfunction

  function automatic bit queues_done(input int count);
    for (int q = 0; q < count && q < queue_count; q++) if (!queue_done(q)) return 0;
    return 1;
  endfunction

  function automatic bit jobs_left(input int q);
    if (queue_epoch[q] != epoch) return 0;
    for (int r = queue_next[q]; r < queue_size[q]; r++)
    if (record_flags[queue_first[q]+r] & FLAG_JOB) return 1;
    return 0;
  endfunction

  // A slot owes job records and is past its expansion, so a decode is running
  // or waiting for the sink
  localparam int UNTIL_DECODE = 100;

  function automatic bit owes_decode();
    for (int q = 0; q < queue_count; q++) begin
      int slot;
      if (queue_epoch[q] != epoch || !jobs_left(q)) continue;
      slot = int'(expect_data[record_base[queue_first[q]]][55:40]);
      if (slot < strobes_in_epoch - 1) return 1;
      if (slot == strobes_in_epoch - 1 && cycle > latest_strobe + UNTIL_DECODE) return 1;
    end
    return 0;
  endfunction

  // Record STATUS: three bits in a UCI record (4 is RANGE), two in the others.
  // A SCREENED job record (4 in bits 59:57) has the bits of DEADLINE in beat 0,
  // so it is told apart by beat 1, where its METRIC holds P, at least 1, and a
  // DEADLINE record has 0. A job record with bit 57 set is counted as SCREENED
  // too, and its STATUS is then checked against the model with every other field.
  function automatic int status_of(input logic [63:0] beat0, input logic [63:0] beat1);
    if (beat0[63:60] == 4'd4) return int'(beat0[59:57]);
    if (beat0[63:60] == 4'd1 && beat0[57]) return 4;
    if (beat0[63:60] == 4'd1 && beat0[59:57] == 3'd4 && beat1[35:16] != '0) return 4;
    return int'(beat0[59:58]);
  endfunction

  // Every record as received, for the comparison of the two builds
  int record_log = 0;

  task automatic log_record();
    if (record_log == 0) return;
    $fwrite(record_log, "%0d", received_beats);
    for (int b = 0; b < received_beats; b++) $fwrite(record_log, " %016h", received[b]);
    $fwrite(record_log, "\n");
  endtask

  // CYCLES of decoded job records, for +cycles_pairs=ON:OFF[,ON:OFF...]: every
  // decoded DCI, PBCH or UCI record of slot ON (screen on) must carry the
  // CYCLES of the same job's record in slot OFF (the same packet with the
  // screen off)
  localparam int MAX_PAIRS = 64;

  int cycles_of[longint];
  int pair_on[MAX_PAIRS];
  int pair_off[MAX_PAIRS];
  int pair_count = 0;

  function automatic longint cycles_key(input int slot, input int job);
    return (longint'(slot) << 8) | longint'(job);
  endfunction

  function automatic void note_cycles(input logic [63:0] beat0, input logic [63:0] beat1);
    if (status_of(beat0, beat1) <= 1)
      cycles_of[cycles_key(int'(beat0[55:40]), int'(beat0[23:18]))] = int'(beat1[15:0]);
  endfunction

  task automatic read_pairs();
    string text;
    string number;
    int on;
    on = -1;
    if (!$value$plusargs("cycles_pairs=%s", text)) return;
    number = "";
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == "," || text[i] == ":") begin
        if (number == "") fail({"+cycles_pairs: cannot parse ", text});
        if (on < 0) begin
          on = number.atoi();
          if (i == text.len() || text[i] != ":") fail({"+cycles_pairs: cannot parse ", text});
        end else begin
          if (pair_count == MAX_PAIRS) fail("+cycles_pairs: too many pairs");
          pair_on[pair_count] = on;
          pair_off[pair_count] = number.atoi();
          pair_count++;
          on = -1;
        end
        number = "";
      end else begin
        number = {number, text.substr(i, i)};
      end
    end
  endtask

  task automatic check_pairs();
    for (int p = 0; p < pair_count; p++) begin
      int compared;
      compared = 0;
      for (int job = 0; job < 64; job++) begin
        longint on_key;
        longint off_key;
        on_key  = cycles_key(pair_on[p], job);
        off_key = cycles_key(pair_off[p], job);
        if (!cycles_of.exists(on_key)) continue;
        if (!cycles_of.exists(off_key))
          fail($sformatf("slot %0d job %0d was decoded with the screen on, but not in slot %0d",
                         pair_on[p], job, pair_off[p]));
        if (cycles_of[on_key] != cycles_of[off_key])
          fail($sformatf(
               "slot %0d job %0d took %0d cycles with the screen on, %0d in slot %0d with it off",
               pair_on[p],
               job,
               cycles_of[on_key],
               cycles_of[off_key],
               pair_off[p]
               ));
        compared++;
      end
      if (compared == 0)
        fail($sformatf("slot %0d has no decoded job to compare with slot %0d", pair_on[p],
                       pair_off[p]));
      $display("Slot %0d: CYCLES of %0d passed jobs equal those of slot %0d", pair_on[p],
               compared, pair_off[p]);
    end
  endtask

  // A retired job record matches the first alternative (DEADLINE or ABORTED)
  // or, where both can occur, the second (ABORTED)
  task automatic check_record();
    int chosen;
    int as_alt;
    int record;
    logic [63:0] beat0;
    logic [63:0] beat1;
    chosen = -1;
    as_alt = 0;
    records_seen++;
    for (int q = 0; q < queue_count && chosen < 0; q++) begin
      if (queue_epoch[q] != epoch || queue_next[q] >= queue_size[q]) continue;
      record = queue_first[q] + queue_next[q];
      if (beats_match(record_base[record], record_beats[record])) chosen = q;
      else if (record_alt_beats[record] > 0 && beats_match(
              record_base[record] + record_beats[record], record_alt_beats[record]
          )) begin
        chosen = q;
        as_alt = 1;
      end else if (record_alt2_beats[record] > 0 && beats_match(
              record_base[record] + record_beats[record] + record_alt_beats[record],
              record_alt2_beats[record]
          )) begin
        chosen = q;
        as_alt = 2;
      end
    end

    if (chosen < 0) begin
      int guess;
      guess = -1;
      for (int q = 0; q < queue_count && guess < 0; q++) begin
        if (queue_epoch[q] != epoch || queue_next[q] >= queue_size[q]) continue;
        record = queue_first[q] + queue_next[q];
        if (expect_data[record_base[record]][63:60] == received[0][63:60] &&
            expect_data[record_base[record]][55:40] == received[0][55:40])
          guess = q;
      end
      for (int q = 0; q < queue_count && guess < 0; q++)
      if (queue_epoch[q] == epoch && queue_next[q] < queue_size[q]) guess = q;
      $display("Received record %0d:", records_seen);
      for (int b = 0; b < received_beats; b++) $display("  beat %0d %016h", b, received[b]);
      if (guess < 0) fail("record received where none is expected");
      show_differences(queue_first[guess] + queue_next[guess]);
      fail($sformatf(
           "record %0d does not match the next record of slot queue %0d", records_seen, guess));
    end

    record = queue_first[chosen] + queue_next[chosen];
    if (verbose)
      $display(
          "%0d: record %0d matches %s%s",
          cycle,
          records_seen,
          record_text[record],
          as_alt > 0 ? " (as retired)" : ""
      );
    for (int q = 0; q < chosen; q++)
      if ((record_flags[record] & FLAG_JOB) && jobs_left(q))
        fail($sformatf("job record of queue %0d came before job records of queue %0d", chosen, q));

    beat0 = received[0];
    beat1 = received[1];
    log_record();
    if (as_alt > 0) records_retired++;
    // A RANGE record's ABORTED form is its second alternative and any other job's
    // can be its first, so the order rule reads the status received
    if (record_flags[record] & FLAG_JOB) begin
      if (as_alt > 0 && status_of(beat0, beat1) == 2 && queue_alt2_seen[chosen])
        fail("a DEADLINE record follows an ABORTED one of the same slot");
      if (as_alt > 0 && status_of(beat0, beat1) == 3) queue_alt2_seen[chosen] = 1;
      if (as_alt > 0) queue_alt_seen[chosen] = 1;
      else if (queue_alt_seen[chosen] && record_alt_beats[record] + record_alt2_beats[record] > 0)
        fail("a decoded job record follows a retired one of the same slot");
      queue_status_count[chosen][status_of(beat0, beat1)]++;
      if (beat0[63:60] == 4'd1 && status_of(beat0, beat1) == 0) queue_dci_count[chosen]++;
      if (beat0[63:60] == 4'd3 && status_of(beat0, beat1) == 0) queue_found_count[chosen]++;
      if (beat0[63:60] == 4'd4 && status_of(beat0, beat1) == 0) queue_uci_count[chosen]++;
      if (beat0[63:60] == 4'd1 && status_of(beat0, beat1) == 4) queue_screened_count[chosen]++;
      if (beat0[63:60] != 4'd2) note_cycles(beat0, beat1);
      if (status_of(beat0, beat1) <= 1 && beat1[15:0] == 0) fail("CYCLES is 0 in a decoded job record");
    end
    if ((record_flags[record] & FLAG_SUMMARY) && !beat0[57]) begin
      if (beat0[23:18] != queue_status_count[chosen][0] + queue_status_count[chosen][1]
                         + queue_status_count[chosen][2] + queue_status_count[chosen][3]
                         + queue_status_count[chosen][4] ||
          beat0[17:12] != queue_dci_count[chosen] ||
          beat0[11:6] != queue_status_count[chosen][2] ||
          beat0[5:0] != queue_status_count[chosen][3] ||
          beat1[34:32] != queue_found_count[chosen] || beat1[5:0] != queue_uci_count[chosen] ||
          beat1[11:6] != queue_screened_count[chosen])
        fail($sformatf(
             "summary counts %0d/%0d/%0d/%0d/%0d/%0d/%0d differ from the job records received",
             beat0[23:18],
             beat0[17:12],
             beat0[11:6],
             beat0[5:0],
             beat1[34:32],
             beat1[5:0],
             beat1[11:6]
             ));
    end
    if (record_group[record] >= 0) begin
      group_actual[record_group[record]] += beat1[63:48];
      $display("Beat group %0d: slot %0d%s reports %0d dropped beats", record_group[record],
               beat0[55:40], beat0[57] ? " (overrun)" : "", beat1[63:48]);
      if (group_split[record_group[record]] &&
          (beat1[63:48] == 0 || 64'(beat1[63:48]) >= group_expect[record_group[record]]))
        fail($sformatf(
             "beat group %0d: slot %0d reports %0d dropped beats, not a part of the %0d",
             record_group[record],
             beat0[55:40],
             beat1[63:48],
             group_expect[record_group[record]]
             ));
    end
    queue_next[chosen]++;
  endtask

  always @(posedge clk) begin
    if (rst_n && res_tvalid && res_tready) begin
      if (received_beats == 8) fail("result packet longer than eight beats");
      received[received_beats] = res_tdata;
      received_beats++;
      if (res_tlast) begin
        check_record();
        received_beats = 0;
      end
    end
  end

  // Soft-bit transfers, for the log
  longint unsigned stream_beats = 0;

  always @(posedge clk) begin
    if (rst_n && sb_tvalid && sb_tready) begin
      stream_beats++;
      if (verbose && (sb_tuser[0] || sb_tlast))
        $display(
            "%0d: soft-bit beat %0d taken%s%s",
            cycle,
            stream_beats,
            sb_tuser[0] ? $sformatf(
                ", first with tag %0d", sb_tuser[4:1]
            ) : "",
            sb_tlast ? ", last" : ""
        );
    end
  end

  // Reset ends the epoch. Whatever a busy slot had not posted is lost.
  task automatic end_epoch();
    for (int q = 0; q < queue_count; q++) begin
      if (queue_epoch[q] != epoch) continue;
      if (!queue_done(q))
        fail($sformatf(
             "queue %0d still owed a record when reset came: %s",
             q,
             record_text[queue_first[q]+queue_next[q]]
             ));
    end
    received_beats = 0;
    epoch++;
  endtask

  // Timing helpers. Every driver starts right after a negedge, so a value
  // driven now is sampled at posedge cycle + 1.

  task automatic wait_until(input longint unsigned target, input string what);
    if (cycle + 1 > target) fail($sformatf("%s is late: due at cycle %0d", what, target));
    while (cycle + 1 < target) @(negedge clk);
  endtask

  // Wait until the time of a control event is known
  task automatic wait_control(input int index);
    while (control_known <= index) @(negedge clk);
  endtask

  task automatic wait_happened(input int index);
    while (control_count <= index) @(negedge clk);
  endtask

  // Time of the next control event: the strobe cycle, or the first cycle
  // after a reset of the given length
  task automatic announce(input longint unsigned start, input int length);
    control_time[control_count] = start + length;
    control_known = control_count + 1;
  endtask

  function automatic longint unsigned anchor_time(input int index);
    return index < 0 ? start_time : control_time[index];
  endfunction

  // Strobes and resets

  task automatic run_control();
    int file;
    string line;
    string kind;
    longint unsigned gap;
    int waitq;
    int delay;
    int length;
    int apb_wait;
    longint unsigned previous;
    open_file("ctrl.txt", file);
    previous = start_time;
    forever begin
      next_line(file, line);
      if (line == "") break;
      if ($sscanf(line, "%s %d %d %d %d %d", kind, gap, waitq, delay, length, apb_wait) != 6)
        fail({"ctrl.txt: cannot parse ", line});
      // Publish the time of the event before it comes, so that accesses timed
      // from it can start their setup phase in the cycle before.
      while (cycle + 1 < previous + gap) begin
        if (waitq < 0 && apb_wait < 0) announce(previous + gap + delay, kind == "X" ? length : 0);
        @(negedge clk);
      end
      if (waitq >= 0) begin
        while (!queues_done(waitq)) @(negedge clk);
      end
      while (apb_lines_done < apb_wait) @(negedge clk);
      announce(cycle + 1 + delay, kind == "X" ? length : 0);
      repeat (delay) @(negedge clk);
      if (kind == "S") begin
        slot_strobe = 1'b1;
        @(negedge clk);
        slot_strobe = 1'b0;
        strobes_in_epoch++;
        latest_strobe = control_time[control_count];
        if (verbose)
          $display("%0d: strobe, control event %0d", control_time[control_count], control_count);
      end else if (kind == "X") begin
        decode_owed = owes_decode();
        rst_n = 1'b0;
        strobes_in_epoch = 0;
        @(posedge clk);
        end_epoch();
        repeat (length - 1) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        if (cycle + 1 != control_time[control_count]) fail("reset release off its time");
        if (verbose)
          $display(
              "%0d: reset released, control event %0d", control_time[control_count], control_count
          );
      end else begin
        fail({"ctrl.txt: unknown event ", line});
      end
      previous = control_time[control_count];
      control_epoch[control_count] = epoch;
      control_count++;
      control_known = control_count;
    end
    $fclose(file);
  endtask

  // Register accesses

  task automatic run_apb();
    int file;
    string line;
    string kind;
    int anchor;
    longint offset;
    logic [11:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    logic [3:0] strobes;
    int error;
    int count;
    logic [31:0] rdata;
    logic rerror;
    open_file("apb.txt", file);
    forever begin
      next_line(file, line);
      if (line == "") break;
      void'($sscanf(line, "%s", kind));
      if (kind == "W" || kind == "R") begin
        if (kind == "W")
          count = $sscanf(
              line, "W %d %d %h %h %h %d", anchor, offset, address, data, strobes, error
          );
        else
          count = $sscanf(line, "R %d %d %h %h %h %d", anchor, offset, address, data, mask, error);
        if (count != 6) fail({"apb.txt: cannot parse ", line});
        if (offset >= 0) begin
          if (anchor >= 0) wait_control(anchor);
          wait_until(anchor_time(anchor) + offset - 1, {"APB access ", line});
        end else begin
          wait_happened(anchor);
          while (!rst_n) @(negedge clk);
        end
        apb.transfer(kind == "W", address, data, strobes, rdata, rerror);
        if (rerror !== 1'(error))
          fail($sformatf(
               "%s %03h: PSLVERR %0b, expected %0d",
               kind == "W" ? "write" : "read",
               address,
               rerror,
               error
               ));
        if (kind == "R" && ((rdata ^ data) & mask) != 0)
          fail($sformatf(
               "read %03h: 0x%08h, expected 0x%08h under mask 0x%08h", address, rdata, data, mask));
        if (kind == "R" && rerror && rdata != 0)
          fail($sformatf("read %03h with PSLVERR returned 0x%08h", address, rdata));
      end else if (kind == "Y") begin
        if ($sscanf(line, "Y %d", count) != 1) fail({"apb.txt: cannot parse ", line});
        while (!queues_done(count)) @(negedge clk);
      end else if (kind == "P") begin
        if ($sscanf(line, "P %h %h %h %d", address, data, mask, count) != 4)
          fail({"apb.txt: cannot parse ", line});
        do begin
          if (count-- == 0) fail($sformatf("register %03h never reached 0x%08h", address, data));
          apb.transfer(0, address, 0, 0, rdata, rerror);
        end while (rerror || ((rdata ^ data) & mask) != 0);
      end else if (kind == "Q") begin
        // o_irq is registered, so look two cycles after the last access
        if ($sscanf(line, "Q %d", count) != 1) fail({"apb.txt: cannot parse ", line});
        repeat (2) @(negedge clk);
        if (irq !== 1'(count)) fail($sformatf("o_irq is %b, expected %0d", irq, count));
      end else if (kind == "I") begin
        if ($sscanf(line, "I %d", count) != 1) fail({"apb.txt: cannot parse ", line});
        repeat (count) @(negedge clk);
      end else begin
        fail({"apb.txt: cannot parse ", line});
      end
      apb_lines_done++;
    end
    $fclose(file);
  endtask

  // Soft-bit packets

  task automatic run_stream();
    int file;
    string line;
    string kind;
    int anchor;
    longint offset;
    int gaps;
    logic [63:0] data;
    logic [4:0] user;
    int last;
    open_file("sb.txt", file);
    forever begin
      next_line(file, line);
      if (line == "") break;
      void'($sscanf(line, "%s", kind));
      if (kind == "B") begin
        if ($sscanf(line, "B %h %h %d", data, user, last) != 3)
          fail({"sb.txt: cannot parse ", line});
        source.send(data, user, 1'(last));
      end else if (kind == "T") begin
        if ($sscanf(line, "T %d %d", anchor, offset) != 2) fail({"sb.txt: cannot parse ", line});
        wait_happened(anchor);
        if (offset >= 0) while (cycle + 1 < anchor_time(anchor) + offset) @(negedge clk);
      end else if (kind == "N") begin
        if ($sscanf(line, "N %d", gaps) != 1) fail({"sb.txt: cannot parse ", line});
        source.idle_percent = gaps < 0 ? idle_percent : gaps;
      end else begin
        fail({"sb.txt: cannot parse ", line});
      end
    end
    $fclose(file);
  endtask

  // Scheduled sink stalls

  task automatic run_sink();
    int file;
    string line;
    int anchor;
    longint unsigned offset;
    int end_anchor;
    longint unsigned end_offset;
    open_file("sink.txt", file);
    forever begin
      next_line(file, line);
      if (line == "") break;
      if ($sscanf(line, "%d %d %d %d", anchor, offset, end_anchor, end_offset) != 4)
        fail({"sink.txt: cannot parse ", line});
      if (anchor >= 0) wait_control(anchor);
      while (cycle + 1 < anchor_time(anchor) + offset) @(negedge clk);
      sink_stall = 1'b1;
      if (end_anchor >= 0) wait_control(end_anchor);
      while (cycle + 1 < anchor_time(end_anchor) + end_offset) @(negedge clk);
      sink_stall = 1'b0;
    end
    $fclose(file);
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog && watchdog != 0) begin
      for (int q = 0; q < queue_count; q++)
      if (queue_epoch[q] == epoch && !queue_done(q))
        $display("  queue %0d waits for: %s", q, record_text[queue_first[q]+queue_next[q]]);
      fail($sformatf("watchdog after %0d cycles, %0d records received", watchdog, records_seen));
    end
  end

  initial begin
    if (!$value$plusargs("build=%s", folder)) folder = "build/top";
    if (!$value$plusargs("case=%s", test_case)) begin
      $display("TEST FAILED: no +case given");
      $fatal(1, "no +case");
    end
    verbose = $test$plusargs("verbose");
    load_params();
    read_pairs();
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    load_expected();
    invariants.load(path("dci.txt"));
    load_starts();
`ifdef VERILATOR
    record_log = $fopen(path($sformatf("records_verilator_%0d.txt", seed)), "w");
`else
    record_log = $fopen(path($sformatf("records_event_%0d.txt", seed)), "w");
`endif
    if (record_log == 0) fail("cannot write the record log");
    sink.busy_percent   = backpressure;
    source.idle_percent = idle_percent;
    $display("Case %s: %0d slot queues, %0d records expected, seed %0d", test_case, queue_count,
             record_count, seed);

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    start_time = cycle + 1;

    fork
      run_control();
      run_apb();
      run_stream();
      run_sink();
    join

    while (!queues_done(queue_count)) @(negedge clk);
    repeat (drain) @(negedge clk);
    if (received_beats != 0) fail("a record was left unfinished on the result stream");
    for (int g = 0; g < MAX_GROUPS; g++) begin
      if (group_used[g] && group_actual[g] != group_expect[g])
        fail($sformatf(
             "beat group %0d: summaries report %0d dropped beats, expected %0d",
             g,
             group_actual[g],
             group_expect[g]
             ));
    end
    $display("%0d records checked, %0d of them retired where a decode could have finished",
             records_seen, records_retired);
    $display("%0d source beats, %0d APB wait states", source.beats_sent, apb.wait_states);
    if (apb.wrong_waits != 0)
      fail($sformatf(
           "%0d APB transfers without exactly one wait state on a read and none on a write",
           apb.wrong_waits
           ));
    if (start_next != start_count)
      fail($sformatf("%0d of %0d listed soft-bit read starts seen", start_next, start_count));
    if (window_next != window_count)
      fail($sformatf("%0d of %0d soft-bit read starts with a window seen", window_next,
                     window_count));
    for (int c = 0; c < bound_count; c++) begin
      if (bound_status[c] < 0 || bound_status[c] > 7)
        fail($sformatf("expect.txt: count bound of status %0d", bound_status[c]));
      if (queue_status_count[bound_queue[c]][bound_status[c]] < bound_min[c] ||
          queue_status_count[bound_queue[c]][bound_status[c]] > bound_max[c])
        fail($sformatf(
             "slot queue %0d: %0d records of status %0d, expected %0d to %0d",
             bound_queue[c],
             queue_status_count[bound_queue[c]][bound_status[c]],
             bound_status[c],
             bound_min[c],
             bound_max[c]
             ));
    end
    if ((covers_required & 8) && cover_points.hits_expiry_before_start == 0)
      fail("no deadline expiry one cycle before a listed read start");
    if ((covers_required & 16) && cover_points.hits_expiry_at_start == 0)
      fail("no deadline expiry in the cycle of a listed read start");
    if ((covers_required & 32) && cover_points.hits_expiry_after_start == 0)
      fail("no deadline expiry one cycle after a read start");
    if ((covers_required & 1) && cover_points.hits_mid_packet == 0)
      fail("no reset in mid-packet with an access in the first cycle after it");
    if ((covers_required & 2) && cover_points.hits_mid_decode == 0)
      fail("no reset in mid-decode with an access in the first cycle after it");
    if ((covers_required & 4) && cover_points.hits_held == 0)
      fail("no access phase held through a reset");
    if ((covers_required & 65536) && cover_points.hits_half_one == 0)
      fail("no reset in a path-half-1 beat with an access in the first cycle after it");
    if ((covers_required & 64) && (cover_points.hits_pbch_found[0] == 0 ||
        cover_points.hits_pbch_found[1] == 0 || cover_points.hits_pbch_found[2] == 0))
      fail("no PBCH block found at one of the L_max values");
    if ((covers_required & 128) && cover_points.hits_full_list_pbch == 0)
      fail("no full job list with four PBCH jobs");
    if ((covers_required & 256) && cover_points.hits_pbch_deadline == 0)
      fail("no PBCH record retired by the deadline");
    if ((covers_required & 512) && cover_points.hits_pbch_aborted == 0)
      fail("no PBCH record retired by ABORT");
    if ((covers_required & 1024) && cover_points.hits_pbch_partial_mask == 0)
      fail("no PBCH record with a partly applied known mask");
    if ((covers_required & 2048) && cover_points.hits_dci_and_pbch == 0)
      fail("no slot with both a DCI and a PBCH block found");
    if ((covers_required & 4096) && cover_points.hits_pbch_not_found == 0)
      fail("no PBCH record NOT_FOUND");
    if ((covers_required & 8192) && cover_points.hits_incomplete_pbch == 0)
      fail("no PBCH record with INCOMPLETE set");
    if ((covers_required & 16384) && cover_points.hits_incomplete_dci == 0)
      fail("no DCI record with INCOMPLETE set");
    if ((covers_required & 32768) && cover_points.list_switches_seen(1'b0) != 12)
      fail($sformatf("%0d of the 12 list size switches seen",
                     cover_points.list_switches_seen(1'b0)));
    if ((covers_required & 131072) && cover_points.list_switches_seen(1'b1) != 12)
      fail($sformatf("%0d of the 12 list size switches seen on UCI records",
                     cover_points.list_switches_seen(1'b1)));
    for (int p = 0; p < UCI_PHASES; p++)
    if ((covers_required & (COVER_UCI_ABORT << p)) && uci_cover_points.hits_abort[p] == 0)
      fail({"no ABORT ", uci_abort_place[p], " of a UCI job"});
    for (int p = 0; p < UCI_PHASES; p++)
    if ((covers_required & (COVER_UCI_RESET << p)) && uci_cover_points.hits_reset[p] == 0)
      fail({"no reset in ", uci_reset_place[p],
            " of a UCI job with an access in the first cycle after it"});
    screen_hits[0] = screen_cover_points.hits_reject_queued;
    screen_hits[1] = screen_cover_points.hits_reject_in_decode;
    screen_hits[2] = screen_cover_points.hits_reject_at_result;
    screen_hits[3] = screen_cover_points.hits_reject_after_result;
    screen_hits[4] = screen_cover_points.hits_pass_after_result;
    screen_hits[5] = screen_cover_points.hits_et_before_verdict;
    screen_hits[6] = screen_cover_points.hits_cancel_last_sort;
    screen_hits[7] = screen_cover_points.hits_abort_in_screen;
    screen_hits[8] = screen_cover_points.hits_reset_in_screen;
    for (int r = 0; r < SCREEN_RACES; r++)
    if (screen_hits[r] != 0)
      $display("Screen race hit %0d times: %s", screen_hits[r], screen_race_name[r]);
    for (int r = 0; r < SCREEN_RACES; r++)
    if ((covers_required & (COVER_SCREEN << r)) && screen_hits[r] == 0)
      fail({"no ", screen_race_name[r]});
    check_pairs();
    if (record_log != 0) $fclose(record_log);
    $display("TEST PASSED");
    $finish;
  end

endmodule
