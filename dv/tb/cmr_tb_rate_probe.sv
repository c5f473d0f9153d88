// UCI jobs taken by rate recovery, and the end of every job
module cmr_tb_rate_probe
  import cmr_pkg::*;
(
    input logic i_start,
    input logic i_ready,
    input job_t i_job,
    input logic i_done
);

  assign cmr_tb_probe_pkg::rate_uci_start = i_start && i_ready && i_job.uci;
  assign cmr_tb_probe_pkg::rate_uci_e = 16'(i_job.e);
  assign cmr_tb_probe_pkg::rate_done = i_done;

endmodule

bind cmr_rate_recovery cmr_tb_rate_probe u_rate_probe (
    .i_start(i_start),
    .i_ready(o_ready),
    .i_job  (i_job),
    .i_done (o_done)
);
