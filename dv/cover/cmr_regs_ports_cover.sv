// Cover points of the same-cycle cases at the register ports
module cmr_regs_ports_cover #(
    parameter int unsigned WORD_W  = 10,
    parameter int unsigned IRQ_W   = 6,
    parameter int unsigned NUM_CNT = 8
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_psel,
    input logic               i_penable,
    input logic               i_pwrite,
    input logic               i_capture,
    input logic               i_access,
    input logic               i_read_wait,
    input logic               i_refused,
    input logic               i_read_refused,
    input logic               i_is_global,
    input logic [ WORD_W-1:0] i_word,
    input logic [  IRQ_W-1:0] i_irq_set,
    input logic [NUM_CNT-1:0] i_count_step,
    input logic               i_apply,
    input logic               i_write_ok,
    input logic               i_slot_strobe,
    input logic               i_pending,
    input logic               i_shadow,
    input logic               i_commit_write,
    input logic               i_cancel_write,
    input logic               i_error
);

  localparam logic [WORD_W-1:0] W_STATUS = WORD_W'(3);
  localparam logic [WORD_W-1:0] W_IRQ_STATUS = WORD_W'(4);
  localparam logic [WORD_W-1:0] W_CNT_FIRST = WORD_W'(8);

  logic setup_read;
  logic wait_read;
  logic access_read;
  logic counter_read;
  logic counter_steps;
  logic after_reset;
  logic setup_shadow_write;

  assign setup_read = i_capture && !i_penable && !i_pwrite && !i_refused;
  assign wait_read = i_read_wait && !i_read_refused;
  assign access_read = i_access && !i_pwrite;
  assign setup_shadow_write = i_capture && !i_penable && i_pwrite && i_shadow;
  assign counter_read = i_is_global && (i_word >= W_CNT_FIRST) && (i_word < W_CNT_FIRST + NUM_CNT);
  assign counter_steps = counter_read && i_count_step[3'(i_word-W_CNT_FIRST)];

  always_ff @(posedge i_clk) after_reset <= !i_rst_n;

  // Events from the setup phase of a read to the cycle in which it completes
  cp_read_irq_event_setup :
  cover property (@(posedge i_clk) setup_read && i_is_global && (i_word == W_IRQ_STATUS)
                  && (i_irq_set != '0));
  cp_read_irq_event_wait :
  cover property (@(posedge i_clk) wait_read && i_is_global && (i_word == W_IRQ_STATUS)
                  && (i_irq_set != '0));
  cp_read_irq_event_access :
  cover property (@(posedge i_clk) access_read && i_is_global && (i_word == W_IRQ_STATUS)
                  && (i_irq_set != '0));
  cp_read_count_step_setup :
  cover property (@(posedge i_clk) setup_read && counter_steps);
  cp_read_count_step_wait :
  cover property (@(posedge i_clk) wait_read && counter_steps);
  cp_read_status_apply_setup :
  cover property (@(posedge i_clk) setup_read && i_is_global && (i_word == W_STATUS) && i_apply);
  cp_read_status_apply_wait :
  cover property (@(posedge i_clk) wait_read && i_is_global && (i_word == W_STATUS) && i_apply);
  cp_read_status_apply_access :
  cover property (@(posedge i_clk) access_read && i_is_global && (i_word == W_STATUS) && i_apply);

  // Reads next to a reset or to another access
  cp_read_setup_after_reset :
  cover property (@(posedge i_clk) i_rst_n && after_reset && i_psel && !i_penable && !i_pwrite);
  cp_read_held_through_reset :
  cover property (@(posedge i_clk) i_rst_n && after_reset && i_psel && i_penable && !i_pwrite);
  cp_read_after_read :
  cover property (@(posedge i_clk) i_rst_n && $past(
      i_rst_n
  ) && i_psel && !i_penable && !i_pwrite && $past(
      access_read
  ));
  cp_read_after_w1c :
  cover property (@(posedge i_clk) $past(
      i_rst_n
  ) && setup_read && i_is_global && (i_word == W_IRQ_STATUS) && $past(
      i_write_ok && i_is_global && (i_word == W_IRQ_STATUS)
  ));

  // Refusals decided in the setup phase
  cp_shadow_setup_at_apply :
  cover property (@(posedge i_clk) setup_shadow_write && i_apply);
  cp_shadow_access_at_apply :
  cover property (@(posedge i_clk) i_access && i_pwrite && i_shadow && i_apply);
  cp_shadow_setup_kept_pending :
  cover property (@(posedge i_clk) setup_shadow_write && i_slot_strobe && i_pending && !i_apply);
  cp_shadow_setup_after_commit :
  cover property (@(posedge i_clk) $past(i_rst_n) && setup_shadow_write && $past(i_commit_write));
  cp_shadow_setup_after_cancel :
  cover property (@(posedge i_clk) $past(i_rst_n) && setup_shadow_write && $past(i_cancel_write));
  cp_shadow_setup_after_apply :
  cover property (@(posedge i_clk) $past(i_rst_n) && setup_shadow_write && $past(i_apply));
  cp_commit_before_apply :
  cover property (@(posedge i_clk) i_rst_n && $past(
      i_rst_n
  ) && i_apply && $past(
      i_commit_write && i_pending
  ));
  cp_commit_setup_at_apply :
  cover property (@(posedge i_clk) $past(i_rst_n) && i_commit_write && $past(i_apply));
  cp_cancel_before_strobe :
  cover property (@(posedge i_clk) i_rst_n && $past(
      i_rst_n
  ) && i_slot_strobe && !i_pending && $past(
      i_cancel_write && i_pending
  ));
  cp_cancel_setup_at_apply :
  cover property (@(posedge i_clk) $past(i_rst_n) && i_cancel_write && $past(i_apply));
  cp_setup_after_error :
  cover property (@(posedge i_clk) $past(i_rst_n) && i_capture && !i_penable && $past(i_error));
  cp_write_setup_after_reset :
  cover property (@(posedge i_clk) i_rst_n && after_reset && i_psel && !i_penable && i_pwrite);
  cp_write_held_through_reset :
  cover property (@(posedge i_clk) i_rst_n && after_reset && i_psel && i_penable && i_pwrite);

endmodule

bind cmr_regs cmr_regs_ports_cover u_ports_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_capture     (capture),
    .i_access      (access),
    .i_read_wait   (read_wait_r),
    .i_read_refused(refused_r),
    .i_refused     (refused_nxt),
    .i_is_global   (is_global),
    .i_word        (word),
    .i_irq_set     (irq_set),
    .i_count_step  (count_inc_r),
    .i_apply       (apply),
    .i_write_ok    (write_ok),
    .i_slot_strobe (i_slot_strobe),
    .i_pending     (pending_r),
    .i_shadow      (bank_hit && !active_half),
    .i_commit_write(commit_write),
    .i_cancel_write(cancel_write),
    .i_error       (o_pslverr)
);
