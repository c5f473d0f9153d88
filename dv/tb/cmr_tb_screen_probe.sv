// The screen's job in progress and the first cycle in which its context is aborted
module cmr_tb_screen_probe
  import cmr_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_start,
    input job_t       i_job,
    input logic       i_ready,
    input logic [1:0] i_ctx_aborted
);

  logic ctx_r;
  logic aborted_r;
  logic busy;
  logic abort_new_r;
  logic busy_r;

  assign busy = i_rst_n && !i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= 1'b0;
      aborted_r <= 1'b0;
    end else begin
      if (i_start && i_ready) ctx_r <= i_job.ctx;
      aborted_r <= busy && i_ctx_aborted[ctx_r];
    end
  end

  // Flopped, so that a reader in another module sees each value for a whole cycle
  always_ff @(posedge i_clk) begin
    abort_new_r <= i_rst_n && busy && i_ctx_aborted[ctx_r] && !aborted_r;
    busy_r <= !i_ready;
  end

  // Not gated by reset, so that the first cycle of a reset still sees the job
  assign cmr_tb_probe_pkg::screen_busy = busy_r;
  assign cmr_tb_probe_pkg::screen_abort_new = abort_new_r;

  // Screen starts, with +screen_timing
  bit show = 1'b0;
  longint unsigned now = 0;

  initial show = $test$plusargs("screen_timing");

  always @(posedge i_clk) begin
    now <= now + 1;
    if (show && i_rst_n && i_start && i_ready)
      $display("%0d: screen start ctx %0d job %0d", now, i_job.ctx, i_job.job);
  end

endmodule

bind cmr_screen cmr_tb_screen_probe u_screen_probe (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_start      (i_start),
    .i_job        (i_job),
    .i_ready      (o_ready),
    .i_ctx_aborted(i_ctx_aborted)
);
