// Two channel LLR buffers of 64 words x 8 LLRs in flops. Rate recovery clears
// a buffer with its fill pattern, accumulates one soft bit per lane and cycle
// into it, and for codes of 128 bits or less deinterleaves it in place in one
// cycle at the end. The core reads two words of either buffer combinationally,
// and the screen four through a port of its own. Each buffer keeps the sum of
// its LLR magnitudes, the confidence sum, up to date at every accumulate.
module cmr_rate_llr_buf
  import cmr_pkg::*;
  import cmr_const_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Buffer under construction
    input logic   i_sel,
    input n_log_t i_n_log,

    // Clear with fill pattern, 1 = shortened (+127)
    input logic                               i_init,
    input logic [LLR_WORDS-1:0][LLR_WORD-1:0] i_fill,

    // Accumulate, one word address per lane
    input logic                                  i_acc_valid,
    input logic   [LLR_WORD-1:0]                 i_acc_en,
    input logic   [LLR_WORD-1:0][LLR_ADDR_W-1:0] i_acc_addr,
    input ch_sb_t [LLR_WORD-1:0]                 i_acc_value,

    // Lane addresses of the accumulate in the next cycle
    input logic                                i_next_valid,
    input logic [LLR_WORD-1:0][LLR_ADDR_W-1:0] i_next_addr,

    // Sub-block deinterleaving of a small code
    input logic i_permute,

    // Core read ports
    input  logic                  i_rd_buf,
    input  logic [LLR_ADDR_W-1:0] i_rd_addr0,
    input  logic [LLR_ADDR_W-1:0] i_rd_addr1,
    output llr_t [  LLR_WORD-1:0] o_rd_data0,
    output llr_t [  LLR_WORD-1:0] o_rd_data1,

    // Screen read port
    input  logic                                    i_scr_buf,
    input  logic [SCR_RD_WORDS-1:0][LLR_ADDR_W-1:0] i_scr_addr,
    output llr_t [SCR_RD_WORDS-1:0][  LLR_WORD-1:0] o_scr_data,

    // Confidence sum of each buffer
    output scr_conf_t [1:0] o_conf
);

  localparam int unsigned SMALL_POS = 128;
  localparam int unsigned SBI_BLOCKS = 32;
  localparam llr_t LLR_POS_MAX = llr_t'(LLR_MAX);
  localparam llr_t LLR_NEG_MAX = -llr_t'(LLR_MAX);
  localparam int unsigned SUM_W = LLR_W + 1;
  localparam int unsigned MAG_W = LLR_W - 1;
  localparam int unsigned SB_MAG_W = CH_W - 1;
  localparam int unsigned DELTA_SUM_W = CH_W + $clog2(LLR_WORD);
  localparam int unsigned CONF_RANGE_W = SCR_M_W + 1;
  localparam int unsigned CONF_MAX = NMAX * LLR_MAX;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [CH_W-1:0] delta_t;
  typedef logic signed [DELTA_SUM_W-1:0] delta_sum_t;

  llr_t [1:0][LLR_WORDS-1:0][LLR_WORD-1:0] buf_r;

  // Source position of every position under deinterleaving, per code length
  function automatic int unsigned deinterleave_src(int unsigned pos, int unsigned n_log);
    int unsigned block_size;
    block_size = (1 << n_log) / SBI_BLOCKS;
    return int'(CMR_SBI_INV[pos/block_size]) * block_size + (pos % block_size);
  endfunction

  // Saturating accumulate per lane
  llr_t [LLR_WORD-1:0] acc_old;
  llr_t [LLR_WORD-1:0] acc_new;

  for (genvar lane = 0; lane < LLR_WORD; lane++) begin : g_acc
    sum_t sum;
    assign acc_old[lane] = buf_r[i_sel][i_acc_addr[lane]][lane];
    assign sum = SUM_W'(acc_old[lane]) + SUM_W'(i_acc_value[lane]);
    assign acc_new[lane] = (sum > sum_t'(LLR_MAX)) ? LLR_POS_MAX :
        (sum < -sum_t'(LLR_MAX)) ? LLR_NEG_MAX : llr_t'(sum);
  end

  // Deinterleaved image of the small codes
  llr_t [SMALL_POS-1:0] small_image;

  for (genvar pos = 0; pos < SMALL_POS; pos++) begin : g_small
    localparam int unsigned SRC32 = (pos < 32) ? deinterleave_src(pos, 5) : pos;
    localparam int unsigned SRC64 = (pos < 64) ? deinterleave_src(pos, 6) : pos;
    localparam int unsigned SRC128 = deinterleave_src(pos, 7);
    always_comb begin
      unique case (i_n_log)
        n_log_t'(5): small_image[pos] = buf_r[i_sel][SRC32/LLR_WORD][SRC32%LLR_WORD];
        n_log_t'(6): small_image[pos] = buf_r[i_sel][SRC64/LLR_WORD][SRC64%LLR_WORD];
        default: small_image[pos] = buf_r[i_sel][SRC128/LLR_WORD][SRC128%LLR_WORD];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < LLR_WORDS; w++) begin
        for (int lane = 0; lane < LLR_WORD; lane++) begin
          if (i_sel == 1'(b)) begin
            if (i_init) begin
              buf_r[b][w][lane] <= i_fill[w][lane] ? LLR_POS_MAX : '0;
            end else if (i_permute) begin
              if (w * LLR_WORD < SMALL_POS) buf_r[b][w][lane] <= small_image[w*LLR_WORD+lane];
            end else if (i_acc_valid && i_acc_en[lane] && (i_acc_addr[lane] == LLR_ADDR_W'(w))) begin
              buf_r[b][w][lane] <= acc_new[lane];
            end
          end
        end
      end
    end
  end

  assign o_rd_data0 = buf_r[i_rd_buf][i_rd_addr0];
  assign o_rd_data1 = buf_r[i_rd_buf][i_rd_addr1];

  for (genvar word = 0; word < SCR_RD_WORDS; word++) begin : g_scr_read
    assign o_scr_data[word] = buf_r[i_scr_buf][i_scr_addr[word]];
  end

  // Confidence sums. Each lane's old LLR is read one cycle ahead of its
  // accumulate, so the magnitude change of the last beat enters the sum at
  // the same edge as the beat enters the buffer, and o_conf is final with
  // o_done. The early read never misses a write, because a position comes
  // back at the earliest N/8 >= 4 beats later.
  logic [LLR_WORD-1:0][MAG_W-1:0] next_mag;
  logic [LLR_WORD-1:0] next_neg;
  logic [LLR_WORD-1:0][MAG_W-1:0] old_mag_r;
  logic [LLR_WORD-1:0] old_neg_r;

  for (genvar lane = 0; lane < LLR_WORD; lane++) begin : g_next
    llr_t next_old;
    assign next_old = buf_r[i_sel][i_next_addr[lane]][lane];
    assign next_neg[lane] = next_old[LLR_W-1];
    assign next_mag[lane] = MAG_W'(next_neg[lane] ? -next_old : next_old);
  end

  always_ff @(posedge i_clk) begin
    if (i_next_valid) begin
      old_mag_r <= next_mag;
      old_neg_r <= next_neg;
    end
  end

  // |new| - |old| per lane, between -31 and 31. With old and the soft bit of
  // one sign the sum saturates at 127, otherwise the magnitude first falls.
  delta_t [LLR_WORD-1:0] delta;

  for (genvar lane = 0; lane < LLR_WORD; lane++) begin : g_delta
    logic value_neg;
    logic [SB_MAG_W-1:0] value_mag;
    logic [MAG_W-1:0] headroom;
    logic same_sign;
    sum_t rise;
    sum_t fall;

    assign value_neg = i_acc_value[lane][CH_W-1];
    assign value_mag = SB_MAG_W'(value_neg ? -i_acc_value[lane] : i_acc_value[lane]);
    assign headroom = MAG_W'(LLR_MAX) - old_mag_r[lane];
    assign same_sign = (value_neg == old_neg_r[lane]) || (old_mag_r[lane] == '0);
    assign rise = (MAG_W'(value_mag) <= headroom) ? sum_t'(value_mag) : sum_t'(headroom);
    assign fall = (MAG_W'(value_mag) <= old_mag_r[lane]) ? -sum_t'(value_mag) :
        sum_t'(value_mag) - (sum_t'(old_mag_r[lane]) <<< 1);

    always_comb begin
      delta[lane] = '0;
      if (i_acc_en[lane]) delta[lane] = delta_t'(same_sign ? rise : fall);
    end
  end

  delta_sum_t delta_sum;
  scr_conf_t [1:0] conf_r;

  always_comb begin
    delta_sum = '0;
    for (int lane = 0; lane < LLR_WORD; lane++) begin
      delta_sum = delta_sum + delta_sum_t'(delta[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      conf_r <= '0;
    end else if (i_init) begin
      conf_r[i_sel] <= '0;
    end else if (i_acc_valid) begin
      conf_r[i_sel] <= conf_r[i_sel] + {{(SCR_M_W - DELTA_SUM_W) {delta_sum[DELTA_SUM_W-1]}},
                                         delta_sum};
    end
  end

  assign o_conf = conf_r;

  // Assertions
  a_one_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_init, i_permute, i_acc_valid}
  ));
  a_permute_small :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_permute |-> (i_n_log <= n_log_t'(7)));
  logic [LLR_WORD-1:0] value_clamped;
  for (genvar lane = 0; lane < LLR_WORD; lane++) begin : g_value_check
    assign value_clamped[lane] = (i_acc_value[lane] != ch_sb_t'(-(1 << (CH_W - 1))));
  end
  a_value_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> &(value_clamped | ~i_acc_en));

  // The early read saw what the accumulate reads
  logic [LLR_WORD-1:0] early_read_ok;
  for (genvar lane = 0; lane < LLR_WORD; lane++) begin : g_early_check
    assign early_read_ok[lane] = ({old_neg_r[lane], old_mag_r[lane]} ==
                                  {acc_old[lane][LLR_W-1], MAG_W'(acc_old[lane][LLR_W-1] ?
                                  -acc_old[lane] : acc_old[lane])});
  end
  a_accumulate_read_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_acc_valid |-> $past(
      i_next_valid
  ));
  a_early_read_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> &(early_read_ok | ~i_acc_en));

  // The sum never wraps: it stays between 0 and 512 x 127
  logic signed [CONF_RANGE_W-1:0] conf_next;
  assign conf_next = $signed({1'b0, conf_r[i_sel]}) + CONF_RANGE_W'(delta_sum);
  a_conf_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acc_valid |-> (conf_next >= 0) && (conf_next <= CONF_RANGE_W'(CONF_MAX)));

endmodule
