// Active bank, generation and LIST refusal checks of the register file, bound
// into cmr_regs
module cmr_regs_sva
  import cmr_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_psel,
    input logic         i_penable,
    input logic         i_pwrite,
    input logic  [11:0] i_paddr,
    input logic  [31:0] i_pwdata,
    input logic         i_pready,
    input logic         i_pslverr,
    input logic         i_slot_strobe,
    input logic         i_slot_accept,
    input bank_t        i_shadow,
    input bank_t        i_active,
    input gen_t         i_generation
);

  localparam logic [11:0] CFG_ADDR = 12'h040;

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

  // LIST codes 0 and 5 to 7 are refused and leave the shadow bank as it was
  logic list_refused;

  assign list_refused = i_psel && i_penable && i_pwrite && i_pready && (i_paddr == CFG_ADDR) &&
      ((i_pwdata[2:0] < LIST_2) || (i_pwdata[2:0] > LIST_16));

  g_list_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_refused |-> i_pslverr)
  else $error("write of an illegal LIST code completed without PSLVERR");

  g_list_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_refused |=> $stable(i_shadow))
  else $error("write of an illegal LIST code changed the shadow bank");

endmodule

bind cmr_regs cmr_regs_sva u_regs_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_psel       (i_psel),
    .i_penable    (i_penable),
    .i_pwrite     (i_pwrite),
    .i_paddr      (i_paddr),
    .i_pwdata     (i_pwdata),
    .i_pready     (o_pready),
    .i_pslverr    (o_pslverr),
    .i_slot_strobe(i_slot_strobe),
    .i_slot_accept(i_slot_accept),
    .i_shadow     (shadow_r),
    .i_active     (o_active),
    .i_generation (o_generation)
);
