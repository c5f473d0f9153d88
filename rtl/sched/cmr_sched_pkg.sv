// Scheduler-internal types
package cmr_sched_pkg;
  import cmr_pkg::*;

  localparam int unsigned JOB_CNT_W = 6;
  localparam int unsigned CLOSE_DEPTH = 4;
  localparam int unsigned PREP_DEPTH = 2;
  localparam int unsigned SKIP_PEND_W = 12;
  localparam int unsigned DEADLINE_W = CPMS_W + 1;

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

endpackage
