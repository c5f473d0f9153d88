// Proof harness of the active bank: it changes only at an accepting strobe
module cmr_fv_regs
  import cmr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [ 3:0] i_pstrb,
    input logic [ 2:0] i_pprot,

    // Scheduler
    input logic            i_slot_strobe,
    input logic            i_slot_accept,
    input logic            i_abort_busy,
    input logic      [1:0] i_ctx_busy,
    input slot_seq_t       i_slot_seq,
    input event_t          i_events
);

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  bank_t active;
  gen_t generation;
  logic abort_req;
  logic irq;

  cmr_regs u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .i_slot_strobe(i_slot_strobe),
      .i_slot_accept(i_slot_accept),
      .o_active     (active),
      .o_generation (generation),
      .o_abort_req  (abort_req),
      .i_abort_busy (i_abort_busy),
      .i_ctx_busy   (i_ctx_busy),
      .i_slot_seq   (i_slot_seq),
      .i_events     (i_events),
      .o_irq        (irq)
  );

  // The scheduler accepts only in a strobe cycle
  a_accept_strobe :
  assume property (@(posedge i_clk) !i_slot_accept || i_slot_strobe);

  // Previous cycle
  logic  valid_r = 1'b0;
  logic  rst_n_r;
  logic  accept_r;
  bank_t active_r;
  gen_t  generation_r;

  always_ff @(posedge i_clk) begin
    valid_r <= 1'b1;
    rst_n_r <= i_rst_n;
    accept_r <= i_slot_strobe && i_slot_accept;
    active_r <= active;
    generation_r <= generation;
  end

  // Bank and generation change together, only after an accepting strobe
  f_active_on_accept :
  assert property (@(posedge i_clk) !valid_r || !rst_n_r || accept_r || (active == active_r));

  f_generation_on_accept :
  assert property (@(posedge i_clk)
    !valid_r || !rst_n_r || accept_r || (generation == generation_r));

  f_generation_step :
  assert property (@(posedge i_clk)
    !valid_r || !rst_n_r || (generation == generation_r) ||
    (generation == generation_r + gen_t'(1)));

  f_bank_with_generation :
  assert property (@(posedge i_clk)
    !valid_r || !rst_n_r || (active == active_r) || (generation != generation_r));

endmodule
