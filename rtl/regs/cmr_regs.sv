// Register file: APB4 slave with a shadow bank for firmware and an active bank
// for the hardware. A COMMIT write arms a copy of the shadow bank into the
// active bank, which an accepted slot strobe carries out together with a
// generation step. The word address, the refusal and the target of a shadow
// write are registered in the setup phase. Writes complete without a wait state,
// and a read waits one cycle, in which the read data is selected from the
// registered address, so no path runs from the address port into the read data.
// The base-station build (UCI_EN) adds the UCI tables, whose word, like CAPS
// and UCIS, is selected into a register in the setup phase, so the read
// multiplexer of the wait state takes it as one more input. CAPS is selected
// the same way in the phone build.
module cmr_regs
  import cmr_pkg::*;
#(
    parameter bit UCI_EN = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    // Commit at the slot strobe
    input  logic      i_slot_strobe,
    input  logic      i_slot_accept,
    output bank_t     o_active,
    output uci_bank_t o_active_uci,
    output gen_t      o_generation,

    // Abort and status
    output logic            o_abort_req,
    input  logic            i_abort_busy,
    input  logic      [1:0] i_ctx_busy,
    input  slot_seq_t       i_slot_seq,
    input  event_t          i_events,
    output logic            o_irq
);

  localparam int unsigned WORD_W = 10;
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned IRQ_W = UCI_EN ? 7 : 6;
  localparam int unsigned ERR_W = 4;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned NUM_CNT = 8;
  localparam int unsigned LIST_CODE_W = $bits(list_code_e);

  localparam logic [31:0] ID_VALUE = 32'h434D_5253;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0004;

  // CAPS: bit 0 UCI, bit 1 SCREEN, bits 15:8 UCI descriptors per bank
  localparam int unsigned CAPS_UCI = 0;
  localparam int unsigned CAPS_SCREEN = 1;
  localparam int unsigned CAPS_NUM_UCI_LSB = 8;
  localparam logic [31:0] CAPS_VALUE = (32'(UCI_EN) << CAPS_UCI) | (32'h1 << CAPS_SCREEN) |
      (UCI_EN ? 32'(NUM_UCI) << CAPS_NUM_UCI_LSB : 32'h0);

  // Word addresses of the global registers
  localparam logic [WORD_W-1:0] W_ID = 10'h000;
  localparam logic [WORD_W-1:0] W_VERSION = 10'h001;
  localparam logic [WORD_W-1:0] W_CTRL = 10'h002;
  localparam logic [WORD_W-1:0] W_STATUS = 10'h003;
  localparam logic [WORD_W-1:0] W_IRQ_STATUS = 10'h004;
  localparam logic [WORD_W-1:0] W_IRQ_ENABLE = 10'h005;
  localparam logic [WORD_W-1:0] W_SLOT_SEQ = 10'h006;
  localparam logic [WORD_W-1:0] W_ERR_STATUS = 10'h007;
  localparam logic [WORD_W-1:0] W_CNT_FIRST = 10'h008;
  localparam logic [WORD_W-1:0] W_CAPS = 10'h0FC;
  localparam logic [WORD_W-1:0] W_UCIS = 10'h0FD;

  // Word indices inside a bank, the active bank at 0x400 above the shadow bank
  localparam logic [INDEX_W-1:0] I_CFG = 8'h10;
  localparam logic [INDEX_W-1:0] I_GUARD = 8'h11;
  localparam logic [INDEX_W-1:0] I_CPMS = 8'h12;
  localparam logic [INDEX_W-1:0] I_CINIT = 8'h14;
  localparam logic [INDEX_W-1:0] I_SCREEN_THR0 = 8'h16;
  localparam logic [INDEX_W-1:0] I_SCREEN_THR1 = 8'h17;
  localparam logic [INDEX_W-1:0] I_SIZE = 8'h18;
  localparam logic [INDEX_W-1:0] I_RNTI = 8'h20;
  localparam logic [INDEX_W-1:0] I_DESC = 8'h40;
  localparam logic [INDEX_W-1:0] I_PBCH_CFG = 8'h70;
  localparam logic [INDEX_W-1:0] I_PBCH_KMASK = 8'h71;
  localparam logic [INDEX_W-1:0] I_PBCH_KVAL = 8'h72;
  localparam logic [INDEX_W-1:0] I_PBCH_DESC = 8'h74;

  // CTRL bits
  localparam int unsigned CTRL_COMMIT = 0;
  localparam int unsigned CTRL_CANCEL = 1;
  localparam int unsigned CTRL_ABORT = 2;

  // IRQ_STATUS and ERR_STATUS bits
  localparam int unsigned IRQ_SUMMARY = 0;
  localparam int unsigned IRQ_DCI = 1;
  localparam int unsigned IRQ_COMMIT = 2;
  localparam int unsigned IRQ_ABORT_DONE = 3;
  localparam int unsigned IRQ_ERROR = 4;
  localparam int unsigned IRQ_PBCH = 5;
  localparam int unsigned IRQ_UCI = 6;
  localparam int unsigned ERR_BEATS = 0;
  localparam int unsigned ERR_SKIP = 1;
  localparam int unsigned ERR_SLOT = 2;
  localparam int unsigned ERR_DEADLINE = 3;

  // Counter order, from SLOTS_OPENED at 0x020 to PBCHS at 0x03C
  localparam int unsigned CNT_OPENED = 0;
  localparam int unsigned CNT_DROPPED = 1;
  localparam int unsigned CNT_RECORDS = 2;
  localparam int unsigned CNT_DCIS = 3;
  localparam int unsigned CNT_BEATS = 4;
  localparam int unsigned CNT_SKIPPED = 5;
  localparam int unsigned CNT_DEADLINE = 6;
  localparam int unsigned CNT_PBCHS = 7;

  // UCI descriptor fields above bit 0, where VALID and E begin
  localparam int unsigned UCI_START_LSB = 16;
  localparam int unsigned UCI_A_LSB = 16;
  localparam int unsigned UCI_INDEX_W = $clog2(NUM_UCI);

  // CFG bits above LIST
  localparam int unsigned CFG_MU_LSB = 4;
  localparam int unsigned CFG_ET_EN = 8;
  localparam int unsigned CFG_SCREEN_EN = 12;

  // Thresholds of AL 1 to 8 in SCREEN_THR0, of AL 16 in SCREEN_THR1
  localparam int unsigned THR0_LEVELS = 4;

  // Field limits
  localparam int unsigned DESC_CCE_MAX = MAX_CCE - 1;
  localparam int unsigned DESC_AL_MAX = 4;

  // Bank fields at reset
  localparam glob_cfg_t GLOB_RESET = '{
      list_code: LIST_8,
      mu: 2'd0,
      et_en: 1'b0,
      deadline_guard: GUARD_W'(16'h0800),
      cycles_per_ms: CPMS_W'(20'h61A80),
      screen_en: 1'b0,
      screen_thr: SCREEN_THR_DEFAULT
  };

  function automatic bank_t bank_reset();
    bank_t bank;
    bank = '0;
    bank.glob = GLOB_RESET;
    return bank;
  endfunction

  localparam bank_t BANK_RESET = bank_reset();

  typedef struct packed {
    logic hit;
    logic [31:0] data;
  } bank_word_t;

  // State
  logic pready_r;
  bank_t shadow_r;
  bank_t shadow_nxt;
  bank_t active_r;
  gen_t generation_r;
  logic pending_r;
  logic pending_nxt;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic [ERR_W-1:0] err_status_r;
  logic [ERR_W-1:0] err_status_nxt;
  logic irq_r;
  logic abort_dec_r;
  logic access_r;
  logic access_nxt;
  logic read_wait_r;
  logic refused_r;
  logic shadow_write_r;
  logic [WORD_W-1:0] access_word_r;
  logic [NUM_CNT-1:0][CNT_W-1:0] count_r;
  logic [NUM_CNT-1:0] count_inc_r;

  // Access decode
  logic access;
  logic [WORD_W-1:0] word;
  logic [INDEX_W-1:0] addr_index;
  logic in_bank_range;
  logic active_half;
  logic is_global;
  logic global_hit;
  logic global_ro;
  bank_word_t shadow_word;
  logic bank_hit;
  logic value_ok;
  logic mapped;
  logic read_only;
  logic ctrl_conflict;
  logic refused_nxt;
  logic refused;
  logic write_ok;
  logic shadow_write_nxt;
  logic ctrl_write;
  logic commit_write;
  logic cancel_write;
  logic apply;
  logic abort_dec;

  // Words outside the banks and the global block
  logic caps_hit;
  logic uci_hit;
  logic ucis_hit;
  logic [31:0] preselected;

  // Read decode, from the registered word address
  logic [INDEX_W-1:0] read_index;
  logic read_active_half;
  logic read_global;
  logic [31:0] global_data;
  bank_word_t shadow_read;
  bank_word_t active_read;
  logic [31:0] read_data;

  // Events
  logic [ERR_W-1:0] err_set;
  logic [IRQ_W-1:0] irq_set;
  logic [NUM_CNT-1:0] count_inc;

  // One bank word, the same layout in the shadow and active halves
  function automatic bank_word_t read_bank(bank_t bank, logic [INDEX_W-1:0] idx);
    bank_word_t result;
    result = '0;
    if (idx == I_CFG) begin
      result.hit = 1'b1;
      result.data[LIST_CODE_W-1:0] = bank.glob.list_code;
      result.data[CFG_MU_LSB+:2] = bank.glob.mu;
      result.data[CFG_ET_EN] = bank.glob.et_en;
      result.data[CFG_SCREEN_EN] = bank.glob.screen_en;
    end else if (idx == I_GUARD) begin
      result.hit = 1'b1;
      result.data[GUARD_W-1:0] = bank.glob.deadline_guard;
    end else if (idx == I_CPMS) begin
      result.hit = 1'b1;
      result.data[CPMS_W-1:0] = bank.glob.cycles_per_ms;
    end else if (idx == I_SCREEN_THR0) begin
      result.hit = 1'b1;
      for (int level = 0; level < THR0_LEVELS; level++) begin
        result.data[level*SCR_THR_W+:SCR_THR_W] = bank.glob.screen_thr[level];
      end
    end else if (idx == I_SCREEN_THR1) begin
      result.hit = 1'b1;
      result.data[SCR_THR_W-1:0] = bank.glob.screen_thr[NUM_AL-1];
    end
    for (int s = 0; s < NUM_SEED; s++) begin
      if (idx == I_CINIT + INDEX_W'(s)) begin
        result.hit = 1'b1;
        result.data[CINIT_W-1:0] = bank.cinit[s];
      end
    end
    for (int s = 0; s < NUM_SIZE; s++) begin
      if (idx == I_SIZE + INDEX_W'(s)) begin
        result.hit = 1'b1;
        result.data[7:0] = bank.size[s];
      end
    end
    for (int r = 0; r < NUM_RNTI; r++) begin
      if (idx == I_RNTI + INDEX_W'(r)) begin
        result.hit = 1'b1;
        result.data[RNTI_W-1:0] = bank.rnti[r];
      end
    end
    for (int d = 0; d < NUM_DESC; d++) begin
      if (idx == I_DESC + INDEX_W'(d)) begin
        result.hit = 1'b1;
        result.data[0] = bank.desc[d].valid;
        result.data[1] = bank.desc[d].css;
        result.data[2] = bank.desc[d].seed_sel;
        result.data[10:4] = bank.desc[d].cce;
        result.data[14:12] = bank.desc[d].al;
        result.data[19:16] = bank.desc[d].size_mask;
        result.data[31:24] = bank.desc[d].rnti_mask;
      end
    end
    if (idx == I_PBCH_CFG) begin
      result.hit = 1'b1;
      result.data[NID_W-1:0] = bank.pbch.n_id;
      result.data[17:16] = bank.pbch.lmax;
    end else if (idx == I_PBCH_KMASK) begin
      result.hit  = 1'b1;
      result.data = bank.pbch.known_mask;
    end else if (idx == I_PBCH_KVAL) begin
      result.hit  = 1'b1;
      result.data = bank.pbch.known_val;
    end
    for (int p = 0; p < NUM_PBCH; p++) begin
      if (idx == I_PBCH_DESC + INDEX_W'(p)) begin
        result.hit = 1'b1;
        result.data[0] = bank.pbch_desc[p].valid;
        result.data[10:4] = bank.pbch_desc[p].cce;
        result.data[14:12] = bank.pbch_desc[p].v;
      end
    end
    return result;
  endfunction

  // One shadow word written, the same layout as in read_bank
  function automatic bank_t write_bank(bank_t bank, logic [INDEX_W-1:0] index, logic [31:0] data);
    bank_t result;
    result = bank;
    if (index == I_CFG) begin
      result.glob.list_code = list_code_e'(data[LIST_CODE_W-1:0]);
      result.glob.mu = data[CFG_MU_LSB+:2];
      result.glob.et_en = data[CFG_ET_EN];
      result.glob.screen_en = data[CFG_SCREEN_EN];
    end
    if (index == I_GUARD) result.glob.deadline_guard = data[GUARD_W-1:0];
    if (index == I_CPMS) result.glob.cycles_per_ms = data[CPMS_W-1:0];
    if (index == I_SCREEN_THR0) begin
      for (int level = 0; level < THR0_LEVELS; level++) begin
        result.glob.screen_thr[level] = data[level*SCR_THR_W+:SCR_THR_W];
      end
    end
    if (index == I_SCREEN_THR1) result.glob.screen_thr[NUM_AL-1] = data[SCR_THR_W-1:0];
    for (int s = 0; s < NUM_SEED; s++) begin
      if (index == I_CINIT + INDEX_W'(s)) result.cinit[s] = data[CINIT_W-1:0];
    end
    for (int s = 0; s < NUM_SIZE; s++) begin
      if (index == I_SIZE + INDEX_W'(s)) result.size[s] = data[7:0];
    end
    for (int r = 0; r < NUM_RNTI; r++) begin
      if (index == I_RNTI + INDEX_W'(r)) result.rnti[r] = data[RNTI_W-1:0];
    end
    for (int d = 0; d < NUM_DESC; d++) begin
      if (index == I_DESC + INDEX_W'(d)) begin
        result.desc[d].valid = data[0];
        result.desc[d].css = data[1];
        result.desc[d].seed_sel = data[2];
        result.desc[d].cce = data[10:4];
        result.desc[d].al = data[14:12];
        result.desc[d].size_mask = data[19:16];
        result.desc[d].rnti_mask = data[31:24];
      end
    end
    if (index == I_PBCH_CFG) begin
      result.pbch.n_id = data[NID_W-1:0];
      result.pbch.lmax = lmax_code_e'(data[17:16]);
    end
    if (index == I_PBCH_KMASK) result.pbch.known_mask = data;
    if (index == I_PBCH_KVAL) result.pbch.known_val = data;
    for (int p = 0; p < NUM_PBCH; p++) begin
      if (index == I_PBCH_DESC + INDEX_W'(p)) begin
        result.pbch_desc[p].valid = data[0];
        result.pbch_desc[p].cce = data[10:4];
        result.pbch_desc[p].v = data[14:12];
      end
    end
    return result;
  endfunction

  // Registered read data
  logic capture;
  logic pready_nxt;
  logic [31:0] prdata_nxt;
  logic [31:0] prdata_r;

  // Address decode
  assign word = i_paddr[11:2];
  assign addr_index = i_paddr[9:2];
  assign active_half = i_paddr[10];
  assign in_bank_range = !i_paddr[11] && (addr_index >= I_CFG);
  assign is_global = (i_paddr[11:10] == 2'b00) && (addr_index < I_CFG);

  assign shadow_word = read_bank(shadow_r, addr_index);
  assign bank_hit = in_bank_range && shadow_word.hit;
  assign caps_hit = (word == W_CAPS);

  // Global registers
  always_comb begin
    global_hit = 1'b1;
    global_ro  = 1'b1;
    case (word)
      W_ID, W_VERSION, W_STATUS, W_SLOT_SEQ: global_ro = 1'b1;
      W_CTRL, W_IRQ_STATUS, W_IRQ_ENABLE, W_ERR_STATUS: global_ro = 1'b0;
      default: begin
        global_hit = 1'b0;
        for (int c = 0; c < NUM_CNT; c++) begin
          if (word == W_CNT_FIRST + WORD_W'(c)) global_hit = 1'b1;
        end
      end
    endcase
  end

  // Read decode, registered in the setup phase
  assign read_index = access_word_r[INDEX_W-1:0];
  assign read_active_half = access_word_r[INDEX_W];
  assign read_global = (access_word_r[WORD_W-1:INDEX_W] == 2'b00) && (read_index < I_CFG);

  assign shadow_read = read_bank(shadow_r, read_index);
  assign active_read = read_bank(active_r, read_index);

  always_comb begin
    global_data = '0;
    case (access_word_r)
      W_ID: global_data = ID_VALUE;
      W_VERSION: global_data = VERSION_VALUE;
      W_STATUS: begin
        global_data[0] = pending_r;
        global_data[1] = i_abort_busy;
        global_data[2] = i_ctx_busy[0];
        global_data[3] = i_ctx_busy[1];
        global_data[31:16] = generation_r;
      end
      W_IRQ_STATUS: global_data[IRQ_W-1:0] = irq_status_r;
      W_IRQ_ENABLE: global_data[IRQ_W-1:0] = irq_enable_r;
      W_SLOT_SEQ: global_data[SEQ_W-1:0] = i_slot_seq;
      W_ERR_STATUS: global_data[ERR_W-1:0] = err_status_r;
      default: begin
        for (int c = 0; c < NUM_CNT; c++) begin
          if (access_word_r == W_CNT_FIRST + WORD_W'(c)) global_data = count_r[c];
        end
      end
    endcase
  end

  // Field values that a shadow write may carry
  always_comb begin
    value_ok = 1'b1;
    if (addr_index == I_CFG) begin
      value_ok = (i_pwdata[LIST_CODE_W-1:0] >= LIST_2) && (i_pwdata[LIST_CODE_W-1:0] <= LIST_16);
    end
    for (int s = 0; s < NUM_SIZE; s++) begin
      if (addr_index == I_SIZE + INDEX_W'(s)) begin
        value_ok = (i_pwdata[7:0] == 8'd0) ||
                   ((i_pwdata[7:0] >= 8'(A_MIN)) && (i_pwdata[7:0] <= 8'(A_MAX)));
      end
    end
    if ((addr_index >= I_DESC) && (addr_index < I_DESC + INDEX_W'(NUM_DESC))) begin
      value_ok = (i_pwdata[10:4] <= 7'(DESC_CCE_MAX)) && (i_pwdata[14:12] <= 3'(DESC_AL_MAX));
    end
    if (addr_index == I_PBCH_CFG) begin
      value_ok = (i_pwdata[NID_W-1:0] <= NID_W'(NID_MAX)) && (i_pwdata[17:16] != LMAX_RSVD);
    end
    if ((addr_index >= I_PBCH_DESC) && (addr_index < I_PBCH_DESC + INDEX_W'(NUM_PBCH))) begin
      value_ok = (i_pwdata[10:4] <= 7'(PBCH_CCE_MAX));
    end
  end

  // Access checks
  assign mapped = (i_paddr[1:0] == 2'b00) &&
      ((is_global && global_hit) || bank_hit || caps_hit || uci_hit || ucis_hit);
  assign read_only = (is_global && global_ro) || ((bank_hit || uci_hit) && active_half) ||
      caps_hit || ucis_hit;
  assign ctrl_conflict = (word == W_CTRL) && i_pwdata[CTRL_COMMIT] && i_pwdata[CTRL_CANCEL];

  always_comb begin
    refused_nxt = !mapped;
    if (i_pwrite) begin
      if ((i_pstrb != 4'hF) || read_only || ctrl_conflict) refused_nxt = 1'b1;
      if (bank_hit && !active_half && (pending_r || !value_ok)) refused_nxt = 1'b1;
      if (uci_hit && !active_half && pending_r) refused_nxt = 1'b1;
    end
  end

  // Setup phase, or the first cycle after reset of an access phase held
  // through it. PREADY is low then and in a read's wait state, which the wait
  // flag tells apart.
  assign capture = i_psel && !(i_penable && (pready_r || read_wait_r)) && i_rst_n;

  // A write completes in the cycle after its capture and a read one cycle
  // later, with PREADY low in between
  assign pready_nxt = !(capture && !i_pwrite);
  assign access_nxt = (capture && i_pwrite) || read_wait_r;

  // The completing cycle and the refusal decided at the capture. A refusal
  // stands even if an applying strobe clears COMMIT_PENDING in between. Gated
  // by reset so that no access completes in a reset cycle.
  assign access = access_r && i_rst_n;
  assign refused = refused_r;

  assign write_ok = access && i_pwrite && !refused;

  // Shadow write target, decided with the refusal in the setup phase
  assign shadow_write_nxt = capture && i_pwrite && !refused_nxt && bank_hit && !active_half;
  assign ctrl_write = write_ok && is_global && (word == W_CTRL);
  assign commit_write = ctrl_write && i_pwdata[CTRL_COMMIT];
  assign cancel_write = ctrl_write && i_pwdata[CTRL_CANCEL];

  // Read data, 0 for refused reads
  always_comb begin
    read_data = '0;
    if (read_global) read_data = global_data;
    else if (read_active_half) read_data = active_read.data;
    else read_data = shadow_read.data;
    read_data = read_data | preselected;
  end

  // Read data is sampled in the wait state
  assign prdata_nxt = (read_wait_r && !refused_r) ? read_data : '0;
  assign o_prdata = prdata_r;
  assign o_pslverr = access && refused;
  assign o_pready = pready_r && i_rst_n;

  // Commit and abort
  assign apply = i_slot_strobe && i_slot_accept && pending_r;
  assign pending_nxt = commit_write || (pending_r && !apply && !cancel_write);
  // ABORT decoded a cycle early, from the setup phase or a held access phase;
  // APB keeps the address and data stable into the completing access
  assign abort_dec = i_pwrite && !refused_nxt && is_global && (word == W_CTRL) &&
      i_pwdata[CTRL_ABORT];
  assign o_abort_req = access && abort_dec_r;

  // Shadow bank writes
  assign shadow_nxt = shadow_write_r ? write_bank(
      shadow_r, access_word_r[INDEX_W-1:0], i_pwdata
  ) : shadow_r;

  // Event sources
  assign err_set[ERR_BEATS] = i_events.err_beats;
  assign err_set[ERR_SKIP] = i_events.err_skip;
  assign err_set[ERR_SLOT] = i_events.slot_drop || i_events.err_overrun;
  assign err_set[ERR_DEADLINE] = i_events.err_deadline;

  assign irq_set[IRQ_SUMMARY] = i_events.summary;
  assign irq_set[IRQ_DCI] = i_events.dci;
  assign irq_set[IRQ_COMMIT] = apply;
  assign irq_set[IRQ_ABORT_DONE] = i_events.abort_done;
  assign irq_set[IRQ_ERROR] = |err_set;
  assign irq_set[IRQ_PBCH] = i_events.pbch;

  assign count_inc[CNT_OPENED] = i_events.slot_open;
  assign count_inc[CNT_DROPPED] = i_events.slot_drop;
  assign count_inc[CNT_RECORDS] = i_events.record;
  assign count_inc[CNT_DCIS] = i_events.dci;
  assign count_inc[CNT_BEATS] = i_events.err_beats;
  assign count_inc[CNT_SKIPPED] = i_events.err_skip;
  assign count_inc[CNT_DEADLINE] = i_events.err_deadline;
  assign count_inc[CNT_PBCHS] = i_events.pbch;

  // Status bits, an event in the cycle of a W1C write wins
  always_comb begin
    irq_status_nxt = irq_status_r;
    err_status_nxt = err_status_r;
    irq_enable_nxt = irq_enable_r;
    if (write_ok && is_global && (word == W_IRQ_STATUS)) begin
      irq_status_nxt = irq_status_r & ~i_pwdata[IRQ_W-1:0];
    end
    if (write_ok && is_global && (word == W_ERR_STATUS)) begin
      err_status_nxt = err_status_r & ~i_pwdata[ERR_W-1:0];
    end
    if (write_ok && is_global && (word == W_IRQ_ENABLE)) begin
      irq_enable_nxt = i_pwdata[IRQ_W-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_set;
    err_status_nxt = err_status_nxt | err_set;
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
      prdata_r <= '0;
      access_r <= 1'b0;
      read_wait_r <= 1'b0;
      refused_r <= 1'b0;
      shadow_write_r <= 1'b0;
      access_word_r <= '0;
      shadow_r <= BANK_RESET;
      active_r <= BANK_RESET;
      generation_r <= '0;
      pending_r <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      err_status_r <= '0;
      irq_r <= 1'b0;
      abort_dec_r <= 1'b0;
      count_r <= '0;
      count_inc_r <= '0;
    end else begin
      pready_r <= pready_nxt;
      prdata_r <= prdata_nxt;
      access_r <= access_nxt;
      read_wait_r <= capture && !i_pwrite;
      shadow_write_r <= shadow_write_nxt;
      if (capture) begin
        refused_r <= refused_nxt;
        access_word_r <= word;
      end
      shadow_r <= shadow_nxt;
      if (apply) begin
        active_r <= shadow_r;
        generation_r <= generation_r + 1'b1;
      end
      pending_r <= pending_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      err_status_r <= err_status_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      abort_dec_r <= i_psel && abort_dec;
      // Counters lag their events by one cycle
      count_inc_r <= count_inc;
      for (int c = 0; c < NUM_CNT; c++) begin
        if (count_inc_r[c]) count_r[c] <= count_r[c] + 1'b1;
      end
    end
  end

  assign o_active = active_r;
  assign o_generation = generation_r;
  assign o_irq = irq_r && i_rst_n;

  // UCI tables, UCIS and the pre-selected read word
  generate
    if (UCI_EN) begin : g_uci
      uci_bank_t shadow_uci_r;
      uci_bank_t shadow_uci_nxt;
      uci_bank_t active_uci_r;
      logic write_nxt;
      logic write_r;
      logic [UCI_INDEX_W-1:0] write_index;
      logic [UCI_INDEX_W-1:0] select_index;
      uci_desc_t shadow_desc;
      uci_desc_t active_desc;
      uci_desc_t read_desc;
      logic [31:0] desc_word;
      logic [31:0] preselected_nxt;
      logic [31:0] preselected_r;
      logic [CNT_W-1:0] ucis_nxt;
      logic [CNT_W-1:0] ucis_r;
      logic ucis_inc_r;

      assign uci_hit = !i_paddr[11] && (i_paddr[9:8] == 2'b10);
      assign ucis_hit = (word == W_UCIS);

      // Shadow write, decided in the setup phase like every bank word
      assign write_nxt = capture && i_pwrite && !refused_nxt && uci_hit && !active_half;
      assign write_index = access_word_r[UCI_INDEX_W:1];

      always_comb begin
        shadow_uci_nxt = shadow_uci_r;
        if (write_r && access_word_r[0]) begin
          shadow_uci_nxt[write_index].e = i_pwdata[UCI_E_W-1:0];
          shadow_uci_nxt[write_index].a = i_pwdata[UCI_A_LSB+:UCI_A_W];
        end else if (write_r) begin
          shadow_uci_nxt[write_index].valid = i_pwdata[0];
          shadow_uci_nxt[write_index].start = i_pwdata[UCI_START_LSB+:UCI_START_W];
        end
      end

      // Read word selected in the setup phase. The active copy is taken as it
      // stands after the edge, so a read set up in an applying strobe cycle
      // returns the commit, as it does for the other active words.
      assign select_index = i_paddr[UCI_INDEX_W+2:3];
      assign shadow_desc = shadow_uci_r[select_index];
      assign active_desc = apply ? shadow_desc : active_uci_r[select_index];
      assign read_desc = active_half ? active_desc : shadow_desc;

      always_comb begin
        desc_word = '0;
        if (i_paddr[2]) begin
          desc_word[UCI_E_W-1:0] = read_desc.e;
          desc_word[UCI_A_LSB+:UCI_A_W] = read_desc.a;
        end else begin
          desc_word[0] = read_desc.valid;
          desc_word[UCI_START_LSB+:UCI_START_W] = read_desc.start;
        end
      end

      // UCIS lags its event by one cycle like the other counters, so the
      // word takes the count of the next cycle, the read's wait state
      assign ucis_nxt = ucis_r + CNT_W'(ucis_inc_r);

      // Zero outside the wait state of a read of these words
      always_comb begin
        preselected_nxt = '0;
        if (capture && !i_pwrite && (i_paddr[1:0] == 2'b00)) begin
          if (uci_hit) preselected_nxt = desc_word;
          if (ucis_hit) preselected_nxt = ucis_nxt;
          if (caps_hit) preselected_nxt = CAPS_VALUE;
        end
      end

      assign irq_set[IRQ_UCI] = i_events.uci;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          shadow_uci_r <= '0;
          active_uci_r <= '0;
          write_r <= 1'b0;
          preselected_r <= '0;
          ucis_r <= '0;
          ucis_inc_r <= 1'b0;
        end else begin
          shadow_uci_r <= shadow_uci_nxt;
          if (apply) active_uci_r <= shadow_uci_r;
          write_r <= write_nxt;
          preselected_r <= preselected_nxt;
          ucis_r <= ucis_nxt;
          ucis_inc_r <= i_events.uci;
        end
      end

      assign preselected  = preselected_r;
      assign o_active_uci = active_uci_r;
    end else begin : g_phone
      logic caps_read_r;

      assign uci_hit  = 1'b0;
      assign ucis_hit = 1'b0;

      // CAPS read selected in the setup phase, as in the base-station build
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) caps_read_r <= 1'b0;
        else caps_read_r <= capture && !i_pwrite && (i_paddr[1:0] == 2'b00) && caps_hit;
      end

      assign preselected  = caps_read_r ? CAPS_VALUE : '0;
      assign o_active_uci = '0;
    end
  endgenerate

  // PPROT carries nothing for this slave. The decode takes only the hit map
  // of the bank words and the read only their data. The UCI event has no
  // counter in the phone build.
  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, shadow_word.data, shadow_read.hit, active_read.hit, i_events.uci};

`ifndef SYNTHESIS
  // APB protocol
  a_penable_needs_psel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && !i_penable |=> i_psel && i_penable);
  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));
  a_wait_holds_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && i_penable && !pready_r |=> i_psel && i_penable);
  a_wait_on_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_pready == !read_wait_r));
  a_read_waits_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |=> (read_wait_r == !$past(
      i_pwrite
  )) ##1 !read_wait_r);
  a_access_follows_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   access == (i_psel && i_penable && pready_r));
  a_error_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pslverr |-> i_psel && i_penable && o_pready);
  a_write_error_decided_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   capture && i_pwrite |=> (o_pslverr == (i_psel && i_penable && $past(
      refused_nxt
  ))));
  a_read_error_decided_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   capture && !i_pwrite |=> !o_pslverr ##1 (o_pslverr == $past(
      refused_nxt, 2
  )));
  a_refused_write_no_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> !o_abort_req ##1 $stable(
      shadow_r
  ));
  a_error_reads_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> (o_prdata == '0));
  a_read_data_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_prdata != '0) |-> i_psel && i_penable && !i_pwrite && o_pready);
  a_read_address_from_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_wait_r |-> (access_word_r == word));
  a_read_data_from_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_wait_r && !refused_r |=> (o_prdata == $past(
      read_data
  )));

  a_shadow_write_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_write_r |-> access && i_pwrite);
  a_shadow_write_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   shadow_write_r |-> (access_word_r == word) && bank_hit && !active_half);
  a_shadow_write_not_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_write_r |-> !o_pslverr);

  // Commit
  a_shadow_frozen_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |=> $stable(shadow_r));
  a_generation_steps_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (generation_r == $past(
      generation_r
  ) + gen_t'($past(
      apply
  ))));
  a_active_only_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !apply |=> $stable(active_r));
  a_abort_early_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_abort_req == (ctrl_write && i_pwdata[CTRL_ABORT]));
  a_abort_is_a_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort_req |-> access && i_pwrite);

  // Counters
  a_count_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (count_r == $past(
      count_r
  )) || $past(
      count_inc_r != '0
  ));

  // Interrupt line
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

  // UCI tables
  if (UCI_EN) begin : g_uci_checks
    a_uci_frozen_while_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |=> $stable(
        g_uci.shadow_uci_r
    ));
    a_uci_active_only_on_apply :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !apply |=> $stable(
        g_uci.active_uci_r
    ));
    a_uci_write_in_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     g_uci.write_r |-> access && i_pwrite && !o_pslverr && !shadow_write_r);
    a_uci_refused_no_effect :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |=> $stable(
        g_uci.shadow_uci_r
    ));
    a_preselected_in_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (g_uci.preselected_r != '0) |-> read_wait_r && !refused_r);
  end else begin : g_phone_checks
    a_caps_in_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     g_phone.caps_read_r |-> read_wait_r && !refused_r);
  end
`endif

endmodule
