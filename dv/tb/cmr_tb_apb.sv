// APB4 master that counts wait states and checks them
module cmr_tb_apb (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  // Wait states outside a reset, and transfers that did not get exactly one on
  // a read and none on a write. An access phase held through a reset waits for
  // the slave to leave reset, which the port checks time on their own.
  int unsigned wait_states = 0;
  int unsigned wrong_waits = 0;
  logic held = 1'b0;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // One transfer. The setup phase is driven after the current negedge, so the
  // call must start right after a negedge of the clock.
  task automatic transfer(input logic write, input logic [11:0] address, input logic [31:0] data,
                          input logic [3:0] strobes, output logic [31:0] rdata, output logic error);
    int unsigned waits;
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = address;
    o_pwdata = write ? data : 32'h0;
    o_pstrb = write ? strobes : 4'h0;
    o_pprot = 3'($urandom_range(7));
    @(negedge i_clk);
    o_penable = 1'b1;
    held = 1'b0;
    waits = 0;
    forever begin
      @(posedge i_clk);
      if (!i_rst_n) held = 1'b1;
      if (i_pready) break;
      if (!held) waits++;
    end
    wait_states += waits;
    if (!held && waits != (write ? 0 : 1)) wrong_waits++;
    rdata = i_prdata;
    error = i_pslverr;
    @(negedge i_clk);
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_pwdata = '0;
    o_pstrb = '0;
  endtask

endmodule
