// Two channel LLR buffers of 64 words x 8 LLRs in flops. Rate recovery clears
// a buffer with its fill pattern, accumulates one soft bit per lane and cycle
// into it, and for codes of 128 bits or less deinterleaves it in place in one
// cycle at the end. The core reads two words of either buffer combinationally.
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

    // Sub-block deinterleaving of a small code
    input logic i_permute,

    // Core read ports
    input  logic                  i_rd_buf,
    input  logic [LLR_ADDR_W-1:0] i_rd_addr0,
    input  logic [LLR_ADDR_W-1:0] i_rd_addr1,
    output llr_t [  LLR_WORD-1:0] o_rd_data0,
    output llr_t [  LLR_WORD-1:0] o_rd_data1
);

  localparam int unsigned SMALL_POS = 128;
  localparam int unsigned SBI_BLOCKS = 32;
  localparam llr_t LLR_POS_MAX = llr_t'(LLR_MAX);
  localparam llr_t LLR_NEG_MAX = -llr_t'(LLR_MAX);
  localparam int unsigned SUM_W = LLR_W + 1;

  typedef logic signed [SUM_W-1:0] sum_t;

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

endmodule
