// Scheduler-internal types
package cmr_sched_pkg;
  import cmr_pkg::*;

  localparam int unsigned JOB_CNT_W = 6;
  localparam int unsigned CLOSE_DEPTH = 4;
  localparam int unsigned SKIP_PEND_W = 12;
  localparam int unsigned DEADLINE_W = CPMS_W + 1;
  localparam int unsigned UCI_GROUP = 4;
  localparam int unsigned UCI_GROUPS = NUM_UCI / UCI_GROUP;
  localparam int unsigned UCI_IDX_W = $clog2(NUM_UCI);

  typedef logic [JOB_CNT_W-1:0] job_cnt_t;

  // One job list entry, written by expansion
  typedef struct packed {
    desc_idx_t          desc;
    logic               css;
    cce_t               cce;
    al_code_t           al;
    size_idx_t          size_idx;
    pay_len_t           a;
    n_log_t             n_log;
    logic [CINIT_W-1:0] cinit;
    rnti_mask_t         rnti_mask;
    logic               pbch;
    logic [2:0]         v;
  } job_entry_t;

  // UCI fields of a job list entry, kept beside the first NUM_UCI entries
  typedef struct packed {
    logic                uci;
    logic [SB_IDX_W-1:0] first_sb;
    e_len_t              e;
    k_len_t              k;
    crc_kind_e           crc_kind;
    logic [1:0]          n_pc;
    logic                n_pc_wm;
    logic                out_of_range;
    logic [UCI_A_W-1:0]  uci_a;
  } uci_entry_t;

endpackage
