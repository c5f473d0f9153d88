// Internal events of the instance that the testbench reads through bound probes
package cmr_tb_probe_pkg;

  // High in a cycle in which rate recovery starts the soft-bit read of a job
  logic read_start;

endpackage
