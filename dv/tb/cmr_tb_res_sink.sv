// Result stream sink with random and scheduled backpressure
module cmr_tb_res_sink (
    input  logic i_clk,
    input  logic i_stall,
    output logic o_tready
);

  int unsigned busy_percent = 0;

  initial o_tready = 1'b0;

  always @(negedge i_clk) begin
    o_tready <= !i_stall && ($urandom_range(99) >= busy_percent);
  end

endmodule
