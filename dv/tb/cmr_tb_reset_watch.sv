// States that a reset interrupted, and an APB setup phase in the first cycle after it
module cmr_tb_reset_watch #(
    parameter int WIDTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_psel,
    input  logic             i_penable,
    input  logic [WIDTH-1:0] i_state,
    output logic             o_running,
    output logic [WIDTH-1:0] o_access_after
);

  logic running = 1'b0;
  logic [WIDTH-1:0] interrupted = '0;
  logic first_after_reset;

  assign first_after_reset = i_rst_n && !running;
  assign o_running = running;
  assign o_access_after = first_after_reset && i_psel && !i_penable ? interrupted : '0;

  // Latched in the first cycle of the reset, held until the first cycle after it
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (running) interrupted <= i_state;
      running <= 1'b0;
    end else begin
      running <= 1'b1;
      if (!first_after_reset) interrupted <= '0;
    end
  end

endmodule
