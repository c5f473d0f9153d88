// Known bits of a PBCH job
//
// We take the cell configuration of the job's context, work out which known
// bits apply, and map them through the payload interleaving to CRC-input
// positions. Their transmitted values (asserted value XOR first-scrambling
// chip) then give the initial syndrome and the codeword flip pattern s, which is
// built eight G_N rows per cycle. A PDCCH job gets an empty mask and a zero flip.
module cmr_code_pbch
  import cmr_pkg::*;
  import cmr_pbch_pkg::*;
  import cmr_pbch_chip_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_start,
    input  logic                             i_cancel,
    input  logic                             i_buf_sel,
    input  logic                             i_pbch,
    input  pbch_cfg_t                        i_cfg,
    output logic                             o_done,
    output logic      [PBCH_A-1:0]           o_known_pos,
    output logic      [  NMAX-1:0]           o_known_u,
    output logic                             o_init_load,
    output logic      [ CRC_W-1:0]           o_init,
    output logic      [       1:0][NMAX-1:0] o_flip,
    output pbch_buf_t [       1:0]           o_pbch
);

  localparam int unsigned ROWS = 8;
  localparam int unsigned GROUPS = PBCH_A / ROWS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // Stage 0: job and cell configuration
  logic      stage0_r;
  logic      buf_sel_r;
  logic      pbch_r;
  pbch_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage0_r <= 1'b0;
    end else begin
      stage0_r <= i_start && !i_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      buf_sel_r <= i_buf_sel;
      pbch_r <= i_pbch;
      cfg_r <= i_cfg;
    end
  end

  // Stage 1: applied mask, CRC-input positions and chips
  logic                  stage1_r;
  logic                  scr_sel_r;
  logic [           1:0] v_prime_r;
  logic [    PBCH_A-1:0] value_r;

  logic                  scr_sel;
  logic                  v_known;
  logic [    PBCH_A-1:0] fixed_bits;
  logic [    PBCH_A-1:0] applied;
  logic [    PBCH_A-1:0] known_pos;
  logic [    PBCH_A-1:0] value_at_pos;
  logic [PBCH_CHIPS-1:0] chips;

  always_comb begin
    scr_sel = cfg_r.lmax == LMAX_64;
    v_known = cfg_r.known_mask[PBCH_SFN_THIRD_LSB] && cfg_r.known_mask[PBCH_SFN_SECOND_LSB];
    for (int i = 0; i < PBCH_A; i++) begin
      fixed_bits[i] = !PBCH_SCR_MASK[scr_sel][PBCH_G_PERM[i]];
    end
    if (!pbch_r) applied = '0;
    else if (v_known) applied = cfg_r.known_mask;
    else applied = cfg_r.known_mask & fixed_bits;

    for (int i = 0; i < PBCH_A; i++) begin
      known_pos[PBCH_G_PERM[i]] = applied[i];
      value_at_pos[PBCH_G_PERM[i]] = cfg_r.known_val[i];
    end

    for (int n = 0; n < PBCH_CHIPS; n++) begin
      chips[n] = PBCH_CHIP_X1[n] ^ (^(PBCH_CHIP_NID[n] & cfg_r.n_id));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_r <= 1'b0;
    end else begin
      stage1_r <= stage0_r && !i_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage0_r) begin
      scr_sel_r <= scr_sel;
      v_prime_r <= {cfg_r.known_val[PBCH_SFN_THIRD_LSB], cfg_r.known_val[PBCH_SFN_SECOND_LSB]};
      value_r   <= value_at_pos;
    end
  end

  // Stage 2: transmitted values
  logic                  stage2_r;
  logic [    PBCH_A-1:0] known_bits;
  logic [PBCH_CHIPS-1:0] job_chips;

  assign job_chips   = o_pbch[buf_sel_r].chips;
  assign o_known_pos = o_pbch[buf_sel_r].known_pos;

  always_comb begin
    for (int m = 0; m < PBCH_A; m++) begin
      known_bits[m] = o_known_pos[m] &&
          (value_r[m] ^ scrambling_chip(job_chips, scr_sel_r, v_prime_r, PBCH_POS_W'(m)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_r <= 1'b0;
    end else begin
      stage2_r <= stage1_r && !i_cancel;
    end
  end

  // Buffer fields
  always_ff @(posedge i_clk) begin
    if (stage0_r) begin
      o_pbch[buf_sel_r].lmax <= cfg_r.lmax;
      o_pbch[buf_sel_r].mask <= applied;
      o_pbch[buf_sel_r].known_pos <= known_pos;
      o_pbch[buf_sel_r].chips <= chips;
    end
    if (stage1_r) o_pbch[buf_sel_r].known_bits <= known_bits;
  end

  // Frozen u positions of the known bits
  always_comb begin
    o_known_u = '0;
    for (int m = 0; m < PBCH_A; m++) begin
      o_known_u[PBCH_U_POS[m]] = o_known_pos[m];
    end
  end

  // Initial syndrome from the known ones
  logic [PBCH_A-1:0] ones;

  assign ones = o_pbch[buf_sel_r].known_bits;

  always_comb begin
    o_init = '0;
    for (int m = 0; m < PBCH_A; m++) begin
      if (ones[m]) o_init = o_init ^ PBCH_CRC_COL[m];
    end
  end

  assign o_init_load = stage2_r && pbch_r;

  // Flip pattern, eight rows per cycle
  logic               flip_run_r;
  logic [GROUP_W-1:0] group_r;
  logic [   NMAX-1:0] flip_part;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flip_run_r <= 1'b0;
      group_r <= '0;
    end else if (i_cancel) begin
      flip_run_r <= 1'b0;
      group_r <= '0;
    end else if (stage2_r) begin
      flip_run_r <= 1'b1;
      group_r <= '0;
    end else if (flip_run_r) begin
      group_r <= group_r + GROUP_W'(1);
      if (group_r == GROUP_W'(GROUPS - 1)) flip_run_r <= 1'b0;
    end
  end

  always_comb begin
    flip_part = '0;
    for (int row = 0; row < ROWS; row++) begin
      if (ones[ROWS*int'(group_r)+row]) begin
        flip_part = flip_part ^ PBCH_GN_ROW[ROWS*int'(group_r)+row];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage0_r) o_flip[buf_sel_r] <= '0;
    else if (flip_run_r) o_flip[buf_sel_r] <= o_flip[buf_sel_r] ^ flip_part;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
    end else begin
      o_done <= flip_run_r && group_r == GROUP_W'(GROUPS - 1) && !i_cancel;
    end
  end

`ifndef SYNTHESIS
  property p_no_overlap;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !stage0_r && !stage1_r && !stage2_r && !flip_run_r;
  endproperty
  a_no_overlap :
  assert property (p_no_overlap);

  property p_known_inside;
    @(posedge i_clk) disable iff (!i_rst_n) stage2_r |-> (ones & ~o_known_pos) == '0;
  endproperty
  a_known_inside :
  assert property (p_known_inside);

  property p_pdcch_empty;
    @(posedge i_clk) disable iff (!i_rst_n) (stage2_r && !pbch_r) |-> o_known_pos == '0;
  endproperty
  a_pdcch_empty :
  assert property (p_pdcch_empty);

  property p_pdcch_no_flip;
    @(posedge i_clk) disable iff (!i_rst_n) (o_done && !pbch_r) |-> o_flip[buf_sel_r] == '0;
  endproperty
  a_pdcch_no_flip :
  assert property (p_pdcch_no_flip);

  property p_chip_range;
    @(posedge i_clk) disable iff (!i_rst_n) stage1_r |-> int'(v_prime_r) * int'(PBCH_M[scr_sel_r]) + int'(PBCH_SCR_J[scr_sel_r][PBCH_A-1]) < PBCH_CHIPS;
  endproperty
  a_chip_range :
  assert property (p_chip_range);
`endif

endmodule
