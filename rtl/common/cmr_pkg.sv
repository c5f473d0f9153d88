// Shared widths, tokens, records and configuration types of the decoder
package cmr_pkg;

  // Register tables
  localparam int unsigned NUM_DESC = 48;
  localparam int unsigned NUM_RNTI = 8;
  localparam int unsigned NUM_SIZE = 4;
  localparam int unsigned NUM_SEED = 2;
  localparam int unsigned RNTI_W = 16;
  localparam int unsigned CINIT_W = 31;
  localparam int unsigned GUARD_W = 16;
  localparam int unsigned CPMS_W = 20;

  // Slots, soft bits and jobs
  localparam int unsigned MAX_JOBS = 40;
  localparam int unsigned MAX_CCE = 96;
  localparam int unsigned SB_PER_CCE = 108;
  localparam int unsigned SB_PER_BEAT = 8;
  localparam int unsigned MAX_BEATS = 1296;
  localparam int unsigned MAX_SB = 10368;
  localparam int unsigned BEAT_PTR_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned SB_IDX_W = 14;
  localparam int unsigned TUSER_W = 5;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned GEN_W = 16;
  localparam int unsigned BEAT_CNT_W = 16;
  localparam int unsigned SKIP_CNT_W = 10;
  localparam int unsigned CYC_W = 16;

  // Code
  localparam int unsigned CH_W = 6;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned LLR_MAX = 127;
  localparam int unsigned NMAX = 512;
  localparam int unsigned NLOG_MAX = 9;
  localparam int unsigned NLOG_MIN = 5;
  localparam int unsigned A_MIN = 12;
  localparam int unsigned A_MAX = 140;
  localparam int unsigned CRC_W = 24;
  localparam int unsigned CRC_PLAIN = 8;
  localparam int unsigned K_MAX = A_MAX + CRC_W;
  localparam int unsigned E_MAX = SB_PER_CCE * 16;
  localparam int unsigned E_W = 14;
  localparam int unsigned NODE_MAX = 64;
  localparam int unsigned NODE_IDX_W = 7;
  localparam int unsigned SPECIAL_MAX = 32;

  // List decoding
  localparam int unsigned LMAX = 16;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned CAND_W = 5;
  localparam int unsigned PM_W = 12;
  localparam int unsigned PEN_W = 16;
  localparam int unsigned CMET_W = 17;
  localparam int unsigned OFFSET_W = 24;
  localparam int unsigned METRIC_OUT_W = 20;

  // Channel LLR buffer words
  localparam int unsigned LLR_WORD = 8;
  localparam int unsigned LLR_WORDS = NMAX / LLR_WORD;
  localparam int unsigned LLR_ADDR_W = 6;

  // Result stream
  localparam int unsigned RES_W = 64;
  localparam int unsigned REC_MAX_BEATS = 2 + (A_MAX + RES_W - 1) / RES_W;
  localparam int unsigned RES_FIFO_DEPTH = 64;

  // Broadcast channel (PBCH): A = 32, K = 56, E = 864, N = 512, eight CCE units
  localparam int unsigned NUM_PBCH = 4;
  localparam int unsigned NID_W = 10;
  localparam int unsigned NID_MAX = 1007;
  localparam int unsigned PBCH_A = 32;
  localparam int unsigned PBCH_K = 56;
  localparam int unsigned PBCH_E = 864;
  localparam int unsigned PBCH_NLOG = 9;
  localparam int unsigned PBCH_AL_CODE = 3;
  localparam int unsigned PBCH_CCE_MAX = 88;
  localparam int unsigned PBCH_CHIPS = 116;
  localparam int unsigned PBCH_REC_BEATS = 3;

  // SFN bits a_25 (third LSB) and a_26 (second LSB), which give v' = 2 a_25 + a_26
  localparam int unsigned PBCH_SFN_THIRD_LSB = 25;
  localparam int unsigned PBCH_SFN_SECOND_LSB = 26;

  // Uplink control (UCI), base-station build
  localparam int unsigned NUM_UCI = 32;
  localparam int unsigned UCI_START_W = 12;
  localparam int unsigned UCI_E_W = E_W;
  localparam int unsigned UCI_A_W = 11;
  localparam int unsigned UCI_SB_UNIT = 4;
  localparam int unsigned UCI_E_MAX = 8192;
  localparam int unsigned UCI_A_MIN = 12;
  localparam int unsigned UCI_A_CRC11 = 20;
  localparam int unsigned UCI_NLOG_MAX = 10;
  localparam int unsigned CRC6_W = 6;
  localparam int unsigned CRC11_W = 11;
  localparam int unsigned PC_MAX = 3;
  localparam int unsigned PC_K_MIN = 18;
  localparam int unsigned PC_K_MAX = 25;
  localparam int unsigned PC_WM_MARGIN = 192;
  localparam int unsigned PC_CLASS = 5;
  localparam int unsigned METRIC_ABS_W = 16;
  localparam int unsigned UCI_CNT_W = 6;

  // SC pre-screen of DCI jobs, one threshold per aggregation level
  localparam int unsigned NUM_AL = 5;
  localparam int unsigned SCR_THR_W = 8;
  localparam int unsigned SCR_P_W = 16;
  localparam int unsigned SCR_M_W = 16;
  localparam int unsigned SCR_PE = 16;
  localparam int unsigned SCR_RD_WORDS = 2 * SCR_PE / LLR_WORD;
  localparam int unsigned SCR_CNT_W = 6;

  // Thresholds after reset, index = AL code, as the threshold rule of the
  // decoding specification gives them (dv/model/screen_thresholds.txt)
  localparam logic [NUM_AL-1:0][SCR_THR_W-1:0] SCREEN_THR_DEFAULT = {
    8'd77, 8'd76, 8'd72, 8'd52, 8'd32
  };

  typedef logic [5:0] job_idx_t;
  typedef logic [5:0] desc_idx_t;
  typedef logic [6:0] cce_t;
  typedef logic [2:0] al_code_t;
  typedef logic [1:0] size_idx_t;
  typedef logic [7:0] pay_len_t;
  typedef logic [7:0] k_len_t;
  typedef logic [E_W-1:0] e_len_t;
  typedef logic [3:0] n_log_t;
  typedef logic [RNTI_W-1:0] rnti_t;
  typedef logic [NUM_RNTI-1:0] rnti_mask_t;
  typedef logic [SEQ_W-1:0] slot_seq_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic signed [CH_W-1:0] ch_sb_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [SCR_THR_W-1:0] scr_thr_t;
  typedef logic [SCR_P_W-1:0] scr_metric_t;
  typedef logic [SCR_M_W-1:0] scr_conf_t;

  // List size as written in the register field, log2 of the list size. Codes
  // 0 and 5 to 7 are refused.
  typedef enum logic [2:0] {
    LIST_RSVD = 3'd0,
    LIST_2    = 3'd1,
    LIST_4    = 3'd2,
    LIST_8    = 3'd3,
    LIST_16   = 3'd4
  } list_code_e;

  typedef enum logic [1:0] {
    ST_DCI      = 2'd0,
    ST_NO_DCI   = 2'd1,
    ST_DEADLINE = 2'd2,
    ST_ABORTED  = 2'd3
  } status_e;

  typedef enum logic [3:0] {
    REC_JOB     = 4'h1,
    REC_SUMMARY = 4'h2,
    REC_PBCH    = 4'h3,
    REC_UCI     = 4'h4
  } rec_type_e;

  // Status field of a UCI record
  typedef enum logic [2:0] {
    UCI_FOUND     = 3'd0,
    UCI_NOT_FOUND = 3'd1,
    UCI_DEADLINE  = 3'd2,
    UCI_ABORTED   = 3'd3,
    UCI_RANGE     = 3'd4
  } uci_status_e;

  // CRC of a job. Zero is the downlink CRC24 so that phone-build tokens keep it.
  typedef enum logic [1:0] {
    CRC_24 = 2'd0,
    CRC_11 = 2'd1,
    CRC_6  = 2'd2
  } crc_kind_e;

  // L_max as written in the PBCH_CFG register field
  typedef enum logic [1:0] {
    LMAX_4    = 2'd0,
    LMAX_8    = 2'd1,
    LMAX_64   = 2'd2,
    LMAX_RSVD = 2'd3
  } lmax_code_e;

  // A PC leaf is a single frozen bit whose value each path computes from its
  // own information bits, so it is never merged into a larger node
  typedef enum logic [2:0] {
    NODE_R0  = 3'd0,
    NODE_R1  = 3'd1,
    NODE_REP = 3'd2,
    NODE_SPC = 3'd3,
    NODE_PC  = 3'd4
  } node_type_e;

  // Register banks
  typedef struct packed {
    logic                valid;
    logic                css;
    logic                seed_sel;
    cce_t                cce;
    al_code_t            al;
    logic [NUM_SIZE-1:0] size_mask;
    rnti_mask_t          rnti_mask;
  } desc_t;

  typedef struct packed {
    list_code_e         list_code;
    logic [1:0]         mu;
    logic               et_en;
    logic [GUARD_W-1:0] deadline_guard;
    logic [CPMS_W-1:0]  cycles_per_ms;
    logic                  screen_en;
    scr_thr_t [NUM_AL-1:0] screen_thr;
  } glob_cfg_t;

  // PBCH descriptor: valid, first of eight CCE units, SSB index LSBs v
  typedef struct packed {
    logic       valid;
    cce_t       cce;
    logic [2:0] v;
  } pbch_desc_t;

  // PBCH cell configuration, bit i of the masks and values is payload bit a_i
  typedef struct packed {
    logic [NID_W-1:0]  n_id;
    lmax_code_e        lmax;
    logic [PBCH_A-1:0] known_mask;
    logic [PBCH_A-1:0] known_val;
  } pbch_cfg_t;

  typedef struct packed {
    pbch_desc_t [NUM_PBCH-1:0]        pbch_desc;
    pbch_cfg_t                        pbch;
    desc_t [NUM_DESC-1:0]             desc;
    rnti_t [NUM_RNTI-1:0]             rnti;
    pay_len_t [NUM_SIZE-1:0]          size;
    logic [NUM_SEED-1:0][CINIT_W-1:0] cinit;
    glob_cfg_t                        glob;
  } bank_t;

  // UCI descriptor, the UCI's first soft bit is UCI_SB_UNIT x start
  typedef struct packed {
    logic                   valid;
    logic [UCI_START_W-1:0] start;
    logic [UCI_E_W-1:0]     e;
    logic [UCI_A_W-1:0]     a;
  } uci_desc_t;

  // UCI table of a bank, a port of its own beside bank_t that the phone build
  // ties to zero
  typedef uci_desc_t [NUM_UCI-1:0] uci_bank_t;

  // Per-context snapshot taken when a slot opens
  typedef struct packed {
    gen_t                 generation;
    slot_seq_t            slot_seq;
    glob_cfg_t            glob;
    rnti_t [NUM_RNTI-1:0] rnti;
    pbch_cfg_t            pbch;
  } slot_cfg_t;

  // Job token, carried by every unit of the job pipeline
  typedef struct packed {
    logic                ctx;
    job_idx_t            job;
    desc_idx_t           desc;
    logic                css;
    cce_t                cce;
    al_code_t            al;
    size_idx_t           size_idx;
    pay_len_t            a;
    k_len_t              k;
    e_len_t              e;
    n_log_t              n_log;
    logic [CINIT_W-1:0]  cinit;
    rnti_mask_t          rnti_mask;
    list_code_e          list_code;
    logic                et_en;
    logic                pbch;
    logic [2:0]          v;
    logic                uci;
    logic [SB_IDX_W-1:0] first_sb;
    crc_kind_e           crc_kind;
    logic [1:0]          n_pc;
    logic                n_pc_wm;
    logic                out_of_range;
    logic [UCI_A_W-1:0]  uci_a;
    logic                buf_sel;
    logic                screen;
  } job_t;

  // Node list entry written by the code constructor
  typedef struct packed {
    node_type_e          kind;
    logic [3:0]          size_log;
    logic [NLOG_MAX-1:0] start;
    k_len_t              k0;
  } node_t;

  // PC leaves of a UCI job, in decoding order. Bit k of mask[p] is set when
  // information bit k (decoding index, PC leaves not counted) lies below PC
  // leaf p in u order and in its class modulo PC_CLASS.
  typedef struct packed {
    logic [1:0]                   count;
    logic [PC_MAX-1:0][K_MAX-1:0] mask;
  } pc_table_t;

  // PBCH part of a code constructor buffer, written per job and read by the
  // result unit. Bit m of known_pos and known_bits is CRC-input bit c_m (the
  // interleaved, scrambled payload, m below 32).
  typedef struct packed {
    lmax_code_e            lmax;
    logic [PBCH_A-1:0]     mask;
    logic [PBCH_A-1:0]     known_pos;
    logic [PBCH_A-1:0]     known_bits;
    logic [PBCH_CHIPS-1:0] chips;
  } pbch_buf_t;

  // SCL core to result unit, one per decoded job
  typedef struct packed {
    job_t job;
    logic aborted;
    logic early_term;
    logic [CYC_W-1:0] cycles;
    logic [OFFSET_W-1:0] offset;
    logic [LMAX-1:0] occupied;
    logic [LMAX-1:0] alive;
    rnti_mask_t [LMAX-1:0] rnti_mask;
    logic [LMAX-1:0][PM_W-1:0] metric;
    logic [LMAX-1:0][K_MAX-1:0] info;
    logic [METRIC_ABS_W-1:0] metric_base;
    logic cancelled;
  } core_res_t;

  // Screen verdict of a job, issued in job order
  typedef struct packed {
    logic        ctx;
    job_idx_t    job;
    logic        reject;
    scr_metric_t p;
    scr_conf_t   m;
  } verdict_t;

  // Verdict as the sequencer hands it to the result unit. core_res is set
  // when a core result or cancel token of the job has come or will come.
  typedef struct packed {
    verdict_t verdict;
    logic     core_res;
  } verdict_rel_t;

  // Sequencer to result unit, in record order
  typedef enum logic [1:0] {
    CLOSE_DECODE  = 2'd0,
    CLOSE_RETIRE  = 2'd1,
    CLOSE_SUMMARY = 2'd2,
    CLOSE_RANGE   = 2'd3
  } close_kind_e;

  typedef struct packed {
    close_kind_e           kind;
    status_e               status;
    job_t                  job;
    logic                  ctx;
    slot_seq_t             slot_seq;
    gen_t                  generation;
    job_idx_t              jobs;
    logic [SKIP_CNT_W-1:0] skipped;
    logic [BEAT_CNT_W-1:0] beats;
    logic                  short_slot;
  } close_t;

  // Fields of a close token that the result unit's ready decision needs, decoded
  // as the token enters the close queue so that they come from registers
  typedef struct packed {
    logic       decode;
    logic       retire;
    logic       summary;
    logic       job_ctx;
    logic       pbch;
    logic       uci;
    logic       out_of_range;
    logic       dci;
    logic [1:0] pay_beats;
  } close_dec_t;

  // Payload beats of a DCI record, one per 64 bits of A
  function automatic logic [1:0] pay_beats_of(pay_len_t a);
    if (a > pay_len_t'(2 * RES_W)) return 2'd3;
    if (a > pay_len_t'(RES_W)) return 2'd2;
    return 2'd1;
  endfunction

  // Decoded fields of a close token, from the token's kind, status and job
  function automatic close_dec_t close_decode(close_kind_e kind, status_e status, logic job_ctx,
                                              logic pbch, pay_len_t a, logic uci = 1'b0);
    close_dec_t dec;
    dec.decode = (kind == CLOSE_DECODE);
    dec.retire = (kind == CLOSE_RETIRE);
    dec.summary = (kind == CLOSE_SUMMARY);
    dec.job_ctx = job_ctx;
    dec.pbch = pbch;
    dec.uci = uci;
    dec.out_of_range = (kind == CLOSE_RANGE);
    dec.dci = (status == ST_DCI);
    dec.pay_beats = pay_beats_of(a);
    return dec;
  endfunction

  // Dropped-slot entry kept per context
  typedef struct packed {
    logic                  pending;
    slot_seq_t             first_seq;
    logic [SEQ_W-1:0]      count;
    logic [BEAT_CNT_W-1:0] beats;
  } overrun_t;

  // One-cycle event pulses counted by the register file
  typedef struct packed {
    logic slot_open;
    logic slot_drop;
    logic summary;
    logic record;
    logic dci;
    logic abort_done;
    logic err_beats;
    logic err_skip;
    logic err_overrun;
    logic err_deadline;
    logic pbch;
    logic uci;
  } event_t;

  // Aggregation level from its code
  function automatic logic [4:0] al_from_code(al_code_t code);
    return 5'd1 << code;
  endfunction

  // Beat that holds a job's last soft bit, 108 (CCE + AL) - 1
  function automatic logic [BEAT_PTR_W-1:0] last_beat_of(cce_t cce, al_code_t al);
    logic [7:0] cce_end;
    logic [SB_IDX_W-1:0] last_sb;
    cce_end = 8'(cce) + 8'(al_from_code(al));
    last_sb = (SB_IDX_W'(cce_end) << 6) + (SB_IDX_W'(cce_end) << 5) + (SB_IDX_W'(cce_end) << 3) +
        (SB_IDX_W'(cce_end) << 2) - SB_IDX_W'(1);
    return BEAT_PTR_W'(last_sb >> 3);
  endfunction

  function automatic int unsigned list_size(list_code_e code);
    return (code == LIST_2) ? 2 : (code == LIST_4) ? 4 : (code == LIST_16) ? 16 : 8;
  endfunction

  // Mother code length by the NR rule, with n_max = 9 for DCI and PBCH and 10
  // for UCI. A UCI result of 10 (N = 1024) is out of range for the decoder.
  function automatic n_log_t n_log_of(k_len_t k, e_len_t e, int unsigned n_max);
    logic [ 3:0] ceil_log_e;
    logic [ 3:0] n1;
    logic [ 3:0] n2;
    logic [ 3:0] n;
    logic [17:0] e_x8;
    logic [17:0] nine_half;
    logic [12:0] k_x8;
    ceil_log_e = 4'd0;
    for (int m = E_W; m >= 0; m--) begin
      if ({1'b0, e} <= ((E_W + 1)'(1) << m)) ceil_log_e = 4'(m);
    end
    e_x8 = 18'(e) << 3;
    nine_half = 18'(9) << (ceil_log_e - 4'd1);
    if ((e_x8 <= nine_half) && ((16 * 32'(k)) < (9 * 32'(e)))) n1 = ceil_log_e - 4'd1;
    else n1 = ceil_log_e;
    k_x8 = 13'(k) << 3;
    n2   = 4'd0;
    for (int m = 13; m >= 0; m--) begin
      if ({1'b0, k_x8} <= (14'd1 << m)) n2 = 4'(m);
    end
    n = n1;
    if (n2 < n) n = n2;
    if (int'(n) > n_max) n = 4'(n_max);
    if (n < 4'(NLOG_MIN)) n = 4'(NLOG_MIN);
    return n;
  endfunction

  // SRAM macro that the RAM wrappers tile from, footprint in 0.01 um^2
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } ram_macro_t;

  function automatic int unsigned ceil_div(int unsigned value, int unsigned step);
    return (value + step - 1) / step;
  endfunction

  // Footprint of a depth x width array tiled from one macro
  function automatic int unsigned ram_tiled_area(int unsigned depth, int unsigned width,
                                                 ram_macro_t macro);
    return ceil_div(depth, macro.depth) * ceil_div(width, macro.width) * macro.area;
  endfunction

endpackage
