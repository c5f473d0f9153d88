// Read stream of one job's soft bits. Bank words (one beat each) are read in
// order behind the write pointer, and a request that starts half-way into a
// word is realigned by keeping the upper half of the previous word. Words past
// the frozen length, and the spare word at the end of a realigned request,
// are not read but taken as zero. A small FIFO decouples the bank latency from
// the consumer's ready.
module cmr_softbit_reader
  import cmr_pkg::*;
#(
    localparam int unsigned BEAT_W = SB_PER_BEAT * CH_W,
    localparam int unsigned WORD_ADDR_W = $clog2(MAX_BEATS),
    localparam int unsigned PTR_W = $clog2(MAX_BEATS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request
    input  logic                  i_rd_start,
    input  logic                  i_rd_ctx,
    input  logic   [SB_IDX_W-1:0] i_rd_first,
    input  e_len_t                i_rd_count,
    input  logic                  i_rd_cancel,
    output logic                  o_rd_idle,

    // Stream
    output logic                     o_rd_valid,
    input  logic                     i_rd_ready,
    output ch_sb_t [SB_PER_BEAT-1:0] o_rd_data,
    output logic                     o_rd_last,

    // Bank state
    input logic [1:0][PTR_W-1:0] i_wptr,
    input logic [1:0]            i_frozen,

    // Bank read port
    output logic                   o_bank_re,
    output logic                   o_bank_ctx,
    output logic [WORD_ADDR_W-1:0] o_bank_addr,
    input  logic [     BEAT_W-1:0] i_bank_rdata
);

  localparam int unsigned HALF = SB_PER_BEAT / 2;
  localparam int unsigned HALF_W = HALF * CH_W;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned LANE_W = $clog2(SB_PER_BEAT);

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
  } entry_t;

  // Request state
  logic active_r;
  logic ctx_r;
  logic half_r;
  logic [PTR_W-1:0] word_r;
  logic [PTR_W-1:0] last_word_r;
  logic [PTR_W-1:0] issue_left_r;
  logic first_word_r;
  e_len_t out_left_r;

  // Issue
  logic needed;
  logic written;
  logic zero_word;
  logic credit;
  logic issue;

  // Bank output stage
  logic inflight_r;
  logic inflight_zero_r;
  logic inflight_skip_r;
  logic [HALF_W-1:0] upper_r;
  logic [BEAT_W-1:0] word_data;
  logic [BEAT_W-1:0] beat_data;
  logic [BEAT_W-1:0] beat_masked;
  logic push;
  logic push_last;

  // Output FIFO
  entry_t [FIFO_DEPTH-1:0] fifo_r;
  logic [FIFO_PTR_W-1:0] fifo_wr_r;
  logic [FIFO_PTR_W-1:0] fifo_rd_r;
  logic [FIFO_CNT_W-1:0] fifo_count_r;
  logic pop;
  logic pop_last;

  // Words of the request: a half-word start needs one more
  logic [SB_IDX_W:0] end_index;
  logic [PTR_W-1:0] start_word;
  logic [PTR_W-1:0] end_word;
  logic [PTR_W-1:0] beats;

  assign end_index = (SB_IDX_W + 1)'(i_rd_first) + (SB_IDX_W + 1)'(i_rd_count) - (SB_IDX_W + 1)'(1);
  assign start_word = PTR_W'(i_rd_first >> LANE_W);
  assign end_word = PTR_W'(end_index >> LANE_W);
  assign beats = PTR_W'((i_rd_count + e_len_t'(SB_PER_BEAT - 1)) >> LANE_W);

  // Issue one word per cycle while the FIFO has room
  assign needed = (word_r <= last_word_r);
  assign written = (word_r < i_wptr[ctx_r]);
  assign zero_word = !needed || (!written && i_frozen[ctx_r]);
  assign credit = (32'(fifo_count_r) + 32'(inflight_r)) < FIFO_DEPTH;
  assign issue = active_r && (issue_left_r != '0) && credit && (zero_word || written);

  assign o_bank_re = issue && !zero_word;
  assign o_bank_ctx = ctx_r;
  assign o_bank_addr = WORD_ADDR_W'(word_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      ctx_r <= 1'b0;
      half_r <= 1'b0;
      word_r <= '0;
      last_word_r <= '0;
      issue_left_r <= '0;
      first_word_r <= 1'b0;
    end else if (i_rd_cancel) begin
      active_r <= 1'b0;
      issue_left_r <= '0;
    end else if (i_rd_start) begin
      active_r <= 1'b1;
      ctx_r <= i_rd_ctx;
      half_r <= i_rd_first[LANE_W-1];
      word_r <= start_word;
      last_word_r <= end_word;
      issue_left_r <= beats + PTR_W'(i_rd_first[LANE_W-1]);
      first_word_r <= 1'b1;
    end else begin
      if (issue) begin
        word_r <= word_r + PTR_W'(1);
        issue_left_r <= issue_left_r - PTR_W'(1);
        first_word_r <= 1'b0;
      end
      if (pop && pop_last) active_r <= 1'b0;
    end
  end

  // Realign and mask the words as they leave the bank
  assign word_data = inflight_zero_r ? '0 : i_bank_rdata;
  assign beat_data = half_r ? {word_data[HALF_W-1:0], upper_r} : word_data;
  assign push = inflight_r && !inflight_skip_r;
  assign push_last = (out_left_r <= e_len_t'(SB_PER_BEAT));

  for (genvar lane = 0; lane < SB_PER_BEAT; lane++) begin : g_mask
    assign beat_masked[lane*CH_W+:CH_W] =
        (e_len_t'(lane) < out_left_r) ? beat_data[lane*CH_W+:CH_W] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= 1'b0;
      inflight_zero_r <= 1'b0;
      inflight_skip_r <= 1'b0;
      out_left_r <= '0;
    end else if (i_rd_cancel) begin
      inflight_r <= 1'b0;
      out_left_r <= '0;
    end else begin
      inflight_r <= issue;
      inflight_zero_r <= zero_word;
      inflight_skip_r <= half_r && first_word_r;
      if (i_rd_start) out_left_r <= i_rd_count;
      else if (push) out_left_r <= push_last ? '0 : out_left_r - e_len_t'(SB_PER_BEAT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (inflight_r) upper_r <= word_data[BEAT_W-1:HALF_W];
  end

  // Output FIFO
  assign pop = o_rd_valid && i_rd_ready;
  assign pop_last = fifo_r[fifo_rd_r].last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r <= '0;
      fifo_rd_r <= '0;
      fifo_count_r <= '0;
    end else if (i_rd_cancel) begin
      fifo_wr_r <= '0;
      fifo_rd_r <= '0;
      fifo_count_r <= '0;
    end else begin
      if (push) fifo_wr_r <= fifo_wr_r + FIFO_PTR_W'(1);
      if (pop) fifo_rd_r <= fifo_rd_r + FIFO_PTR_W'(1);
      fifo_count_r <= fifo_count_r + FIFO_CNT_W'(push) - FIFO_CNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_r[fifo_wr_r].data <= beat_masked;
      fifo_r[fifo_wr_r].last <= push_last;
    end
  end

  assign o_rd_valid = (fifo_count_r != '0);
  assign o_rd_last  = o_rd_valid && pop_last;
  for (genvar lane = 0; lane < SB_PER_BEAT; lane++) begin : g_out
    assign o_rd_data[lane] = fifo_r[fifo_rd_r].data[lane*CH_W+:CH_W];
  end
  assign o_rd_idle = !active_r;

  // Assertions
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_start |-> o_rd_idle && !i_rd_cancel);
  a_start_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_start |-> (i_rd_first[1:0] == '0) && (i_rd_count != '0));
  a_start_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_start |-> (32'(end_index) < MAX_SB));
  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_re |-> (32'(o_bank_addr) < MAX_BEATS));
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> (fifo_count_r < FIFO_CNT_W'(FIFO_DEPTH)) || pop);
  a_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid && !i_rd_ready && !i_rd_cancel |=> o_rd_valid && $stable(
      o_rd_data
  ) && $stable(
      o_rd_last
  ));

endmodule
