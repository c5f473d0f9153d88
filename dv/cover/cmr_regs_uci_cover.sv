// Cover points of the register file's UCI part, present in the base-station build only
module cmr_regs_uci_cover #(
    parameter bit          UCI_EN = 1'b0,
    parameter int unsigned IRQ_W  = 6
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_uci_event,
    input logic [IRQ_W-1:0] i_irq_enable
);

  localparam int unsigned IRQ_UCI = 6;

  // A FOUND UCI record sets its IRQ_STATUS bit with the bit enabled
  if (UCI_EN) begin : g_uci
    cp_uci_irq :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_uci_event && i_irq_enable[IRQ_UCI]);
  end

endmodule

bind cmr_regs cmr_regs_uci_cover #(
    .UCI_EN(UCI_EN),
    .IRQ_W (IRQ_W)
) u_uci_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_uci_event (i_events.uci),
    .i_irq_enable(irq_enable_r)
);
