// Soft-bit stream source with random idle cycles
module cmr_tb_sb_source (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_tvalid,
    input  logic        i_tready,
    output logic [63:0] o_tdata,
    output logic [ 4:0] o_tuser,
    output logic        o_tlast
);

  int unsigned idle_percent = 0;
  longint unsigned beats_sent = 0;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tuser  = '0;
    o_tlast  = 1'b0;
  end

  // Present one beat after optional idle cycles and hold it until taken.
  // Starts and ends right after a negedge.
  task automatic send(input logic [63:0] data, input logic [4:0] user, input logic last);
    while ($urandom_range(99) < idle_percent) @(negedge i_clk);
    o_tvalid = 1'b1;
    o_tdata  = data;
    o_tuser  = user;
    o_tlast  = last;
    forever begin
      @(posedge i_clk);
      if (i_tready && i_rst_n) break;
    end
    beats_sent++;
    @(negedge i_clk);
    o_tvalid = 1'b0;
    o_tdata  = 64'hx;
    o_tuser  = 5'hx;
    o_tlast  = 1'bx;
  endtask

endmodule
