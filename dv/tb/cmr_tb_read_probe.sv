// Soft-bit read start of a job and the beats of its stream, taken at the soft-bit
// buffer's read port
module cmr_tb_read_probe (
    input logic i_rd_start,
    input logic i_rd_valid,
    input logic i_rd_ready,
    input logic i_rd_last
);

  assign cmr_tb_probe_pkg::read_start = i_rd_start;
  assign cmr_tb_probe_pkg::read_beat  = i_rd_valid && i_rd_ready;
  assign cmr_tb_probe_pkg::read_last  = i_rd_valid && i_rd_ready && i_rd_last;

endmodule

bind cmr_softbit_buf cmr_tb_read_probe u_read_probe (
    .i_rd_start(i_rd_start),
    .i_rd_valid(o_rd_valid),
    .i_rd_ready(i_rd_ready),
    .i_rd_last (o_rd_last)
);
