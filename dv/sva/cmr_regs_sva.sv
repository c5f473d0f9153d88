// Active bank and generation checks of the register file, bound into cmr_regs
module cmr_regs_sva
  import cmr_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_slot_strobe,
    input logic  i_slot_accept,
    input bank_t i_active,
    input gen_t  i_generation
);

  g_active_on_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_slot_strobe && i_slot_accept
  ) |-> $stable(
      i_active
  ))
  else $error("active bank changed outside an accepting strobe");

  g_generation_on_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_slot_strobe && i_slot_accept
  ) |-> $stable(
      i_generation
  ))
  else $error("generation changed outside an accepting strobe");

  g_generation_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      i_generation
  ) |-> i_generation == $past(
      i_generation
  ) + gen_t'(1))
  else $error("generation stepped by more than one");

  g_bank_with_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      i_active
  ) |-> $changed(
      i_generation
  ))
  else $error("active bank changed without a generation step");

endmodule

bind cmr_regs cmr_regs_sva u_regs_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_slot_strobe(i_slot_strobe),
    .i_slot_accept(i_slot_accept),
    .i_active     (o_active),
    .i_generation (o_generation)
);
