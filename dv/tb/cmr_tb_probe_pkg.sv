// Internal events of the instance that the testbench reads through bound probes
package cmr_tb_probe_pkg;

  // High in a cycle in which rate recovery starts the soft-bit read of a job
  logic read_start;

  // High in a cycle in which the SCL core issues a beat for path half 1 (L = 16)
  logic half_one_beat;

  // High in a cycle in which rate recovery ends a job (its o_done)
  logic rate_done;

endpackage
