// Path-half-1 beat of the SCL core, taken from its step register
module cmr_tb_half_probe (
    input logic i_half_one
);

  assign cmr_tb_probe_pkg::half_one_beat = i_half_one;

endmodule

bind cmr_scl_core cmr_tb_half_probe u_half_probe (.i_half_one(step_a.valid && step_a.half));
