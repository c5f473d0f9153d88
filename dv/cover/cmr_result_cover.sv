// Cover points of the result unit
module cmr_result_cover
  import cmr_pkg::*;
#(
    localparam int unsigned WCOUNT_W = $clog2(REC_MAX_BEATS + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_close_valid,
    input logic                  i_close_ready,
    input close_t                i_close,
    input logic   [         1:0] i_ctx_aborted,
    input logic                  i_rec_valid,
    input logic                  i_rec_fire,
    input logic   [WCOUNT_W-1:0] i_rec_count
);

  // Job record entering the FIFO, and its context's abort flag at that edge
  logic enter;
  logic enter_r;
  logic enter_ctx_r;
  logic enter_aborted_r;

  assign enter = i_close_valid && i_close_ready && (i_close.kind != CLOSE_SUMMARY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enter_r <= 1'b0;
      enter_ctx_r <= 1'b0;
      enter_aborted_r <= 1'b0;
    end else begin
      enter_r <= enter;
      enter_ctx_r <= i_close.job.ctx;
      enter_aborted_r <= i_ctx_aborted[i_close.job.ctx];
    end
  end

  // The flag rises one cycle after the ABORT write
  cp_abort_as_record_enters :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    enter_r && !enter_aborted_r && i_ctx_aborted[enter_ctx_r]);

  // A record with payload beats that finds too little room
  cp_fifo_full_record_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_valid && !i_rec_fire && (i_rec_count > WCOUNT_W'(2)));

endmodule

bind cmr_result cmr_result_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_close_valid(i_close_valid),
    .i_close_ready(o_close_ready),
    .i_close      (i_close),
    .i_ctx_aborted(i_ctx_aborted),
    .i_rec_valid  (rec_valid),
    .i_rec_fire   (fire),
    .i_rec_count  (rec_count)
);
