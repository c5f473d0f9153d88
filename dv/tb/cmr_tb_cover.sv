// Cover points of the test plan that are observed at the instance ports
module cmr_tb_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic i_pready,
    input logic i_pslverr,
    input logic i_slot_strobe,
    input logic i_sb_tvalid,
    input logic i_sb_tready,
    input logic i_sb_first,
    input logic i_sb_tlast,
    input logic i_decode_owed,
    input logic i_half_one,
    input logic i_read_start,
    input logic i_deadline_expiry,
    input logic i_start_due,
    input logic i_res_tvalid,
    input logic i_res_tready,
    input logic [63:0] i_res_tdata,
    input logic i_res_tlast
);

  logic in_packet = 1'b0;
  logic access_held = 1'b0;
  logic running;
  logic access_done;
  int unsigned hits_mid_packet = 0;
  int unsigned hits_mid_decode = 0;
  int unsigned hits_half_one = 0;
  int unsigned hits_held = 0;
  int unsigned hits_expiry_before_start = 0;
  int unsigned hits_expiry_at_start = 0;
  int unsigned hits_expiry_after_start = 0;

  assign access_done = i_psel && i_penable && i_pready;

  // What the reset interrupted
  localparam int RESET_IN_PACKET = 0;
  localparam int RESET_IN_DECODE = 1;
  localparam int RESET_IN_HALF_ONE = 2;
  localparam int RESET_STATES = 3;

  logic [RESET_STATES-1:0] reset_state;
  logic [RESET_STATES-1:0] access_after_reset;

  assign reset_state[RESET_IN_PACKET]   = in_packet;
  assign reset_state[RESET_IN_DECODE]   = i_decode_owed;
  assign reset_state[RESET_IN_HALF_ONE] = i_half_one;

  cmr_tb_reset_watch #(
      .WIDTH(RESET_STATES)
  ) reset_watch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_state       (reset_state),
      .o_running     (running),
      .o_access_after(access_after_reset)
  );

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (running) access_held <= i_psel && i_penable;
      else access_held <= access_held && i_psel && i_penable;
      in_packet <= 1'b0;
    end else begin
      if (access_done) access_held <= 1'b0;
      if (i_sb_tvalid && i_sb_tready && (i_sb_first || in_packet)) in_packet <= !i_sb_tlast;
    end
  end

  // Reset in mid-packet, then a setup phase in the first cycle after reset
  cp_reset_mid_packet_apb :
  cover property (@(posedge i_clk) access_after_reset[RESET_IN_PACKET]);

  // Reset while a slot owes job records, then a setup phase in the first cycle after it
  cp_reset_mid_decode_apb :
  cover property (@(posedge i_clk) access_after_reset[RESET_IN_DECODE]);

  // Reset in a beat of path half 1 at L = 16, then a setup phase in the first
  // cycle after it
  cp_reset_half_one_apb :
  cover property (@(posedge i_clk) access_after_reset[RESET_IN_HALF_ONE]);

  // Access phase that began before reset completes after it
  cp_apb_held_through_reset :
  cover property (@(posedge i_clk) i_rst_n && access_held && access_done);

  // Deadline expiry against the soft-bit read start of a job. The start cycles
  // that the expiry is placed against were observed from the design in a run
  // with the deadline far away, because the specification does not give them.
  logic expiry_r = 1'b0;
  logic read_start_r = 1'b0;

  always @(posedge i_clk) begin
    expiry_r <= i_rst_n && i_deadline_expiry;
    read_start_r <= i_rst_n && i_read_start;
  end

  cp_deadline_before_read_start :
  cover property (@(posedge i_clk) i_rst_n && expiry_r && i_start_due);

  cp_deadline_at_read_start :
  cover property (@(posedge i_clk) i_rst_n && i_deadline_expiry && i_start_due);

  cp_deadline_after_read_start :
  cover property (@(posedge i_clk) i_rst_n && i_deadline_expiry && read_start_r);

  // The same conditions counted for the log, because not every simulator runs
  // the action of a cover property
  always @(posedge i_clk) begin
    if (access_after_reset[RESET_IN_PACKET]) hits_mid_packet++;
    if (access_after_reset[RESET_IN_DECODE]) hits_mid_decode++;
    if (access_after_reset[RESET_IN_HALF_ONE]) hits_half_one++;
    if (i_rst_n && access_held && access_done) hits_held++;
    if (i_rst_n && expiry_r && i_start_due) hits_expiry_before_start++;
    if (i_rst_n && i_deadline_expiry && i_start_due) hits_expiry_at_start++;
    if (i_rst_n && i_deadline_expiry && read_start_r) hits_expiry_after_start++;
  end

  // Broadcast channel records, judged on their last beat
  localparam int SLOTS_KEPT = 64;

  logic [63:0] record_beats[3];
  int record_length = 0;
  logic record_done = 1'b0;
  logic [63:0] done_beat0;
  logic [63:0] done_beat1;
  logic [63:0] done_beat2;
  int pbch_per_slot[SLOTS_KEPT];
  int dci_per_slot[SLOTS_KEPT];
  int found_per_slot[SLOTS_KEPT];
  logic full_list_pbch;
  logic dci_and_pbch;
  int unsigned hits_pbch_found[3] = '{0, 0, 0};
  int unsigned hits_pbch_not_found = 0;
  int unsigned hits_pbch_deadline = 0;
  int unsigned hits_pbch_aborted = 0;
  int unsigned hits_pbch_partial_mask = 0;
  int unsigned hits_pbch_full_mask = 0;
  int unsigned hits_full_list_pbch = 0;
  int unsigned hits_dci_and_pbch = 0;
  int unsigned hits_incomplete_pbch = 0;
  int unsigned hits_incomplete_job = 0;
  int unsigned hits_incomplete_dci = 0;

  function automatic void clear_slot_counts();
    for (int t = 0; t < SLOTS_KEPT; t++) begin
      pbch_per_slot[t]  = 0;
      dci_per_slot[t]   = 0;
      found_per_slot[t] = 0;
    end
  endfunction

  initial clear_slot_counts();

  always @(posedge i_clk) begin
    record_done <= 1'b0;
    if (!i_rst_n) begin
      record_length = 0;
    end else if (i_res_tvalid && i_res_tready) begin
      if (record_length < 3) record_beats[record_length] = i_res_tdata;
      record_length++;
      if (i_res_tlast) begin
        record_done <= 1'b1;
        done_beat0  <= record_beats[0];
        done_beat1  <= record_length > 1 ? record_beats[1] : '0;
        done_beat2  <= record_length > 2 ? record_beats[2] : '0;
        record_length = 0;
      end
    end
  end

  wire pbch_record = record_done && done_beat0[63:60] == 4'd3;
  wire summary_record = record_done && done_beat0[63:60] == 4'd2 && !done_beat0[57];
  wire [5:0] done_slot = done_beat0[45:40];
  wire [31:0] done_mask = done_beat2[31:0];

  // a_25 and a_26 are bits 6 and 5 of MASK
  cp_top_pbch_found_lmax4 :
  cover property (@(posedge i_clk) pbch_record && done_beat0[59:58] == 2'd0
      && done_beat1[53:52] == 2'd0);

  cp_top_pbch_found_lmax8 :
  cover property (@(posedge i_clk) pbch_record && done_beat0[59:58] == 2'd0
      && done_beat1[53:52] == 2'd1);

  cp_top_pbch_found_lmax64 :
  cover property (@(posedge i_clk) pbch_record && done_beat0[59:58] == 2'd0
      && done_beat1[53:52] == 2'd2);

  cp_top_pbch_not_found :
  cover property (@(posedge i_clk) pbch_record && done_beat0[59:58] == 2'd1);

  cp_top_pbch_deadline :
  cover property (@(posedge i_clk) pbch_record && done_beat0[59:58] == 2'd2);

  cp_top_pbch_aborted :
  cover property (@(posedge i_clk) pbch_record && done_beat0[59:58] == 2'd3);

  cp_top_pbch_partial_mask :
  cover property (@(posedge i_clk) pbch_record && done_mask != '0 && !(done_mask[6] && done_mask[5]));

  cp_top_pbch_full_mask :
  cover property (@(posedge i_clk) pbch_record && done_mask[6] && done_mask[5]);

  // A full job list with four PBCH jobs, and a DCI and a PBCH block found in one slot
  assign full_list_pbch = summary_record && done_beat0[23:18] == 6'd40 &&
      pbch_per_slot[done_slot] == 4;
  assign dci_and_pbch = summary_record && dci_per_slot[done_slot] > 0 &&
      found_per_slot[done_slot] > 0;

  cp_top_full_list_four_pbch :
  cover property (@(posedge i_clk) full_list_pbch);

  cp_top_dci_and_pbch_in_slot :
  cover property (@(posedge i_clk) dci_and_pbch);

  always @(posedge i_clk) begin
    if (pbch_record && done_beat0[59:58] == 2'd0 && done_beat1[53:52] != 2'd3)
      hits_pbch_found[done_beat1[53:52]]++;
    if (pbch_record && done_beat0[59:58] == 2'd1) hits_pbch_not_found++;
    if (pbch_record && done_beat0[59:58] == 2'd2) hits_pbch_deadline++;
    if (pbch_record && done_beat0[59:58] == 2'd3) hits_pbch_aborted++;
    if (pbch_record && done_mask != '0 && !(done_mask[6] && done_mask[5])) hits_pbch_partial_mask++;
    if (pbch_record && done_mask[6] && done_mask[5]) hits_pbch_full_mask++;
    if (full_list_pbch) hits_full_list_pbch++;
    if (dci_and_pbch) hits_dci_and_pbch++;
    if (pbch_record && done_beat0[56]) hits_incomplete_pbch++;
    if (record_done && done_beat0[63:60] == 4'd1 && done_beat0[56]) begin
      hits_incomplete_job++;
      if (done_beat0[59:58] == 2'd0) hits_incomplete_dci++;
    end
    if (pbch_record) begin
      pbch_per_slot[done_slot]++;
      if (done_beat0[59:58] == 2'd0) found_per_slot[done_slot]++;
    end
    if (record_done && done_beat0[63:60] == 4'd1 && done_beat0[59:58] == 2'd0)
      dci_per_slot[done_slot]++;
    if (summary_record) begin
      pbch_per_slot[done_slot]  = 0;
      dci_per_slot[done_slot]   = 0;
      found_per_slot[done_slot] = 0;
    end

    // Slot numbers start again from 0 after a reset, so the counts of the
    // slots that it cut off are dropped
    if (!i_rst_n) clear_slot_counts();
  end

  // UCI records and summaries, which only the base-station build posts
  localparam logic [3:0] REC_UCI = 4'd4;

  wire uci_record = record_done && done_beat0[63:60] == REC_UCI;
  wire [2:0] uci_status = done_beat0[59:57];
  int unsigned hits_incomplete_uci = 0;

  always @(posedge i_clk) if (uci_record && done_beat0[56]) hits_incomplete_uci++;

`ifdef CMR_TB_UCI_EN
  cp_top_uci_found :
  cover property (@(posedge i_clk) uci_record && uci_status == 3'd0);

  cp_top_uci_not_found :
  cover property (@(posedge i_clk) uci_record && uci_status == 3'd1 && !done_beat0[56]);

  cp_top_uci_incomplete :
  cover property (@(posedge i_clk) uci_record && uci_status == 3'd1 && done_beat0[56]);

  cp_top_uci_deadline :
  cover property (@(posedge i_clk) uci_record && uci_status == 3'd2);

  cp_top_uci_aborted :
  cover property (@(posedge i_clk) uci_record && uci_status == 3'd3);

  cp_top_uci_range :
  cover property (@(posedge i_clk) uci_record && uci_status == 3'd4);

  // UCIS is bits 5:0 of the summary's second beat
  cp_top_ucis_32 :
  cover property (@(posedge i_clk) summary_record && done_beat1[5:0] == 6'd32);
`endif

  // List size switches, followed at the ports. The shadow LIST is known from the
  // accepted CFG writes, and because shadow writes are refused while a commit is
  // pending, the shadow LIST at the strobe that applies a commit is the LIST of
  // the new generation. The first record of a generation comes from the slot of
  // that strobe, which gives each generation its list size. A switch is counted
  // when a decoded record (job or PBCH, DCI/FOUND or NO_DCI/NOT_FOUND) has another
  // list size than the decoded record before it.
  localparam logic [11:0] CFG_ADDR = 12'h040;
  localparam logic [2:0] LIST_RESET = 3'd3;

  logic [2:0] shadow_list = LIST_RESET;
  logic [2:0] strobe_list[SLOTS_KEPT];
  logic [2:0] gen_list[SLOTS_KEPT];
  logic [15:0] strobes_seen = '0;
  logic [15:0] latest_gen = '0;
  logic list_switch = 1'b0;
  logic [2:0] switch_from = '0;
  logic [2:0] switch_to = '0;

  // Index 1 counts the same for decoded UCI records (FOUND or NOT_FOUND) among
  // themselves
  logic [2:0] decoded_list[2] = '{'0, '0};
  int unsigned hits_list_switch[2][5][5];

  initial
    for (int u = 0; u < 2; u++)
      for (int f = 0; f < 5; f++) for (int t = 0; t < 5; t++) hits_list_switch[u][f][t] = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_list  <= LIST_RESET;
      strobes_seen <= '0;
    end else begin
      if (i_psel && i_penable && i_pready && i_pwrite && !i_pslverr && i_paddr == CFG_ADDR)
        shadow_list <= i_pwdata[2:0];
      if (i_slot_strobe) begin
        strobe_list[strobes_seen[5:0]] <= shadow_list;
        strobes_seen <= strobes_seen + 16'd1;
      end
    end
  end

  always @(posedge i_clk) begin
    logic [2:0] record_list;
    logic decoded;
    logic uci;
    list_switch <= 1'b0;
    if (!i_rst_n) begin
      latest_gen   = '0;
      gen_list[0]  = LIST_RESET;
      decoded_list = '{'0, '0};
    end else if (record_done && !(done_beat0[63:60] == 4'd2 && done_beat0[57])) begin
      if (done_beat0[39:24] != latest_gen) begin
        latest_gen = done_beat0[39:24];
        gen_list[latest_gen[5:0]] = strobe_list[done_slot];
      end
      record_list = gen_list[latest_gen[5:0]];
      uci = uci_record;
      decoded = uci ? (uci_status <= 3'd1) :
          (done_beat0[63:60] == 4'd1 || done_beat0[63:60] == 4'd3) && done_beat0[59:58] <= 2'd1;
      if (decoded) begin
        if (decoded_list[uci] != '0 && decoded_list[uci] != record_list) begin
          if (!uci) begin
            list_switch <= 1'b1;
            switch_from <= decoded_list[uci];
            switch_to   <= record_list;
          end
          if (decoded_list[uci] <= 3'd4 && record_list <= 3'd4)
            hits_list_switch[uci][decoded_list[uci]][record_list]++;
        end
        decoded_list[uci] = record_list;
      end
    end
  end

  cp_top_list_2_to_4 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd1 && switch_to == 3'd2);

  cp_top_list_2_to_8 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd1 && switch_to == 3'd3);

  cp_top_list_2_to_16 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd1 && switch_to == 3'd4);

  cp_top_list_4_to_2 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd2 && switch_to == 3'd1);

  cp_top_list_4_to_8 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd2 && switch_to == 3'd3);

  cp_top_list_4_to_16 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd2 && switch_to == 3'd4);

  cp_top_list_8_to_2 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd3 && switch_to == 3'd1);

  cp_top_list_8_to_4 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd3 && switch_to == 3'd2);

  cp_top_list_8_to_16 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd3 && switch_to == 3'd4);

  cp_top_list_16_to_2 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd4 && switch_to == 3'd1);

  cp_top_list_16_to_4 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd4 && switch_to == 3'd2);

  cp_top_list_16_to_8 :
  cover property (@(posedge i_clk) list_switch && switch_from == 3'd4 && switch_to == 3'd3);

  // Switches seen on job and PBCH records, or with uci set on UCI records
  function automatic int list_switches_seen(input bit uci);
    int seen = 0;
    for (int f = 1; f <= 4; f++)
    for (int t = 1; t <= 4; t++) if (f != t && hits_list_switch[uci][f][t] > 0) seen++;
    return seen;
  endfunction

  function automatic string list_switch_report(input bit uci, input string records);
    string text = $sformatf("%0d of 12 switches %s:", list_switches_seen(uci), records);
    for (int f = 1; f <= 4; f++)
    for (int t = 1; t <= 4; t++)
    if (f != t)
      text = {text, $sformatf(" %0d>%0d %0d", 1 << f, 1 << t, hits_list_switch[uci][f][t])};
    return text;
  endfunction

  final $display("List cover: %s", list_switch_report(1'b0, "followed by a decoded record"));

  final $display("UCI list cover: %s", list_switch_report(1'b1, "between decoded UCI records"));

  final
    $display(
        "PBCH cover: FOUND %0d/%0d/%0d at L_max 4/8/64, NOT_FOUND %0d, DEADLINE %0d, ABORTED %0d, partial mask %0d, full mask %0d, full list with four PBCH %0d, DCI and PBCH in a slot %0d",
        hits_pbch_found[0],
        hits_pbch_found[1],
        hits_pbch_found[2],
        hits_pbch_not_found,
        hits_pbch_deadline,
        hits_pbch_aborted,
        hits_pbch_partial_mask,
        hits_pbch_full_mask,
        hits_full_list_pbch,
        hits_dci_and_pbch
    );

  final
    $display(
        "INCOMPLETE cover: %0d PBCH records, %0d job records, %0d of them DCI, %0d UCI records",
        hits_incomplete_pbch,
        hits_incomplete_job,
        hits_incomplete_dci,
        hits_incomplete_uci
    );

  final
    $display(
        "Reset cover: %0d in mid-packet, %0d in mid-decode, %0d in a half-1 beat, %0d accesses held through reset",
        hits_mid_packet,
        hits_mid_decode,
        hits_half_one,
        hits_held
    );

  final
    $display(
        "Deadline cover: expiry %0d times one cycle before, %0d at, %0d one cycle after a read start",
        hits_expiry_before_start,
        hits_expiry_at_start,
        hits_expiry_after_start
    );

endmodule
