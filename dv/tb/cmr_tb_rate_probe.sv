// Job end of rate recovery, taken at its done output
module cmr_tb_rate_probe (
    input logic i_done
);

  assign cmr_tb_probe_pkg::rate_done = i_done;

endmodule

bind cmr_rate_recovery cmr_tb_rate_probe u_rate_probe (.i_done(o_done));
