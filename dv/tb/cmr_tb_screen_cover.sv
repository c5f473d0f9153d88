// Cover points of the SC pre-screen's races with the core, ABORT and reset
module cmr_tb_screen_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_psel,
    input logic i_penable
);

  localparam int RACES = 9;
  localparam int REJECT_QUEUED = 0;
  localparam int REJECT_IN_DECODE = 1;
  localparam int REJECT_AT_RESULT = 2;
  localparam int REJECT_AFTER_RESULT = 3;
  localparam int PASS_AFTER_RESULT = 4;
  localparam int ET_BEFORE_VERDICT = 5;
  localparam int CANCEL_LAST_SORT = 6;
  localparam int ABORT_IN_SCREEN = 7;
  localparam int RESET_IN_SCREEN = 8;

  logic [RACES-1:0] race;

  // Hit counts, one variable a race, read by the testbench at its end
  int unsigned hits_reject_queued = 0;
  int unsigned hits_reject_in_decode = 0;
  int unsigned hits_reject_at_result = 0;
  int unsigned hits_reject_after_result = 0;
  int unsigned hits_pass_after_result = 0;
  int unsigned hits_et_before_verdict = 0;
  int unsigned hits_cancel_last_sort = 0;
  int unsigned hits_abort_in_screen = 0;
  int unsigned hits_reset_in_screen = 0;

  // Reset while the screen holds a job, then a setup phase in the first cycle after it
  logic running;
  logic [0:0] access_after_reset;

  cmr_tb_reset_watch #(
      .WIDTH(1)
  ) reset_watch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_state       (cmr_tb_probe_pkg::screen_busy === 1'b1),
      .o_running     (running),
      .o_access_after(access_after_reset)
  );

  // One scalar a race, gathered into the vector by one assignment, because
  // bit assignments to one vector from several statements are not all
  // followed by every simulator
  logic reject_queued;
  logic reject_in_decode;
  logic reject_at_result;
  logic reject_after_result;
  logic pass_after_result;
  logic et_before_verdict;
  logic cancel_last_sort;
  logic abort_in_screen;

  assign reject_queued = cmr_tb_probe_pkg::screen_reject_queued === 1'b1;
  assign reject_in_decode = cmr_tb_probe_pkg::screen_reject_in_decode === 1'b1;
  assign reject_at_result = cmr_tb_probe_pkg::screen_reject_at_result === 1'b1;
  assign reject_after_result = cmr_tb_probe_pkg::screen_reject_after_result === 1'b1;
  assign pass_after_result = cmr_tb_probe_pkg::screen_pass_after_result === 1'b1;
  assign et_before_verdict = cmr_tb_probe_pkg::screen_et_before_verdict === 1'b1;
  assign cancel_last_sort = cmr_tb_probe_pkg::screen_cancel_last_sort === 1'b1;
  assign abort_in_screen = cmr_tb_probe_pkg::screen_abort_new === 1'b1;

  assign race = {
    access_after_reset[0],
    abort_in_screen,
    cancel_last_sort,
    et_before_verdict,
    pass_after_result,
    reject_after_result,
    reject_at_result,
    reject_in_decode,
    reject_queued
  };

  cp_screen_reject_queued :
  cover property (@(posedge i_clk) i_rst_n && race[REJECT_QUEUED]);
  cp_screen_reject_in_decode :
  cover property (@(posedge i_clk) i_rst_n && race[REJECT_IN_DECODE]);
  cp_screen_reject_at_result :
  cover property (@(posedge i_clk) i_rst_n && race[REJECT_AT_RESULT]);
  cp_screen_reject_after_result :
  cover property (@(posedge i_clk) i_rst_n && race[REJECT_AFTER_RESULT]);
  cp_screen_pass_after_result :
  cover property (@(posedge i_clk) i_rst_n && race[PASS_AFTER_RESULT]);
  cp_screen_et_before_verdict :
  cover property (@(posedge i_clk) i_rst_n && race[ET_BEFORE_VERDICT]);
  cp_screen_cancel_last_sort :
  cover property (@(posedge i_clk) i_rst_n && race[CANCEL_LAST_SORT]);
  cp_screen_abort_in_screen :
  cover property (@(posedge i_clk) i_rst_n && race[ABORT_IN_SCREEN]);
  cp_screen_reset_apb :
  cover property (@(posedge i_clk) race[RESET_IN_SCREEN]);

  // The same conditions counted for the testbench, because not every
  // simulator runs the action of a cover property
  always @(posedge i_clk) begin
    if (i_rst_n && reject_queued) hits_reject_queued++;
    if (i_rst_n && reject_in_decode) hits_reject_in_decode++;
    if (i_rst_n && reject_at_result) hits_reject_at_result++;
    if (i_rst_n && reject_after_result) hits_reject_after_result++;
    if (i_rst_n && pass_after_result) hits_pass_after_result++;
    if (i_rst_n && et_before_verdict) hits_et_before_verdict++;
    if (i_rst_n && cancel_last_sort) hits_cancel_last_sort++;
    if (i_rst_n && abort_in_screen) hits_abort_in_screen++;
    if (access_after_reset[0]) hits_reset_in_screen++;
  end

endmodule
