// Internal events of the instance that the testbench reads through bound probes
package cmr_tb_probe_pkg;

  // High in a cycle in which rate recovery starts the soft-bit read of a job
  logic read_start;

  // High in a cycle in which the SCL core issues a beat for path half 1 (L = 16)
  logic half_one_beat;

  // Read stream of the soft-bit buffer: a beat taken, and whether it is the last
  logic read_beat;
  logic read_last;

  // Rate recovery takes a UCI job (with its E), and ends any job
  logic rate_uci_start;
  logic [15:0] rate_uci_e;
  logic rate_done;

  // SCL core on a UCI job: a PC leaf in progress, the second stage of the last
  // sort, and the first cycle in which the core sees its context aborted
  logic core_uci_pc_leaf;
  logic core_uci_last_sort;
  logic core_abort_new;

  // SC pre-screen against the core, one pulse per job: a reject of a job that
  // the core never starts, a reject while the core decodes the job, in the
  // cycle the core's result is first presented and after it, a pass after the
  // core's result, and a core result ended by early termination before the
  // job's verdict
  logic screen_reject_queued;
  logic screen_reject_in_decode;
  logic screen_reject_at_result;
  logic screen_reject_after_result;
  logic screen_pass_after_result;
  logic screen_et_before_verdict;

  // The core's cancel in the second stage of the last sort of a job
  logic screen_cancel_last_sort;

  // The screen holds a job, and the first cycle in which that job's context is aborted
  logic screen_busy;
  logic screen_abort_new;

endpackage
