// Gold sequence generator for descrambling, eight chips per step. Loading
// jumps both LFSRs past the first 1,600 chips with the advance tables, so the
// first step already gives c(0) to c(7). A PBCH load jumps a further 864 v
// chips from the PBCH tables, so the first step gives c(864 v) onwards.
module cmr_rate_gold
  import cmr_pkg::*;
  import cmr_const_pkg::*;
  import cmr_pbch_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_load,
    input  logic [    CINIT_W-1:0] i_cinit,
    input  logic                   i_pbch,
    input  logic [            2:0] i_v,
    input  logic                   i_step,
    output logic [SB_PER_BEAT-1:0] o_chips
);

  localparam int unsigned GOLD_W = 31;

  logic [GOLD_W-1:0] x1_r;
  logic [GOLD_W-1:0] x2_r;
  logic [GOLD_W-1:0] x2_seed;
  logic [GOLD_W-1:0] x2_pbch;
  logic [GOLD_W-1:0] x1_step;
  logic [GOLD_W-1:0] x2_step;

  // Seed of x2 after the jump
  always_comb begin
    x2_seed = '0;
    for (int j = 0; j < GOLD_W; j++) begin
      if (i_cinit[j]) x2_seed = x2_seed ^ CMR_GOLD_X2_ADV[j];
    end
  end

  // PBCH seed of x2 from N_ID, the low bits of c_init
  always_comb begin
    x2_pbch = '0;
    for (int b = 0; b < NID_W; b++) begin
      if (i_cinit[b]) x2_pbch = x2_pbch ^ PBCH_X2_ADV[i_v][b];
    end
  end

  // Eight chips ahead, bit i of a state holds x(m + i)
  always_comb begin
    x1_step = x1_r >> SB_PER_BEAT;
    x2_step = x2_r >> SB_PER_BEAT;
    for (int t = 0; t < SB_PER_BEAT; t++) begin
      x1_step[GOLD_W-SB_PER_BEAT+t] = x1_r[t+3] ^ x1_r[t];
      x2_step[GOLD_W-SB_PER_BEAT+t] = x2_r[t+3] ^ x2_r[t+2] ^ x2_r[t+1] ^ x2_r[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x1_r <= '0;
      x2_r <= '0;
    end else if (i_load) begin
      x1_r <= i_pbch ? PBCH_X1_ADV[i_v] : CMR_GOLD_X1_ADV;
      x2_r <= i_pbch ? x2_pbch : x2_seed;
    end else if (i_step) begin
      x1_r <= x1_step;
      x2_r <= x2_step;
    end
  end

  assign o_chips = x1_r[SB_PER_BEAT-1:0] ^ x2_r[SB_PER_BEAT-1:0];

  // Assertions
  a_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_step));
  a_pbch_seed_is_nid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load && i_pbch |-> (i_cinit[CINIT_W-1:NID_W] == '0) && (i_cinit <= CINIT_W'(NID_MAX)));

endmodule
