// Netlist from unknown state: every control output must be known once reset ends
module tb_gate_reset;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned AFTER_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  // Ports
  // Every input is idle and known from time 0, so an unknown output can only
  // come from state that reset did not set.
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        sb_tready;
  logic        res_tvalid;
  logic [63:0] res_tdata;
  logic        res_tlast;
  logic        irq;
  logic [ 5:0] controls;

  cmr_top dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (1'b0),
      .i_penable    (1'b0),
      .i_pwrite     (1'b0),
      .i_paddr      (12'h000),
      .i_pwdata     (32'h0000_0000),
      .i_pstrb      (4'h0),
      .i_pprot      (3'h0),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .i_slot_strobe(1'b0),
      .i_sb_tvalid  (1'b0),
      .o_sb_tready  (sb_tready),
      .i_sb_tdata   (64'h0),
      .i_sb_tuser   (5'h00),
      .i_sb_tlast   (1'b0),
      .o_res_tvalid (res_tvalid),
      .i_res_tready (1'b1),
      .o_res_tdata  (res_tdata),
      .o_res_tlast  (res_tlast),
      .o_irq        (irq)
  );

  assign controls = {pready, pslverr, sb_tready, res_tvalid, res_tlast, irq};

  task automatic check_quiet(input string phase);
    if (pready !== 1'b0 || pslverr !== 1'b0 || sb_tready !== 1'b0 || res_tvalid !== 1'b0 ||
        irq !== 1'b0) begin
      $display(
          "%s, cycle %0d: quiet outputs not low (o_pready %b, o_pslverr %b, o_sb_tready %b, o_res_tvalid %b, o_irq %b)",
          phase, cycle, pready, pslverr, sb_tready, res_tvalid, irq);
      errors++;
    end
  endtask

  task automatic check_known();
    if ($isunknown(controls)) begin
      $display(
          "after reset, cycle %0d: unknown control output (o_pready %b, o_pslverr %b, o_sb_tready %b, o_res_tvalid %b, o_res_tlast %b, o_irq %b)",
          cycle, pready, pslverr, sb_tready, res_tvalid, res_tlast, irq);
      errors++;
    end
  endtask

  initial begin
    // In reset
    // The gated outputs must be low from the very first cycle, before any
    // clock edge has reached a register.
    #1;
    check_quiet("reset, before the first edge");
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle++;
      check_quiet("reset");
    end

    // After reset
    rst_n = 1'b1;
    repeat (AFTER_CYCLES) begin
      @(negedge clk);
      cycle++;
      check_known();
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failed checks", errors);
    $finish;
  end

endmodule
