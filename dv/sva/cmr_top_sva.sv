// Context, abort and generation checks across the scheduler and the result unit,
// bound into cmr_top. A record's context is found from its slot number.
module cmr_top_sva
  import cmr_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_slot_accept,
    input logic                                   i_open_ctx,
    input slot_seq_t                              i_strobe_seq,
    input gen_t                                   i_generation,
    input logic                                   i_abort_req,
    input logic      [              1:0]          i_ctx_busy,
    input overrun_t  [              1:0]          i_overrun,
    input logic                                   i_fire,
    input logic      [REC_MAX_BEATS-1:0][RES_W:0] i_beats
);

  logic [RES_W-1:0] beat0;
  logic rec_job;
  logic rec_summary;
  logic rec_overrun;
  logic [1:0] rec_of;

  // Open slots: number, snapshot generation, abort mark
  logic [1:0] open_r;
  slot_seq_t [1:0] seq_r;
  gen_t [1:0] gen_r;
  logic [1:0] marked_r;
  logic [1:0] summed_r;
  logic opened_r;
  logic opened_ctx_r;
  logic [1:0] last;

  assign beat0 = i_beats[0][RES_W-1:0];
  assign rec_job = i_fire && (beat0[63:60] == REC_JOB);
  assign rec_summary = i_fire && (beat0[63:60] == REC_SUMMARY) && !beat0[57];
  assign rec_overrun = i_fire && (beat0[63:60] == REC_SUMMARY) && beat0[57];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      rec_of[c] = open_r[c] && !summed_r[c] && (beat0[55:40] == seq_r[c]);
      last[c] = (rec_summary && rec_of[c] && !i_overrun[c].pending) || (rec_overrun && summed_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= '0;
      marked_r <= '0;
      summed_r <= '0;
      opened_r <= 1'b0;
    end else begin
      opened_r <= i_slot_accept;
      opened_ctx_r <= i_open_ctx;
      for (int c = 0; c < 2; c++) begin
        if (i_abort_req && open_r[c]) marked_r[c] <= 1'b1;
        if (rec_summary && rec_of[c] && i_overrun[c].pending) summed_r[c] <= 1'b1;
        if (last[c]) begin
          open_r[c]   <= 1'b0;
          marked_r[c] <= 1'b0;
          summed_r[c] <= 1'b0;
        end
      end
      if (i_slot_accept) begin
        open_r[i_open_ctx] <= 1'b1;
        seq_r[i_open_ctx] <= i_strobe_seq;
        marked_r[i_open_ctx] <= 1'b0;
        summed_r[i_open_ctx] <= 1'b0;
      end
      if (opened_r) gen_r[opened_ctx_r] <= i_generation;
    end
  end

  t_reopen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_accept |-> !open_r[i_open_ctx])
  else $error("context reopened before its summary and overrun entry were posted");

  t_busy_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> i_ctx_busy == open_r)
  else $error("context busy before or after its last record");

  t_record_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_job || rec_summary |-> (rec_of != '0))
  else $error("record of no open slot");

  t_abort_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_job && |(rec_of & marked_r) |-> beat0[59:58] == ST_ABORTED)
  else $error("result record of a slot after its abort");

  t_job_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_job && rec_of[0] |-> beat0[39:24] == gen_r[0])
  else $error("record with another generation than its slot");

  t_job_generation_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_job && rec_of[1] |-> beat0[39:24] == gen_r[1])
  else $error("record with another generation than its slot");

endmodule

bind cmr_top cmr_top_sva u_top_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_slot_accept(slot_accept),
    .i_open_ctx   (open_ctx),
    .i_strobe_seq (strobe_seq),
    .i_generation (active_generation),
    .i_abort_req  (abort_req),
    .i_ctx_busy   (ctx_busy),
    .i_overrun    (overrun),
    .i_fire       (u_result.fire),
    .i_beats      (u_result.rec_beats)
);
