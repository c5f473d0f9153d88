// Behavioural model of the 1R1W register-file macro fakeregfile_32x46
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] mem[32];

  // A read of the address being written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int i = 0; i < 46; i++) begin
        if (wmask_in[i]) mem[waddr_in][i] <= wdata_in[i];
      end
    end
  end

endmodule
