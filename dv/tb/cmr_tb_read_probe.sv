// Soft-bit read start of a job, taken at the soft-bit buffer's read port
module cmr_tb_read_probe (
    input logic i_rd_start
);

  assign cmr_tb_probe_pkg::read_start = i_rd_start;

endmodule

bind cmr_softbit_buf cmr_tb_read_probe u_read_probe (.i_rd_start(i_rd_start));
