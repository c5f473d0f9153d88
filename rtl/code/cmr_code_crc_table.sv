// CRC interleaver table and CRC columns of one job
//
// We stream the K_max interleaver pattern two entries per cycle, keep the
// entries that survive the cut for this K and are not known PBCH bits, and
// write each one's c-index and syndrome column at the next decoding index. The
// column is a power of x from the constant table for a payload bit and a unit
// vector for a CRC bit. A PBCH job has no leading ones, so its initial syndrome
// comes later from the known bits.
module cmr_code_crc_table
  import cmr_pkg::*;
  import cmr_const_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_start,
    input  logic                                        i_cancel,
    input  logic                                        i_buf_sel,
    input  pay_len_t                                    i_a,
    input  k_len_t                                      i_k,
    input  logic                                        i_pbch,
    input  logic     [PBCH_A-1:0]                       i_known_pos,
    input  logic                                        i_init_load,
    input  logic     [ CRC_W-1:0]                       i_init,
    output logic                                        o_done,
    output logic     [       1:0][K_MAX-1:0][      7:0] o_pi,
    output logic     [       1:0][K_MAX-1:0][CRC_W-1:0] o_crc_col,
    output logic     [       1:0][CRC_W-1:0]            o_crc_init
);

  localparam int unsigned LANES = 2;
  localparam int unsigned STEPS = K_MAX / LANES;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned IDX_W = 8;
  localparam int unsigned POW_W = $clog2(K_MAX);
  localparam int unsigned ROW_W = $clog2(CRC_W);
  localparam int unsigned PBCH_IDX_W = $clog2(PBCH_A);

  // Step counter
  logic                  run_r;
  logic     [STEP_W-1:0] step_r;
  k_len_t                cut_r;
  pay_len_t              a_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= 1'b0;
      step_r <= '0;
    end else if (i_cancel) begin
      run_r  <= 1'b0;
      step_r <= '0;
    end else if (i_start) begin
      run_r  <= 1'b1;
      step_r <= '0;
    end else if (run_r) begin
      step_r <= step_r + STEP_W'(1);
      if (step_r == STEP_W'(STEPS - 1)) run_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cut_r <= k_len_t'(K_MAX) - i_k;
      a_r   <= i_a;
    end
  end

  // Stage 1: pattern entries
  logic                        s1_valid_r;
  logic                        s1_last_r;
  logic [LANES-1:0][IDX_W-1:0] s1_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_last_r  <= 1'b0;
    end else begin
      s1_valid_r <= run_r && !i_cancel;
      s1_last_r  <= step_r == STEP_W'(STEPS - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (LANES * int'(step_r) + lane < K_MAX) begin
        s1_entry_r[lane] <= CMR_PI_IL_MAX[LANES*int'(step_r)+lane];
      end else begin
        s1_entry_r[lane] <= '0;
      end
    end
  end

  // Stage 2: cut and known bits
  logic                        cut_valid_r;
  logic                        cut_last_r;
  logic [LANES-1:0]            cut_keep_r;
  logic [LANES-1:0][IDX_W-1:0] cut_value_r;

  logic [LANES-1:0][IDX_W-1:0] value;
  logic [LANES-1:0]            known;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      value[lane] = s1_entry_r[lane] - cut_r;
      known[lane] = value[lane] < IDX_W'(PBCH_A) && i_known_pos[value[lane][PBCH_IDX_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_valid_r <= 1'b0;
      cut_last_r  <= 1'b0;
    end else begin
      cut_valid_r <= s1_valid_r && !i_cancel;
      cut_last_r  <= s1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      cut_keep_r[lane]  <= s1_entry_r[lane] >= cut_r && !known[lane];
      cut_value_r[lane] <= value[lane];
    end
  end

  // Stage 3: destination index
  logic                        s2_valid_r;
  logic                        s2_last_r;
  logic [LANES-1:0]            s2_keep_r;
  logic [LANES-1:0][IDX_W-1:0] s2_value_r;
  logic [LANES-1:0][IDX_W-1:0] s2_dest_r;
  logic [IDX_W-1:0]            kept_r;

  logic [LANES-1:0]            keep;

  assign keep = cut_keep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_last_r <= 1'b0;
      kept_r <= '0;
    end else if (i_start) begin
      s2_valid_r <= 1'b0;
      kept_r <= '0;
    end else begin
      s2_valid_r <= cut_valid_r && !i_cancel;
      s2_last_r  <= cut_last_r;
      if (cut_valid_r) kept_r <= kept_r + IDX_W'(keep[0]) + IDX_W'(keep[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    s2_keep_r <= keep;
    s2_dest_r[0] <= kept_r;
    s2_dest_r[1] <= kept_r + IDX_W'(keep[0]);
    s2_value_r <= cut_value_r;
  end

  // Stage 4: payload or CRC bit
  logic                        s3_valid_r;
  logic                        s3_last_r;
  logic [LANES-1:0]            s3_keep_r;
  logic [LANES-1:0][IDX_W-1:0] s3_value_r;
  logic [LANES-1:0][IDX_W-1:0] s3_dest_r;
  logic [LANES-1:0]            s3_payload_r;
  logic [LANES-1:0][POW_W-1:0] s3_power_r;
  logic [LANES-1:0][ROW_W-1:0] s3_row_r;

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
    s3_keep_r  <= s2_keep_r;
    s3_value_r <= s2_value_r;
    s3_dest_r  <= s2_dest_r;
    for (int lane = 0; lane < LANES; lane++) begin
      s3_payload_r[lane] <= s2_value_r[lane] < a_r;
      s3_power_r[lane] <= POW_W'(a_r - s2_value_r[lane] - IDX_W'(1));
      s3_row_r[lane] <= ROW_W'(s2_value_r[lane] - a_r);
    end
  end

  // Stage 5: columns
  logic [LANES-1:0][CRC_W-1:0] column;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (s3_payload_r[lane] && s3_power_r[lane] < POW_W'(K_MAX))
        column[lane] = CMR_CRC_POW[s3_power_r[lane]];
      else if (s3_payload_r[lane]) column[lane] = '0;
      else column[lane] = CRC_W'(1) << s3_row_r[lane];
    end
  end

  logic                        s4_valid_r;
  logic                        s4_last_r;
  logic [LANES-1:0]            s4_keep_r;
  logic [LANES-1:0][IDX_W-1:0] s4_value_r;
  logic [LANES-1:0][IDX_W-1:0] s4_dest_r;
  logic [LANES-1:0][CRC_W-1:0] s4_column_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
      s4_last_r  <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r && !i_cancel;
      s4_last_r  <= s3_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_keep_r   <= s3_keep_r;
    s4_value_r  <= s3_value_r;
    s4_dest_r   <= s3_dest_r;
    s4_column_r <= column;
  end

  // Stage 6: table writes
  always_ff @(posedge i_clk) begin
    for (int index = 0; index < K_MAX; index++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (s4_valid_r && s4_keep_r[lane] && s4_dest_r[lane] == IDX_W'(index)) begin
          o_pi[i_buf_sel][index] <= s4_value_r[lane];
          o_crc_col[i_buf_sel][index] <= s4_column_r[lane];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && !i_pbch && i_a <= pay_len_t'(A_MAX)) o_crc_init[i_buf_sel] <= CMR_CRC_INIT[i_a];
    else if (i_start) o_crc_init[i_buf_sel] <= '0;
    else if (i_init_load) o_crc_init[i_buf_sel] <= i_init;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
    end else begin
      o_done <= s4_valid_r && s4_last_r && !i_cancel;
    end
  end

`ifndef SYNTHESIS
  property p_payload_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_a >= pay_len_t'(A_MIN)) && (i_a <= pay_len_t'(A_MAX)) && (i_k == k_len_t'(i_a + pay_len_t'(CRC_W)));
  endproperty
  a_payload_range :
  assert property (p_payload_range);

  property p_kept_count;
    @(posedge i_clk) disable iff (!i_rst_n) (s2_valid_r && s2_last_r) |-> kept_r == IDX_W'(K_MAX) - cut_r - IDX_W'($countones(
        i_known_pos
    ));
  endproperty
  a_kept_count :
  assert property (p_kept_count);

  property p_pbch_code;
    @(posedge i_clk) disable iff (!i_rst_n) (i_start && i_pbch) |-> i_a == pay_len_t'(PBCH_A);
  endproperty
  a_pbch_code :
  assert property (p_pbch_code);

  property p_index_range;
    @(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> (!s3_keep_r[0] || s3_dest_r[0] < IDX_W'(K_MAX)) && (!s3_keep_r[1] || s3_dest_r[1] < IDX_W'(K_MAX));
  endproperty
  a_index_range :
  assert property (p_index_range);
`endif

endmodule
