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

endpackage
