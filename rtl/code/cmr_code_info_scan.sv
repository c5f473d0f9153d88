// Pre-frozen set and information set of one job
//
// We derive the rate-matching mode and thresholds from K, E and N, then stream
// the reliability sequence from its most reliable end, eight entries per
// cycle. Each entry is tested against N and the pre-frozen rules, and the first
// K eligible entries clear their bit in the frozen mask of the job's buffer,
// except the known PBCH positions, which stay frozen.
module cmr_code_info_scan
  import cmr_pkg::*;
  import cmr_const_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    input  logic                        i_cancel,
    input  logic                        i_buf_sel,
    input  k_len_t                      i_k,
    input  e_len_t                      i_e,
    input  n_log_t                      i_n_log,
    input  logic   [NMAX-1:0]           i_keep_frozen,
    output logic                        o_done,
    output logic   [     1:0][NMAX-1:0] o_frozen
);

  localparam int unsigned LANES = 8;
  localparam int unsigned GROUPS = NMAX / LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned POS_W = NLOG_MAX;
  localparam int unsigned LEN_W = NLOG_MAX + 1;
  localparam int unsigned CNT_W = NLOG_MAX + 1;
  localparam int unsigned BLOCK_W = 5;
  localparam int unsigned SHIFT_W = 3;

  typedef enum logic [1:0] {
    MODE_REP   = 2'd0,
    MODE_PUNCT = 2'd1,
    MODE_SHORT = 2'd2
  } mode_e;

  // Setup
  logic                 setup_valid_r;
  mode_e                mode_r;
  logic   [  LEN_W-1:0] code_len_r;
  logic   [  LEN_W-1:0] punct_len_r;
  logic   [  LEN_W-1:0] low_bound_r;
  logic   [SHIFT_W-1:0] shift_r;
  logic   [    E_W-1:0] e_r;
  k_len_t               k_r;

  logic   [  LEN_W-1:0] code_len;
  logic   [    E_W+4:0] k_x16;
  logic   [    E_W+4:0] e_x7;
  logic   [    E_W+1:0] e_x4;
  logic   [    E_W+1:0] len_x3;
  logic   [  LEN_W-1:0] len_quarter_x3;
  logic   [  LEN_W-1:0] len_sixteenth_x9;
  mode_e                mode;

  always_comb begin
    code_len = LEN_W'(1) << i_n_log;
    len_quarter_x3 = ((code_len >> 2) << 1) + (code_len >> 2);
    len_sixteenth_x9 = ((code_len >> 4) << 3) + (code_len >> 4);
    k_x16 = (E_W + 5)'(i_k) << 4;
    e_x7 = ((E_W + 5)'(i_e) << 3) - (E_W + 5)'(i_e);
    e_x4 = (E_W + 2)'(i_e) << 2;
    len_x3 = ((E_W + 2)'(code_len) << 1) + (E_W + 2)'(code_len);
    if ({1'b0, i_e} >= (E_W + 1)'(code_len)) mode = MODE_REP;
    else if (k_x16 <= e_x7) mode = MODE_PUNCT;
    else mode = MODE_SHORT;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_valid_r <= 1'b0;
    end else begin
      setup_valid_r <= i_start && !i_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mode_r <= mode;
      code_len_r <= code_len;
      punct_len_r <= code_len - LEN_W'(i_e);
      // Puncturing freezes u < 3N/4 - floor(E/2) or u < 9N/16 - floor(E/4)
      if (e_x4 >= len_x3) low_bound_r <= len_quarter_x3 - LEN_W'(i_e >> 1);
      else low_bound_r <= len_sixteenth_x9 - LEN_W'(i_e >> 2);
      shift_r <= SHIFT_W'(i_n_log - n_log_t'(NLOG_MIN));
      e_r <= i_e;
      k_r <= i_k;
    end
  end

  // Group counter
  logic               group_run_r;
  logic [GROUP_W-1:0] group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_run_r <= 1'b0;
      group_r <= '0;
    end else if (i_cancel) begin
      group_run_r <= 1'b0;
      group_r <= '0;
    end else if (setup_valid_r) begin
      group_run_r <= 1'b1;
      group_r <= '0;
    end else if (group_run_r) begin
      group_r <= group_r + GROUP_W'(1);
      if (group_r == GROUP_W'(GROUPS - 1)) group_run_r <= 1'b0;
    end
  end

  // Stage 1: reliability entries, most reliable lane first
  logic                        s1_valid_r;
  logic                        s1_last_r;
  logic [LANES-1:0][POS_W-1:0] s1_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_last_r  <= 1'b0;
    end else begin
      s1_valid_r <= group_run_r && !i_cancel;
      s1_last_r  <= group_r == GROUP_W'(GROUPS - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s1_pos_r[lane] <= CMR_Q_REL[NMAX-1-LANES*int'(group_r)-lane];
    end
  end

  // Stage 2: transmit position t(u) through the sub-block interleaver
  logic                          s2_valid_r;
  logic                          s2_last_r;
  logic [LANES-1:0][  POS_W-1:0] s2_pos_r;
  logic [LANES-1:0][  LEN_W-1:0] s2_tx_r;
  logic [LANES-1:0]              s2_inside_r;
  logic [LANES-1:0]              s2_low_r;

  logic [LANES-1:0][BLOCK_W-1:0] block;
  logic [LANES-1:0][  LEN_W-1:0] tx;
  logic [LEN_W-1:0]              low_mask;

  always_comb begin
    low_mask = (LEN_W'(1) << shift_r) - LEN_W'(1);
    for (int lane = 0; lane < LANES; lane++) begin
      block[lane] = BLOCK_W'(s1_pos_r[lane] >> shift_r);
      tx[lane] = (LEN_W'(CMR_SBI_INV[block[lane]]) << shift_r) | (LEN_W'(s1_pos_r[lane]) & low_mask);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_last_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && !i_cancel;
      s2_last_r  <= s1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s2_pos_r[lane] <= s1_pos_r[lane];
      s2_tx_r[lane] <= tx[lane];
      s2_inside_r[lane] <= LEN_W'(s1_pos_r[lane]) < code_len_r;
      s2_low_r[lane] <= LEN_W'(s1_pos_r[lane]) < low_bound_r;
    end
  end

  // Stage 3: eligibility and its prefix counts
  localparam int unsigned PREFIX_W = $clog2(LANES) + 1;

  logic                              s3_valid_r;
  logic                              s3_last_r;
  logic [   LANES-1:0][   POS_W-1:0] s3_pos_r;
  logic [   LANES-1:0]               s3_elig_r;
  logic [   LANES-1:0][PREFIX_W-1:0] s3_prefix_r;
  logic [PREFIX_W-1:0]               s3_count_r;

  logic [   LANES-1:0]               pre_frozen;
  logic [   LANES-1:0]               elig;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unique case (mode_r)
        MODE_PUNCT: pre_frozen[lane] = (s2_tx_r[lane] < punct_len_r) || s2_low_r[lane];
        MODE_SHORT: pre_frozen[lane] = E_W'(s2_tx_r[lane]) >= e_r;
        default: pre_frozen[lane] = 1'b0;
      endcase
    end
    elig = s2_inside_r & ~pre_frozen;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_last_r  <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r && !i_cancel;
      s3_last_r  <= s2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_pos_r   <= s2_pos_r;
    s3_elig_r  <= elig;
    s3_count_r <= PREFIX_W'($countones(elig));
    for (int lane = 0; lane < LANES; lane++) begin
      s3_prefix_r[lane] <= PREFIX_W'($countones(elig & ((LANES'(1) << lane) - LANES'(1))));
    end
  end

  // Stage 4: take the first K eligible entries
  logic [CNT_W-1:0] remain_r;
  logic [LANES-1:0] take;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      take[lane] = s3_elig_r[lane] && (CNT_W'(s3_prefix_r[lane]) < remain_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remain_r <= '0;
    end else if (setup_valid_r) begin
      remain_r <= CNT_W'(k_r);
    end else if (s3_valid_r) begin
      if (remain_r > CNT_W'(s3_count_r)) remain_r <= remain_r - CNT_W'(s3_count_r);
      else remain_r <= '0;
    end
  end

  // Frozen mask of the job's buffer
  logic [NMAX-1:0] clear_mask;

  always_comb begin
    clear_mask = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (s3_valid_r && take[lane]) clear_mask[s3_pos_r[lane]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      o_frozen[i_buf_sel] <= '1;
    end else begin
      o_frozen[i_buf_sel] <= o_frozen[i_buf_sel] & ~(clear_mask & ~i_keep_frozen);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
    end else begin
      o_done <= s3_valid_r && s3_last_r && !i_cancel;
    end
  end

`ifndef SYNTHESIS
  property p_no_overlap;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !group_run_r && !s1_valid_r && !s2_valid_r && !s3_valid_r;
  endproperty
  a_no_overlap :
  assert property (p_no_overlap);

  property p_information_count;
    @(posedge i_clk) disable iff (!i_rst_n) (s3_valid_r && s3_last_r) |-> remain_r <= CNT_W'(s3_count_r);
  endproperty
  a_information_count :
  assert property (p_information_count);

  property p_code_length;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_n_log >= n_log_t'(NLOG_MIN)) && (i_n_log <= n_log_t'(NLOG_MAX));
  endproperty
  a_code_length :
  assert property (p_code_length);
`endif

endmodule
