// Port-level invariants: the CRC of every DCI and PBCH block found, the blocks
// found against those sent, a record per job in job order and a summary after
// them, the generation and slot of every record, and the earliest time of every
// DEADLINE record

// Records as they enter the result FIFO, each with the core result it was made
// from. The tap bound into the result unit fills it. Plain widths, because the
// synthesized netlist is simulated without the design's packages.
package cmr_tb_decode_pkg;

  localparam int PATHS = 16;
  localparam int K_LIMIT = 164;

  typedef struct packed {
    logic decoded;
    logic summary;
    logic pbch;
    logic [2:0] v;
    logic [5:0] job;
    logic [5:0] desc;
    logic [6:0] cce;
    logic [2:0] al;
    logic [1:0] size;
    logic [7:0] a;
    logic aborted;
    logic [PATHS-1:0] occupied;
    logic [PATHS-1:0] alive;
    logic [PATHS-1:0][7:0] mask;
    logic [PATHS-1:0][11:0] metric;
    logic [PATHS-1:0][K_LIMIT-1:0] info;
  } entry_t;

  bit tap_present = 0;
  entry_t entered[$];

endpackage

module cmr_tb_invariants (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic        i_pready,
    input logic        i_pslverr,
    input logic        i_slot_strobe,
    input logic        i_res_tvalid,
    input logic        i_res_tready,
    input logic [63:0] i_res_tdata,
    input logic        i_res_tlast
);

  import cmr_tb_decode_pkg::*;

  localparam int MAX_DCIS = 4096;
  localparam int MAX_EVENTS = 16384;
  localparam int MAX_STROBES = 4096;
  localparam int MAX_STATES = 64;
  localparam int EXPANSION_CYCLES = 96;
  localparam int CRC_LEN = 24;
  localparam logic [23:0] CRC24C_POLY = 24'hB2B117;

  // Register map
  localparam logic [11:0] CTRL = 12'h008;
  localparam logic [11:0] CFG = 12'h040;
  localparam logic [11:0] DEADLINE_GUARD = 12'h044;
  localparam logic [11:0] CYCLES_PER_MS = 12'h048;
  localparam logic [11:0] RNTI0 = 12'h080;
  localparam logic [11:0] PBCH_CFG = 12'h1C0;
  localparam logic [11:0] PBCH_KMASK = 12'h1C4;
  localparam logic [11:0] PBCH_KVAL = 12'h1C8;
  localparam logic [11:0] PBCH_DESC0 = 12'h1D0;
  localparam logic [11:0] UCI_DESC0 = 12'h200;
  localparam int NUM_RNTI = 8;
  localparam int NUM_PBCH = 4;
  localparam int NUM_UCI = 32;
  localparam int UCI_GROUP = 4;

  // Broadcast channel code
  localparam int PBCH_A = 32;
  localparam int PBCH_K = PBCH_A + CRC_LEN;
  localparam int PBCH_CHIPS = 128;
  localparam int GOLD_NC = 1600;
  localparam int TYPE_JOB = 1;
  localparam int TYPE_SUMMARY = 2;
  localparam int TYPE_PBCH = 3;
  localparam int TYPE_UCI = 4;
  localparam int STATUS_RANGE = 4;
  localparam int STATUS_FOUND = 0;
  localparam int STATUS_NOT_FOUND = 1;
  localparam int STATUS_ABORTED = 3;

  localparam int EVENT_STROBE = 0;
  localparam int EVENT_COMMIT = 1;
  localparam int EVENT_CANCEL = 2;
  localparam int EVENT_WRITE = 3;

  localparam int STROBE_UNKNOWN = 0;
  localparam int STROBE_OPENED = 1;
  localparam int STROBE_DROPPED = 2;

  localparam int STATUS_DCI = 0;
  localparam int STATUS_NO_DCI = 1;
  localparam int STATUS_DEADLINE = 2;
  localparam int STATUS_SCREENED = 4;
  localparam int NO_RNTI = 15;

  // CRC interleaver pattern for K = 164, TS 38.212 Table 5.3.1.1-1, as py3gpp
  // gives it. Information bit k of a path, in decoding order, is c(Pi(k)).
  // verilog_format: off
  localparam int INTERLEAVER_MAX[K_LIMIT] = '{
      0, 2, 4, 7, 9, 14, 19, 20, 24, 25, 26, 28, 31, 34, 42, 45,
      49, 50, 51, 53, 54, 56, 58, 59, 61, 62, 65, 66, 67, 69, 70, 71,
      72, 76, 77, 81, 82, 83, 87, 88, 89, 91, 93, 95, 98, 101, 104, 106,
      108, 110, 111, 113, 115, 118, 119, 120, 122, 123, 126, 127, 129, 132, 134, 138,
      139, 140, 1, 3, 5, 8, 10, 15, 21, 27, 29, 32, 35, 43, 46, 52,
      55, 57, 60, 63, 68, 73, 78, 84, 90, 92, 94, 96, 99, 102, 105, 107,
      109, 112, 114, 116, 121, 124, 128, 130, 133, 135, 141, 6, 11, 16, 22, 30,
      33, 36, 44, 47, 64, 74, 79, 85, 97, 100, 103, 117, 125, 131, 136, 142,
      12, 17, 23, 37, 48, 75, 80, 86, 137, 143, 13, 18, 38, 144, 39, 145,
      40, 146, 41, 147, 148, 149, 150, 151, 152, 153, 154, 155, 156, 157, 158, 159,
      160, 161, 162, 163
  };
  // verilog_format: on

  // PBCH fields of a bank as written, descriptor i at bits 16i+15:16i
  typedef struct packed {
    logic [9:0]  n_id;
    logic [1:0]  lmax;
    logic [31:0] mask;
    logic [31:0] kval;
    logic [63:0] desc;
  } pbch_regs_t;

  // Active bank fields that a record can be checked against
  typedef struct packed {
    logic [15:0]  gen;
    logic         pending;
    logic         expanding;
    logic [63:0]  last_open;
    logic [9:0]   cfg;
    logic [15:0]  guard;
    logic [19:0]  cycles_per_ms;
    logic [127:0] rntis;
    pbch_regs_t   pbch;
    logic [31:0]  uci_valid;
  } history_t;

  longint unsigned cycle = 0;
  int epoch = 0;
  bit was_running = 0;

  // DCIs sent, from dci.txt
  int dci_count = 0;
  int dci_epoch[MAX_DCIS];
  int dci_slot[MAX_DCIS];
  int dci_size[MAX_DCIS];
  logic [15:0] dci_rnti[MAX_DCIS];
  logic [23:0] dci_crc[MAX_DCIS];
  logic [63:0] dci_payload[MAX_DCIS][3];
  bit loaded = 0;

  // DCI records that the model expects, from expect.txt
  int model_count = 0;
  int model_epoch[MAX_DCIS];
  logic [15:0] model_slot[MAX_DCIS];
  int model_job[MAX_DCIS];
  int model_size[MAX_DCIS];
  logic [15:0] model_rnti[MAX_DCIS];
  logic [63:0] model_payload[MAX_DCIS][3];

  // PBCH tables and blocks sent, from pbch.txt, and the model's FOUND records
  int g_perm[PBCH_A];
  bit g_loaded = 0;
  int chip_ids[$];
  logic [PBCH_CHIPS-1:0] chip_words[$];
  int block_count = 0;
  int block_epoch[MAX_DCIS];
  int block_slot[MAX_DCIS];
  int block_nid[MAX_DCIS];
  int block_lmax[MAX_DCIS];
  logic [31:0] block_payload[MAX_DCIS];
  logic [23:0] block_crc[MAX_DCIS];
  int found_model_count = 0;
  int found_model_epoch[MAX_DCIS];
  logic [15:0] found_model_slot[MAX_DCIS];
  int found_model_job[MAX_DCIS];
  logic [31:0] found_model_payload[MAX_DCIS];

  // Record order per slot since reset: the next job index, the job records of
  // each status and type, and whether a PBCH record has come
  int slot_jobs[MAX_STROBES];
  int slot_dcis[MAX_STROBES];
  int slot_found[MAX_STROBES];
  int slot_ucis[MAX_STROBES];
  int slot_last_udesc[MAX_STROBES];
  bit slot_other[MAX_STROBES];
  int slot_deadline[MAX_STROBES];
  int slot_aborts[MAX_STROBES];
  int slot_screened[MAX_STROBES];
  int slot_last_pdesc[MAX_STROBES];
  bit slot_closed[MAX_STROBES];

  // What happened at the ports since the latest reset, in order
  int event_count = 0;
  int event_kind[MAX_EVENTS];
  longint unsigned event_cycle[MAX_EVENTS];
  int event_strobe[MAX_EVENTS];
  logic [11:0] event_address[MAX_EVENTS];
  logic [31:0] event_data[MAX_EVENTS];
  int strobe_count = 0;
  longint unsigned strobe_cycle[MAX_STROBES];
  int strobe_event[MAX_STROBES];
  int strobe_status[MAX_STROBES];

  // Replay of that history, branching where the port cannot tell whether a
  // strobe opened its slot
  history_t states[MAX_STATES];
  int state_count;
  history_t found[MAX_STATES];
  int found_count;
  logic [9:0] shadow_cfg;
  logic [15:0] shadow_guard;
  logic [19:0] shadow_cycles_per_ms;
  logic [127:0] shadow_rntis;
  pbch_regs_t shadow_pbch;
  logic [NUM_UCI-1:0] shadow_uci_valid;

  // Checkpoint after a strobe whose outcome is settled
  int check_event = -1;
  int check_strobe = -1;
  history_t check_states[MAX_STATES];
  int check_count = 0;
  logic [9:0] check_cfg;
  logic [15:0] check_guard;
  logic [19:0] check_cycles_per_ms;
  logic [127:0] check_rntis;
  pbch_regs_t check_pbch_regs;
  logic [NUM_UCI-1:0] check_uci_valid;

  // Received record
  logic [63:0] beats[8];
  int beat_count = 0;
  longint unsigned first_beat_cycle = 0;

  // Figures for the log
  int crcs_checked = 0;
  int codewords_checked = 0;
  int dcis_found = 0;
  int shared_false_alarms = 0;
  int records_checked = 0;
  int pbch_crcs_checked = 0;
  int pbch_codewords_checked = 0;
  int pbch_found = 0;
  int pbch_shared_false_alarms = 0;
  int pbch_records_checked = 0;
  int order_checked = 0;
  int deadlines_timed = 0;
  longint unsigned deadline_margin = 0;

  function automatic void fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endfunction

  // CRC24C over 24 leading ones and the payload, with the RNTI on the last 16
  // CRC bits. Bit 23 of the result is p_0.
  function automatic logic [23:0] dci_crc_of(input logic [63:0] payload[3], input int size,
                                             input logic [15:0] rnti);
    logic [23:0] register;
    logic feedback;
    logic data;
    register = '0;
    for (int i = 0; i < CRC_LEN + size; i++) begin
      data = i < CRC_LEN ? 1'b1 : payload[(i-CRC_LEN)/64][63-(i-CRC_LEN)%64];
      feedback = register[23] ^ data;
      register = register << 1;
      if (feedback) register ^= CRC24C_POLY;
    end
    return register ^ {8'h00, rnti};
  endfunction

  function automatic logic [63:0] payload_mask(input int word, input int size);
    int bits;
    bits = size - 64 * word;
    if (bits <= 0) return '0;
    if (bits >= 64) return '1;
    return ~(64'hFFFF_FFFF_FFFF_FFFF >> bits);
  endfunction

  // dci.txt: D epoch slot A rnti crc word0 word1 word2
  task automatic load(input string name);
    int file;
    string line;
    int count;
    logic [63:0] words[3];
    file = $fopen(name, "r");
    if (file == 0) fail({"cannot open ", name});
    while (!$feof(
        file
    )) begin
      if ($fgets(line, file) == 0) break;
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#" || line == "end") continue;
      if (dci_count == MAX_DCIS) fail("dci.txt holds more DCIs than the checker");
      count = $sscanf(
          line,
          "D %d %d %d %h %h %h %h %h",
          dci_epoch[dci_count],
          dci_slot[dci_count],
          dci_size[dci_count],
          dci_rnti[dci_count],
          dci_crc[dci_count],
          words[0],
          words[1],
          words[2]
      );
      if (count != 8) fail({"dci.txt: cannot parse ", line});
      for (int w = 0; w < 3; w++) dci_payload[dci_count][w] = words[w];

      // py3gpp wrote the CRC, so this compares our CRC with it once per DCI
      if (dci_crc_of(words, dci_size[dci_count], dci_rnti[dci_count]) != dci_crc[dci_count])
        fail($sformatf(
             "testbench CRC %06h differs from py3gpp's %06h for %s",
             dci_crc_of(
                 words, dci_size[dci_count], dci_rnti[dci_count]
             ),
             dci_crc[dci_count],
             line
             ));
      dci_count++;
    end
    $fclose(file);
    load_model({name.substr(0, name.len() - 8), "expect.txt"});
    load_pbch({name.substr(0, name.len() - 8), "pbch.txt"});
    loaded = 1;
  endtask

  // pbch.txt beside dci.txt: G, the chips of each N_ID and the blocks sent
  task automatic load_pbch(input string name);
    int file;
    string line;
    string kind;
    int index;
    int value;
    int n_id;
    logic [31:0] words[4];
    logic [PBCH_CHIPS-1:0] chips;
    file = $fopen(name, "r");
    if (file == 0) fail({"cannot open ", name});
    while (!$feof(
        file
    )) begin
      if ($fgets(line, file) == 0) break;
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#" || line == "end") continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "G") begin
        if ($sscanf(line, "G %d %d", index, value) != 2 || index < 0 || index >= PBCH_A)
          fail({"pbch.txt: cannot parse ", line});
        g_perm[index] = value;
        if (index == PBCH_A - 1) g_loaded = 1;
      end else if (kind == "C") begin
        if ($sscanf(line, "C %d %h %h %h %h", n_id, words[0], words[1], words[2], words[3]) != 5)
          fail({"pbch.txt: cannot parse ", line});
        chips = {words[3], words[2], words[1], words[0]};

        // py3gpp wrote the chips, so this compares our Gold sequence with it once per N_ID
        if (gold_chips(n_id) != chips)
          fail($sformatf("testbench chips of N_ID %0d differ from py3gpp's", n_id));
        chip_ids.push_back(n_id);
        chip_words.push_back(chips);
      end else if (kind == "P") begin
        if (block_count == MAX_DCIS) fail("pbch.txt holds more blocks than the checker");
        if ($sscanf(
                line,
                "P %d %d %d %d %h %h",
                block_epoch[block_count],
                block_slot[block_count],
                block_nid[block_count],
                block_lmax[block_count],
                block_payload[block_count],
                block_crc[block_count]
            ) != 6)
          fail({"pbch.txt: cannot parse ", line});
        if (!g_loaded) fail("pbch.txt: a block comes before the G table");

        // py3gpp wrote the CRC, so this compares our CRC input and CRC with it once per block
        if (pbch_crc(
                record_order(
                    block_payload[block_count]
                ),
                block_nid[block_count],
                2'(block_lmax[block_count])
            ) != block_crc[block_count])
          fail($sformatf("testbench PBCH CRC differs from py3gpp's for %s", line));
        block_count++;
      end else begin
        fail({"pbch.txt: cannot parse ", line});
      end
    end
    $fclose(file);
  endtask

  // expect.txt beside dci.txt: the DCI records of the model, primary beats only
  task automatic load_model(input string name);
    int file;
    string line;
    string kind;
    int q;
    int epoch_of_queue;
    int count;
    int flags;
    int group;
    int beats;
    int alt;
    int alt2;
    logic [63:0] data;
    logic [63:0] mask;
    logic [63:0] record[8];
    file = $fopen(name, "r");
    if (file == 0) fail({"cannot open ", name});
    epoch_of_queue = 0;
    while (!$feof(
        file
    )) begin
      if ($fgets(line, file) == 0) break;
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#" || line == "end") continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "Q") begin
        if ($sscanf(line, "Q %d %d %d", q, epoch_of_queue, count) != 3)
          fail({"expect.txt: cannot parse ", line});
      end else if (kind == "C") begin
        continue;
      end else if (kind == "R") begin
        if ($sscanf(line, "R %d %d %d %d %d", flags, group, beats, alt, alt2) != 5)
          fail({"expect.txt: cannot parse ", line});
        for (int b = 0; b < beats + alt + alt2; b++) begin
          if ($fgets(line, file) == 0 || $sscanf(line, "%h %h", data, mask) != 2)
            fail({"expect.txt: cannot parse beat ", line});
          if (b < 8) record[b] = data;
        end
        if (beats == 3 && record[0][63:60] == TYPE_PBCH && record[0][59:58] == STATUS_FOUND) begin
          if (found_model_count == MAX_DCIS)
            fail("expect.txt holds more PBCH blocks than the checker");
          found_model_epoch[found_model_count] = epoch_of_queue;
          found_model_slot[found_model_count] = record[0][55:40];
          found_model_job[found_model_count] = int'(record[0][23:18]);
          found_model_payload[found_model_count] = record_order(record[2][63:32]);
          found_model_count++;
        end
        if (beats >= 2 && record[0][63:60] == 4'd1 && record[0][59:58] == STATUS_DCI) begin
          if (model_count == MAX_DCIS) fail("expect.txt holds more DCIs than the checker");
          model_epoch[model_count] = epoch_of_queue;
          model_slot[model_count]  = record[0][55:40];
          model_job[model_count]   = int'(record[0][23:18]);
          model_size[model_count]  = int'(record[1][63:56]);
          model_rnti[model_count]  = record[1][51:36];
          for (int w = 0; w < 3; w++)
          model_payload[model_count][w] = w + 2 < beats && w + 2 < 8 ? record[w+2] : '0;
          model_count++;
        end
      end else if (kind != "G") begin
        fail({"expect.txt: cannot parse ", line});
      end
    end
    $fclose(file);
  endtask

  // History

  function automatic void add_event(input int kind, input int strobe, input logic [11:0] address,
                                    input logic [31:0] data);
    if (event_count == MAX_EVENTS) fail("more port events since reset than the checker holds");
    event_kind[event_count] = kind;
    event_cycle[event_count] = cycle;
    event_strobe[event_count] = strobe;
    event_address[event_count] = address;
    event_data[event_count] = data;
    event_count++;
  endfunction

  function automatic void clear_history();
    event_count  = 0;
    strobe_count = 0;
    order_reset();
    check_event  = -1;
    check_strobe = -1;
  endfunction

  function automatic void add_state(input history_t state);
    for (int i = 0; i < state_count; i++) if (states[i] == state) return;
    if (state_count == MAX_STATES) fail("too many configuration histories to follow");
    states[state_count] = state;
    state_count++;
  endfunction

  function automatic void shadow_write(input logic [11:0] address, input logic [31:0] data);
    if (address == CFG) shadow_cfg = data[9:0] & 10'h133;
    else if (address == DEADLINE_GUARD) shadow_guard = data[15:0];
    else if (address == CYCLES_PER_MS) shadow_cycles_per_ms = data[19:0];
    else if (address >= RNTI0 && address < RNTI0 + 4 * NUM_RNTI)
      shadow_rntis[16*((address-RNTI0)/4)+:16] = data[15:0];
    else if (address == PBCH_CFG) begin
      shadow_pbch.n_id = data[9:0];
      shadow_pbch.lmax = data[17:16];
    end else if (address == PBCH_KMASK) shadow_pbch.mask = data;
    else if (address == PBCH_KVAL) shadow_pbch.kval = data;
    else if (address >= PBCH_DESC0 && address < PBCH_DESC0 + 4 * NUM_PBCH)
      shadow_pbch.desc[16*((address-PBCH_DESC0)/4)+:16] = data[15:0] & 16'h77F1;
    else if (uci_low_register(address)) shadow_uci_valid[(address-UCI_DESC0)/8] = data[0];
  endfunction

  // VALID word of a UCI descriptor, which the phone build refuses
  function automatic bit uci_low_register(input logic [11:0] address);
    return address >= UCI_DESC0 && address < UCI_DESC0 + 8 * NUM_UCI && address[2:0] == 3'd0;
  endfunction

  // Expansion takes one more cycle per group of four UCI descriptors with a VALID one
  function automatic int expansion_cycles(input logic [NUM_UCI-1:0] valid);
    int groups;
    groups = 0;
    for (int g = 0; g < NUM_UCI / UCI_GROUP; g++)
    if (valid[UCI_GROUP*g+:UCI_GROUP] != '0) groups++;
    return EXPANSION_CYCLES + groups;
  endfunction

  function automatic bit pbch_register(input logic [11:0] address);
    return address == PBCH_CFG || address == PBCH_KMASK || address == PBCH_KVAL ||
        (address >= PBCH_DESC0 && address < PBCH_DESC0 + 4 * NUM_PBCH);
  endfunction

  // Replays the history up to strobe target. found holds the states right
  // after it: those in which it opened its slot, or all of them.
  function automatic void replay(input int target, input bit opened_only);
    history_t reset_state;
    history_t state;
    history_t previous[MAX_STATES];
    int previous_count;
    int start;
    bit opened;
    bit may_open;
    bit may_drop;
    if (check_strobe >= 0 && check_strobe < target) begin
      start = check_event + 1;
      state_count = check_count;
      for (int i = 0; i < check_count; i++) states[i] = check_states[i];
      shadow_cfg = check_cfg;
      shadow_guard = check_guard;
      shadow_cycles_per_ms = check_cycles_per_ms;
      shadow_rntis = check_rntis;
      shadow_pbch = check_pbch_regs;
      shadow_uci_valid = check_uci_valid;
    end else begin
      start = 0;
      reset_state = '0;
      reset_state.cfg = 10'h003;
      reset_state.guard = 16'h0800;
      reset_state.cycles_per_ms = 20'h61A80;
      state_count = 1;
      states[0] = reset_state;
      shadow_cfg = reset_state.cfg;
      shadow_guard = reset_state.guard;
      shadow_cycles_per_ms = reset_state.cycles_per_ms;
      shadow_rntis = '0;
      shadow_pbch = '0;
      shadow_uci_valid = '0;
    end
    found_count = 0;

    for (int e = start; e < event_count; e++) begin
      case (event_kind[e])
        EVENT_COMMIT: for (int i = 0; i < state_count; i++) states[i].pending = 1'b1;
        EVENT_CANCEL: for (int i = 0; i < state_count; i++) states[i].pending = 1'b0;
        EVENT_WRITE:  shadow_write(event_address[e], event_data[e]);
        default: begin
          previous_count = state_count;
          for (int i = 0; i < state_count; i++) previous[i] = states[i];
          state_count = 0;
          for (int i = 0; i < previous_count; i++) begin
            state = previous[i];

            // Expansion runs for 96 + G cycles after an opening strobe
            if (state.expanding &&
                event_cycle[e] - state.last_open > expansion_cycles(state.uci_valid)) begin
              state.expanding = 1'b0;
              state.last_open = '0;
            end
            may_open = !state.expanding && strobe_status[event_strobe[e]] != STROBE_DROPPED;
            may_drop = strobe_status[event_strobe[e]] != STROBE_OPENED;
            if (may_open) begin
              history_t next;
              next = state;
              if (next.pending) begin
                next.gen++;
                next.pending = 1'b0;
                next.cfg = shadow_cfg;
                next.guard = shadow_guard;
                next.cycles_per_ms = shadow_cycles_per_ms;
                next.rntis = shadow_rntis;
                next.pbch = shadow_pbch;
                next.uci_valid = shadow_uci_valid;
              end
              next.expanding = 1'b1;
              next.last_open = event_cycle[e];
              add_state(next);
              if (event_strobe[e] == target) begin
                found[found_count] = next;
                found_count++;
              end
            end
            if (may_drop) begin
              add_state(state);
              if (event_strobe[e] == target && !opened_only) begin
                found[found_count] = state;
                found_count++;
              end
            end
          end
          if (event_strobe[e] == target) return;
        end
      endcase
    end
    fail($sformatf("strobe %0d is not in the history", target));
  endfunction

  // Keep the states after strobe slot that agree with its observed generation
  function automatic void settle(input int slot, input logic [15:0] gen);
    bit known;
    known = 1;
    for (int t = 0; t <= slot; t++) if (strobe_status[t] == STROBE_UNKNOWN) known = 0;
    if (!known || slot <= check_strobe) return;
    check_count = 0;
    for (int i = 0; i < found_count; i++)
    if (found[i].gen == gen) begin
      check_states[check_count] = found[i];
      check_count++;
    end
    check_strobe = slot;
    check_event = strobe_event[slot];
    check_cfg = shadow_cfg;
    check_guard = shadow_guard;
    check_cycles_per_ms = shadow_cycles_per_ms;
    check_rntis = shadow_rntis;
    check_pbch_regs = shadow_pbch;
    check_uci_valid = shadow_uci_valid;
  endfunction

  function automatic void mark(input int slot, input int status, input string what);
    if (slot < 0 || slot >= strobe_count)
      fail($sformatf("%s names slot %0d, but %0d strobes came since reset", what, slot, strobe_count
           ));
    if (strobe_status[slot] != STROBE_UNKNOWN && strobe_status[slot] != status)
      fail($sformatf(
           "%s reports slot %0d %s, which an earlier record contradicts",
           what,
           slot,
           status == STROBE_OPENED ? "opened" : "dropped"
           ));
    strobe_status[slot] = status;
  endfunction

  // Slot index of a 16-bit SLOT field: the latest strobe with those low bits
  function automatic int slot_index(input logic [15:0] field);
    for (int t = strobe_count - 1; t >= 0; t--) if (t[15:0] == field) return t;
    return -1;
  endfunction

  // Records

  function automatic string gens_found();
    string text;
    text = "";
    for (int i = 0; i < found_count; i++) text = {text, $sformatf(" %0d", found[i].gen)};
    return text;
  endfunction

  function automatic void check_generation(input int slot, input logic [15:0] gen,
                                           input string what);
    bit match;
    replay(slot, 1);
    if (found_count == 0)
      fail($sformatf("%s of slot %0d, which no history of the ports lets open", what, slot));
    match = 0;
    for (int i = 0; i < found_count; i++) if (found[i].gen == gen) match = 1;
    if (!match)
      fail($sformatf(
           "%s of slot %0d carries GEN %0d, the commits seen give%s", what, slot, gen, gens_found()
           ));
    settle(slot, gen);
  endfunction

  function automatic bit same_payload(input logic [63:0] left[3], input logic [63:0] right[3],
                                      input int size);
    for (int w = 0; w < 3; w++) if (((left[w] ^ right[w]) & payload_mask(w, size)) != 0) return 0;
    return 1;
  endfunction

  // The codeword that the core decided for a DCI record: the reported path is
  // the live path of best metric (lower slot on a tie), its bits are put back
  // in CRC-interleaver order, and the 24 CRC bits it carries must equal the
  // CRC of the record's payload under the record's RNTI.
  function automatic void check_codeword(input int slot, input entry_t entry,
                                         input logic [63:0] payload[3], input int size,
                                         input int index, input logic [15:0] rnti);
    int path;
    int k;
    int written;
    int lowest;
    logic [K_LIMIT-1:0] c;
    logic [23:0] crc;
    logic [23:0] decided;
    if (!entry.decoded || entry.aborted)
      fail($sformatf(
           "DCI of slot %0d job %0d was not made from a finished core result", slot, entry.job));
    if (entry.job != beats[0][23:18] || entry.desc != beats[0][17:12] ||
        entry.cce != beats[0][11:5] || entry.al != beats[0][4:2] ||
        entry.size != beats[0][1:0] || int'(entry.a) != size)
      fail($sformatf(
           "DCI of slot %0d job %0d differs from the job of its core result", slot, beats[0][23:18]
           ));

    path = -1;
    for (int p = 0; p < PATHS; p++)
    if (entry.occupied[p] && entry.alive[p] && (path < 0 || entry.metric[p] < entry.metric[path]))
      path = p;
    if (path < 0)
      fail($sformatf("DCI of slot %0d job %0d from a core result with no live path", slot, entry.job
           ));

    // Interleaver of K bits: the entries of the K = 164 pattern that are at
    // least 164 - K, lowered by 164 - K
    k = size + CRC_LEN;
    c = '0;
    written = 0;
    for (int m = 0; m < K_LIMIT; m++) begin
      if (INTERLEAVER_MAX[m] < K_LIMIT - k) continue;
      c[INTERLEAVER_MAX[m]-(K_LIMIT-k)] = entry.info[path][written];
      written++;
    end

    for (int i = 0; i < size; i++)
    if (c[i] != payload[i/64][63-i%64])
      fail($sformatf(
           "DCI of slot %0d job %0d: payload bit %0d differs from path %0d of the core result",
           slot,
           entry.job,
           i,
           path
           ));
    crc = dci_crc_of(payload, size, rnti);
    for (int j = 0; j < CRC_LEN; j++) decided[23-j] = c[size+j];
    if (decided != crc)
      fail($sformatf(
           "DCI of slot %0d job %0d: path %0d carries CRC %06h, its payload under RNTI %04h gives %06h",
           slot,
           entry.job,
           path,
           decided,
           rnti,
           crc
           ));

    lowest = -1;
    for (int r = NUM_RNTI - 1; r >= 0; r--) if (entry.mask[path][r]) lowest = r;
    if (lowest != index)
      fail($sformatf(
           "DCI of slot %0d job %0d reports RNTI index %0d, path %0d keeps mask %02h",
           slot,
           entry.job,
           index,
           path,
           entry.mask[path]
           ));
    codewords_checked++;
  endfunction

  // Found against sent: a DCI that was not sent in its slot is a false alarm,
  // which passes only when the model reports the same record
  function automatic void check_against_sent(input int slot, input logic [63:0] payload[3],
                                             input int size, input logic [15:0] rnti,
                                             input int job);
    logic [23:0] crc;
    bit sent;
    bit expected;
    crc  = dci_crc_of(payload, size, rnti);
    sent = 0;
    for (int d = 0; d < dci_count; d++)
    if (dci_epoch[d] == epoch && dci_slot[d] == slot && dci_size[d] == size && same_payload(
            payload, dci_payload[d], size
        ) && dci_crc[d] == crc)
      sent = 1;
    expected = 0;
    for (int m = 0; m < model_count; m++)
    if (model_epoch[m] == epoch && model_slot[m] == slot[15:0] && model_job[m] == job &&
        model_size[m] == size && model_rnti[m] == rnti &&
        same_payload(
            payload, model_payload[m], size
        ))
      expected = 1;
    if (sent && expected) begin
      crcs_checked++;
      dcis_found++;
    end else if (expected) begin
      shared_false_alarms++;
      $display(
          "Invariants: slot %0d job %0d reports a DCI (A %0d, RNTI %04h) that was not sent, as the model does",
          slot, job, size, rnti);
    end else if (sent) begin
      fail($sformatf(
           "DCI of slot %0d job %0d (A %0d, RNTI %04h) was sent, but the model does not find it there",
           slot,
           job,
           size,
           rnti
           ));
    end else begin
      fail($sformatf(
           "DCI of slot %0d job %0d (A %0d, RNTI %04h) was never sent and the model does not report it",
           slot,
           job,
           size,
           rnti
           ));
    end
  endfunction

  function automatic void check_dci(input int slot, input logic [15:0] gen, input bit tapped,
                                    input entry_t entry);
    int size;
    int index;
    int job;
    logic [15:0] rnti;
    logic [63:0] payload[3];
    bit rnti_ok;
    size  = int'(beats[1][63:56]);
    index = int'(beats[1][55:52]);
    rnti  = beats[1][51:36];
    job   = int'(beats[0][23:18]);
    for (int w = 0; w < 3; w++) payload[w] = w + 2 < beat_count ? beats[w+2] : '0;

    // What the record alone allows: RNTI[RIDX] of the slot's generation, and
    // nothing past A in the payload
    rnti_ok = 0;
    if (index < NUM_RNTI)
      for (int i = 0; i < found_count; i++)
      if (found[i].gen == gen && found[i].rntis[16*index+:16] == rnti) rnti_ok = 1;
    if (!rnti_ok)
      fail(
          $sformatf(
          "DCI of slot %0d reports RNTI %04h at index %0d, not in its RNTI table", slot, rnti, index
          ));
    if (size < 12 || size > 140 || beat_count != 2 + (size + 63) / 64)
      fail($sformatf("DCI of slot %0d: A %0d in a record of %0d beats", slot, size, beat_count));
    for (int w = 0; w < 3; w++)
    if ((payload[w] & ~payload_mask(w, size)) != 0)
      fail($sformatf("DCI of slot %0d: payload bits set past A = %0d", slot, size));

    if (tapped) check_codeword(slot, entry, payload, size, index, rnti);
    check_against_sent(slot, payload, size, rnti, job);
  endfunction

  // A job can only be retired by the deadline once its slot is past it. The slot
  // time comes from the bank after the strobe that loads the deadline and the
  // guard from the slot's own snapshot, and where the history leaves either
  // open the earliest expiry is taken.
  function automatic void check_deadline(input int slot);
    longint unsigned earliest;
    longint unsigned expiry;
    longint value;
    logic [15:0] guard;
    if (slot + 1 >= strobe_count)
      fail($sformatf("DEADLINE record of slot %0d before the strobe that loads its deadline", slot
           ));
    replay(slot, 1);
    guard = '0;
    for (int i = 0; i < found_count; i++) if (found[i].guard > guard) guard = found[i].guard;
    replay(slot + 1, 0);
    earliest = 0;
    for (int i = 0; i < found_count; i++) begin
      value  = longint'(found[i].cycles_per_ms >> found[i].cfg[5:4]) - longint'(guard);
      expiry = strobe_cycle[slot+1] + 2 + (value < 1 ? 0 : value);
      if (i == 0 || expiry < earliest) earliest = expiry;
    end
    if (first_beat_cycle < earliest)
      fail($sformatf(
           "DEADLINE record of slot %0d leaves in cycle %0d, before its deadline at %0d",
           slot,
           first_beat_cycle,
           earliest
           ));
    if (deadlines_timed == 0 || first_beat_cycle - earliest < deadline_margin)
      deadline_margin = first_beat_cycle - earliest;
    deadlines_timed++;
  endfunction

  function automatic void check_record();
    int kind;
    int slot;
    int first;
    int count;
    logic [15:0] gen;
    bit tapped;
    entry_t entry;
    kind = int'(beats[0][63:60]);
    gen = beats[0][39:24];
    slot = slot_index(beats[0][55:40]);

    // Every record but an overrun summary entered the FIFO with a close token
    tapped = 0;
    entry = '0;
    if (tap_present && !(kind == 2 && beats[0][57])) begin
      if (entered.size() == 0) fail("record on the result stream that never entered the FIFO");
      entry  = entered.pop_front();
      tapped = 1;
      if (entry.summary != (kind == 2) || (kind != 2 && entry.job != beats[0][23:18]))
        fail($sformatf("record of slot %0d is not the one that entered the FIFO next", slot));
    end
    if (kind == 2 && beats[0][57]) begin
      first = slot;
      count = int'(beats[1][31:16]);
      if (first < 1 || count < 1)
        fail($sformatf("overrun summary for slot %0d and %0d slots", beats[0][55:40], count));
      for (int t = first; t < first + count; t++) mark(t, STROBE_DROPPED, "overrun summary");
      mark(first - 1, STROBE_OPENED, "overrun summary");
      check_generation(first - 1, gen, "overrun summary");
    end else if (kind == TYPE_JOB || kind == TYPE_SUMMARY || kind == TYPE_PBCH ||
                 kind == TYPE_UCI) begin
      mark(slot, STROBE_OPENED, kind == TYPE_SUMMARY ? "summary" : "job record");
      check_generation(slot, gen, kind == TYPE_SUMMARY ? "summary" : "job record");
      check_order(slot, kind);
      if (kind != TYPE_SUMMARY && (record_status(kind) == STATUS_DEADLINE ||
          record_status(kind) == STATUS_ABORTED) && beats[0][56])
        fail($sformatf("retired record of slot %0d job %0d carries INCOMPLETE", slot,
                       beats[0][23:18]));
      if (kind == TYPE_UCI) check_uci(slot);
      if (kind == TYPE_JOB && record_status(kind) == STATUS_SCREENED) check_screened(slot);
      if (kind == TYPE_JOB && record_status(kind) == STATUS_DCI)
        check_dci(slot, gen, tapped, entry);
      if (kind == TYPE_PBCH) check_pbch(slot, gen, tapped, entry);
      if (kind != TYPE_SUMMARY && record_status(kind) == STATUS_DEADLINE) check_deadline(slot);
    end else begin
      fail($sformatf("record of unknown type %0d", kind));
    end
    records_checked++;
  endfunction

  // Record order: every job of a slot yields one record, in job order, PBCH
  // records after every PDCCH record and in PBCH descriptor order, then the
  // summary, whose counts match the records before it

  function automatic void order_reset();
    for (int t = 0; t < MAX_STROBES; t++) begin
      slot_jobs[t] = 0;
      slot_dcis[t] = 0;
      slot_found[t] = 0;
      slot_deadline[t] = 0;
      slot_aborts[t] = 0;
      slot_screened[t] = 0;
      slot_last_pdesc[t] = -1;
      slot_last_udesc[t] = -1;
      slot_ucis[t] = 0;
      slot_other[t] = 0;
      slot_closed[t] = 0;
    end
  endfunction

  initial order_reset();

  // STATUS is three bits wide in a UCI record and two bits in the others. A
  // SCREENED job record (4 in bits 59:57) has the bits of DEADLINE in beat 0,
  // so it is told apart by P, at least 1, in the METRIC field of beat 1. A job
  // record with bit 57 set is taken as SCREENED too, and the testbench compares
  // its STATUS with the model's.
  function automatic int record_status(input int kind);
    if (kind == TYPE_UCI) return int'(beats[0][59:57]);
    if (kind == TYPE_JOB && (beats[0][57] ||
        (beats[0][59:57] == 3'(STATUS_SCREENED) && beats[1][35:16] != '0)))
      return STATUS_SCREENED;
    return int'(beats[0][59:58]);
  endfunction

  // Fields that a SCREENED record must carry: no payload, no RNTI, P in the
  // low 16 bits of METRIC and CYCLES 0
  function automatic void check_screened(input int slot);
    if (beat_count != 2)
      fail($sformatf("SCREENED record of slot %0d job %0d in %0d beats", slot, beats[0][23:18],
                     beat_count));
    if (beats[1][55:52] != 4'(NO_RNTI) || beats[1][35:32] != '0 || beats[1][15:0] != '0)
      fail($sformatf("SCREENED record of slot %0d job %0d with RIDX %0d, METRIC %0h, CYCLES %0d",
                     slot, beats[0][23:18], beats[1][55:52], beats[1][35:16], beats[1][15:0]));
    if (beats[1][63:56] < 8'd12 || beats[1][63:56] > 8'd140)
      fail($sformatf("SCREENED record of slot %0d job %0d with A %0d", slot, beats[0][23:18],
                     beats[1][63:56]));
  endfunction

  // Fields that a UCI record of any status must carry
  function automatic void check_uci(input int slot);
    int status;
    int size;
    status = record_status(TYPE_UCI);
    size = int'(beats[1][63:53]);
    if (status > STATUS_RANGE)
      fail($sformatf("UCI record of slot %0d with status %0d", slot, status));
    if (beats[0][56] && status != STATUS_NOT_FOUND)
      fail($sformatf("UCI record of slot %0d carries INCOMPLETE without NOT_FOUND", slot));
    if (status != STATUS_FOUND && beats[1][31:16] != '0)
      fail($sformatf("UCI record of slot %0d carries a metric without FOUND", slot));
    if (status >= STATUS_DEADLINE && beats[1][15:0] != '0)
      fail($sformatf("retired or RANGE UCI record of slot %0d carries cycles", slot));
    if (beat_count != (status == STATUS_FOUND ? 2 + (size + 63) / 64 : 2))
      fail($sformatf("UCI record of slot %0d, status %0d, A %0d, in %0d beats", slot, status,
                     size, beat_count));
    if (status == STATUS_FOUND && (size < 12 || size > 153))
      fail($sformatf("UCI record of slot %0d is FOUND with A %0d", slot, size));
  endfunction

  function automatic void check_order(input int slot, input int kind);
    int status;
    status = record_status(kind);
    if (slot_closed[slot]) fail($sformatf("record of slot %0d after the slot's summary", slot));
    if (kind == TYPE_SUMMARY) begin
      if (int'(beats[0][23:18]) != slot_jobs[slot] || int'(beats[0][17:12]) != slot_dcis[slot] ||
          int'(beats[0][11:6]) != slot_deadline[slot] || int'(beats[0][5:0]) != slot_aborts[slot] ||
          int'(beats[1][34:32]) != slot_found[slot] || int'(beats[1][5:0]) != slot_ucis[slot] ||
          int'(beats[1][11:6]) != slot_screened[slot])
        fail($sformatf(
             "summary of slot %0d counts JOBS %0d DCIS %0d DEADLINE %0d ABORTS %0d PBCHS %0d SCREENED %0d, its records give %0d %0d %0d %0d %0d %0d",
             slot,
             beats[0][23:18],
             beats[0][17:12],
             beats[0][11:6],
             beats[0][5:0],
             beats[1][34:32],
             beats[1][11:6],
             slot_jobs[slot],
             slot_dcis[slot],
             slot_deadline[slot],
             slot_aborts[slot],
             slot_found[slot],
             slot_screened[slot]
             ));
      slot_closed[slot] = 1;
      order_checked++;
      return;
    end
    if (int'(beats[0][23:18]) != slot_jobs[slot])
      fail($sformatf(
           "record of slot %0d carries JOB %0d where job %0d is next",
           slot,
           beats[0][23:18],
           slot_jobs[slot]
           ));
    if (kind == TYPE_JOB && slot_last_pdesc[slot] >= 0)
      fail($sformatf("PDCCH job record of slot %0d after a PBCH record", slot));
    if (kind == TYPE_UCI) begin
      if (slot_other[slot])
        fail($sformatf("UCI record of slot %0d after a PDCCH or PBCH record", slot));
      if (int'(beats[0][16:12]) <= slot_last_udesc[slot])
        fail($sformatf(
             "UCI record of slot %0d for descriptor %0d after one for descriptor %0d",
             slot,
             beats[0][16:12],
             slot_last_udesc[slot]
             ));
      slot_last_udesc[slot] = int'(beats[0][16:12]);
      if (status == STATUS_FOUND) slot_ucis[slot]++;
    end else begin
      slot_other[slot] = 1;
    end
    if (kind == TYPE_PBCH) begin
      if (int'(beats[0][13:12]) <= slot_last_pdesc[slot])
        fail($sformatf(
             "PBCH record of slot %0d for descriptor %0d after one for descriptor %0d",
             slot,
             beats[0][13:12],
             slot_last_pdesc[slot]
             ));
      slot_last_pdesc[slot] = int'(beats[0][13:12]);
      if (status == STATUS_FOUND) slot_found[slot]++;
    end
    if (kind == TYPE_JOB && status == STATUS_DCI) slot_dcis[slot]++;
    if (status == STATUS_DEADLINE) slot_deadline[slot]++;
    if (status == STATUS_ABORTED) slot_aborts[slot]++;
    if (kind == TYPE_JOB && status == STATUS_SCREENED) slot_screened[slot]++;
    slot_jobs[slot]++;
  endfunction

  // Broadcast channel

  // Payload as a record carries it (a_i in bit 31 - i) to a_i in bit i
  function automatic logic [31:0] record_order(input logic [31:0] word);
    logic [31:0] a;
    for (int i = 0; i < PBCH_A; i++) a[i] = word[31-i];
    return a;
  endfunction

  // c(0) to c(127) of the Gold sequence of TS 38.211 section 5.2.1, c(n) in bit n
  function automatic logic [PBCH_CHIPS-1:0] gold_chips(input int c_init);
    logic [30:0] x1;
    logic [30:0] x2;
    logic [PBCH_CHIPS-1:0] chips;
    x1 = 31'd1;
    x2 = 31'(c_init);
    chips = '0;
    for (int n = 0; n < GOLD_NC + PBCH_CHIPS; n++) begin
      if (n >= GOLD_NC) chips[n-GOLD_NC] = x1[0] ^ x2[0];
      x1 = {x1[3] ^ x1[0], x1[30:1]};
      x2 = {x2[3] ^ x2[2] ^ x2[1] ^ x2[0], x2[30:1]};
    end
    return chips;
  endfunction

  function automatic logic [PBCH_CHIPS-1:0] chips_of(input int n_id);
    foreach (chip_ids[i]) if (chip_ids[i] == n_id) return chip_words[i];
    chip_ids.push_back(n_id);
    chip_words.push_back(gold_chips(n_id));
    return chip_words[chip_words.size()-1];
  endfunction

  // Payload bits that the first scrambling leaves alone
  function automatic logic [31:0] unscrambled(input logic [1:0] lmax);
    return lmax == 2'd2 ? 32'hF600_0000 : 32'h1600_0000;
  endfunction

  function automatic logic [31:0] applied_mask(input pbch_regs_t regs);
    return regs.mask[25] && regs.mask[26] ? regs.mask : regs.mask & unscrambled(regs.lmax);
  endfunction

  // CRC input c_0 to c_31 (c_m in bit m) of payload a (a_i in bit i): payload
  // interleaving, then the first scrambling with v' from a_25 and a_26
  function automatic logic [31:0] crc_input(input logic [31:0] a, input int n_id,
                                            input logic [1:0] lmax);
    logic [31:0] c;
    logic [31:0] plain;
    logic [PBCH_CHIPS-1:0] chips;
    int start;
    int j;
    if (!g_loaded) fail("PBCH record to check, but pbch.txt holds no G table");
    chips = chips_of(n_id);
    plain = unscrambled(lmax);
    start = (2 * int'(a[25]) + int'(a[26])) * (lmax == 2'd2 ? 26 : 29);
    c = '0;
    j = 0;
    for (int m = 0; m < PBCH_A; m++) begin
      for (int i = 0; i < PBCH_A; i++) begin
        if (g_perm[i] != m) continue;
        c[m] = a[i];
        if (!plain[i]) begin
          c[m] ^= chips[start+j];
          j++;
        end
      end
    end
    return c;
  endfunction

  // CRC24C of the CRC input with no leading ones, p_0 in bit 23
  function automatic logic [23:0] crc_plain(input logic [31:0] c);
    logic [23:0] register;
    logic feedback;
    register = '0;
    for (int m = 0; m < PBCH_A; m++) begin
      feedback = register[23] ^ c[m];
      register = register << 1;
      if (feedback) register ^= CRC24C_POLY;
    end
    return register;
  endfunction

  function automatic logic [23:0] pbch_crc(input logic [31:0] a, input int n_id,
                                           input logic [1:0] lmax);
    return crc_plain(crc_input(a, n_id, lmax));
  endfunction

  // The path the core decided for a FOUND record: its information bits in
  // decoding order skip the known CRC-input positions, so the known values
  // are put back at theirs. The CRC input must be that of the record's payload
  // and the 24 CRC bits the CRC24C of it.
  function automatic void check_pbch_codeword(input int slot, input entry_t entry,
                                              input logic [31:0] a, input pbch_regs_t regs);
    int path;
    int written;
    int m;
    logic [PBCH_K-1:0] c;
    logic [31:0] known_pos;
    logic [31:0] known_bits;
    logic [31:0] expect_c;
    logic [31:0] applied;
    logic [PBCH_CHIPS-1:0] chips;
    logic [31:0] plain;
    logic [23:0] crc;
    int start;
    int j;
    if (!entry.decoded || entry.aborted || !entry.pbch)
      fail($sformatf(
           "PBCH record of slot %0d job %0d was not made from a finished PBCH core result",
           slot,
           entry.job
           ));
    if (entry.cce != beats[0][11:5] || entry.v != beats[0][2:0] || int'(entry.a) != PBCH_A)
      fail(
          $sformatf(
          "PBCH record of slot %0d job %0d differs from the job of its core result", slot, entry.job
          ));
    path = -1;
    for (int p = 0; p < PATHS; p++)
    if (entry.occupied[p] && entry.alive[p] && (path < 0 || entry.metric[p] < entry.metric[path]))
      path = p;
    if (path < 0)
      fail($sformatf(
           "PBCH record of slot %0d job %0d from a core result with no live path", slot, entry.job
           ));

    // Transmitted values of the applied known bits at their CRC-input positions
    applied = applied_mask(regs);
    plain = unscrambled(regs.lmax);
    chips = chips_of(int'(regs.n_id));
    start = (2 * int'(regs.kval[25]) + int'(regs.kval[26])) * (regs.lmax == 2'd2 ? 26 : 29);
    known_pos = '0;
    known_bits = '0;
    j = 0;
    for (int position = 0; position < PBCH_A; position++) begin
      for (int i = 0; i < PBCH_A; i++) begin
        if (g_perm[i] != position) continue;
        if (applied[i]) begin
          known_pos[position]  = 1'b1;
          known_bits[position] = regs.kval[i] ^ (plain[i] ? 1'b0 : chips[start+j]);
        end
        if (!plain[i]) j++;
      end
    end

    // Interleaver of K = 56: the entries of the K = 164 pattern from 108 on
    c = '0;
    written = 0;
    for (int k = 0; k < K_LIMIT; k++) begin
      if (INTERLEAVER_MAX[k] < K_LIMIT - PBCH_K) continue;
      m = INTERLEAVER_MAX[k] - (K_LIMIT - PBCH_K);
      if (m < PBCH_A && known_pos[m]) c[m] = known_bits[m];
      else begin
        c[m] = entry.info[path][written];
        written++;
      end
    end
    expect_c = crc_input(a, int'(regs.n_id), regs.lmax);
    if (c[31:0] != expect_c)
      fail($sformatf(
           "PBCH record of slot %0d job %0d: path %0d carries CRC input %08h, the payload gives %08h",
           slot,
           entry.job,
           path,
           c[31:0],
           expect_c
           ));
    crc = crc_plain(expect_c);
    for (int p = 0; p < CRC_LEN; p++)
    if (c[PBCH_A+p] != crc[23-p])
      fail($sformatf(
           "PBCH record of slot %0d job %0d: path %0d carries a CRC that its CRC input does not give",
           slot,
           entry.job,
           path
           ));
    pbch_codewords_checked++;
  endfunction

  // A FOUND block that was not sent in its slot with the slot's N_ID and L_max
  // is a false alarm, which passes only when the model reports it too
  function automatic void check_block_sent(input int slot, input logic [31:0] a,
                                           input pbch_regs_t regs, input int job);
    logic [23:0] crc;
    bit sent;
    bit expected;
    crc  = pbch_crc(a, int'(regs.n_id), regs.lmax);
    sent = 0;
    for (int b = 0; b < block_count; b++)
    if (block_epoch[b] == epoch && block_slot[b] == slot && block_nid[b] == int'(regs.n_id) &&
        block_lmax[b] == int'(regs.lmax) && block_payload[b] == record_order(
            a
        ) && block_crc[b] == crc)
      sent = 1;
    expected = 0;
    for (int f = 0; f < found_model_count; f++)
    if (found_model_epoch[f] == epoch && found_model_slot[f] == slot[15:0] &&
        found_model_job[f] == job && found_model_payload[f] == a)
      expected = 1;
    if (sent && expected) begin
      pbch_crcs_checked++;
      pbch_found++;
    end else if (expected) begin
      pbch_shared_false_alarms++;
      $display(
          "Invariants: slot %0d job %0d reports a PBCH block that was not sent, as the model does",
          slot, job);
    end else begin
      fail($sformatf(
           "PBCH block %08h of slot %0d job %0d %s",
           record_order(
               a
           ),
           slot,
           job,
           sent ? "was sent, but the model does not find it there" :
               "was never sent and the model does not report it"
           ));
    end
  endfunction

  // What a PBCH record must carry under the slot's configuration: its
  // descriptor, L_max, the applied mask, a payload only when FOUND and the
  // applied known values in it
  function automatic void check_pbch(input int slot, input logic [15:0] gen, input bit tapped,
                                     input entry_t entry);
    int status;
    int pdesc;
    bit fits;
    pbch_regs_t regs;
    logic [31:0] a;
    logic [31:0] mask;
    logic [15:0] desc;
    logic [2:0] v;
    status = int'(beats[0][59:58]);
    pdesc = int'(beats[0][13:12]);
    a = record_order(beats[2][63:32]);
    mask = record_order(beats[2][31:0]);
    if (beat_count != 3 || beats[1][63:56] != 8'(PBCH_A))
      fail($sformatf("PBCH record of slot %0d: %0d beats, A %0d", slot, beat_count, beats[1][63:56]
           ));
    if (status != STATUS_FOUND && a != '0)
      fail($sformatf("PBCH record of slot %0d carries a payload without FOUND", slot));
    if (status >= STATUS_DEADLINE && (mask != '0 || beats[1][35:0] != '0))
      fail($sformatf("retired PBCH record of slot %0d carries a mask, metric or cycles", slot));
    if (status == STATUS_NOT_FOUND && beats[1][35:16] != '0)
      fail($sformatf("NOT_FOUND PBCH record of slot %0d carries a metric", slot));

    // A block decoded from incomplete soft bits is never FOUND, even when the
    // core result passes its CRC (the all-zero CRC input of a missing block does)
    if (status == STATUS_FOUND && beats[0][56])
      fail($sformatf("PBCH record of slot %0d is FOUND with INCOMPLETE set", slot));

    fits = 0;
    for (int i = 0; i < found_count && !fits; i++) begin
      if (found[i].gen != gen) continue;
      regs = found[i].pbch;
      desc = regs.desc[16*pdesc+:16];
      v = regs.lmax == 2'd0 ? {1'b0, desc[13:12]} : desc[14:12];
      fits = desc[0] && desc[10:4] == beats[0][11:5] && v == beats[0][2:0] &&
          regs.lmax == beats[1][53:52] &&
          (status >= STATUS_DEADLINE || mask == applied_mask(regs)) &&
          (status != STATUS_FOUND || ((a ^ regs.kval) & mask) == '0);
    end
    if (!fits)
      fail($sformatf(
           "PBCH record of slot %0d (descriptor %0d, CCE %0d, V %0d, LMAX %0d, MASK %08h) does not fit the slot's configuration",
           slot,
           pdesc,
           beats[0][11:5],
           beats[0][2:0],
           beats[1][53:52],
           beats[2][31:0]
           ));
    if (status == STATUS_FOUND) begin
      if (tapped) check_pbch_codeword(slot, entry, a, regs);
      check_block_sent(slot, a, regs, int'(beats[0][23:18]));
    end
    pbch_records_checked++;
  endfunction

  // Port monitor

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      if (was_running) begin
        epoch++;
        clear_history();
      end
      was_running = 0;
      beat_count  = 0;
    end else begin
      was_running = 1;
      if (i_slot_strobe) begin
        if (strobe_count == MAX_STROBES) fail("more strobes since reset than the checker holds");
        strobe_cycle[strobe_count]  = cycle;
        strobe_status[strobe_count] = STROBE_UNKNOWN;
        strobe_event[strobe_count]  = event_count;
        add_event(EVENT_STROBE, strobe_count, '0, '0);
        strobe_count++;
      end

      // Accepted writes, after a strobe of the same cycle
      if (i_psel && i_penable && i_pready && i_pwrite && !i_pslverr) begin
        if (i_paddr == CTRL) begin
          if (i_pwdata[0]) add_event(EVENT_COMMIT, -1, i_paddr, i_pwdata);
          if (i_pwdata[1]) add_event(EVENT_CANCEL, -1, i_paddr, i_pwdata);
        end else if (i_paddr == CFG || i_paddr == DEADLINE_GUARD || i_paddr == CYCLES_PER_MS ||
                     (i_paddr >= RNTI0 && i_paddr < RNTI0 + 4 * NUM_RNTI) ||
                     pbch_register(
                i_paddr
            ) || uci_low_register(
                i_paddr
            )) begin
          add_event(EVENT_WRITE, -1, i_paddr, i_pwdata);
        end
      end

      if (i_res_tvalid && i_res_tready) begin
        if (beat_count == 0) first_beat_cycle = cycle;
        if (beat_count < 8) beats[beat_count] = i_res_tdata;
        beat_count++;
        if (i_res_tlast) begin
          if (!loaded) fail("record received before dci.txt was loaded");
          check_record();
          beat_count = 0;
        end
      end
    end
  end

  final begin
    $display("Invariants: %0d DCI CRCs recomputed, %0d records checked for GEN and SLOT",
             crcs_checked, records_checked);
    if (tap_present)
      $display(
          "Invariants: %0d DCI records checked against the CRC of their decoded codeword",
          codewords_checked
      );
    else
      $display(
          "Invariants: no core results in this build (netlist), so no DCI was checked against its decoded codeword"
      );
    $display(
        "Invariants: %0d of %0d DCIs sent were found, %0d DCIs found were not sent and the model reports them too",
        dcis_found, dci_count, shared_false_alarms);
    $display(
        "Invariants: %0d PBCH records checked against the configuration, %0d slots closed in order",
        pbch_records_checked, order_checked);
    $display(
        "Invariants: %0d of %0d PBCH blocks sent were found with their CRC, %0d found were not sent and the model reports them too",
        pbch_found, block_count, pbch_shared_false_alarms);
    if (tap_present)
      $display(
          "Invariants: %0d PBCH records checked against the CRC of their decoded codeword",
          pbch_codewords_checked
      );
    if (deadlines_timed > 0)
      $display(
          "Invariants: %0d DEADLINE records timed, the closest %0d cycles after its deadline",
          deadlines_timed,
          deadline_margin
      );
  end

endmodule
