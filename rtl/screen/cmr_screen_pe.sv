// Sixteen f and g lanes with the arithmetic of the SCL core's PEs
module cmr_screen_pe
  import cmr_pkg::*;
  import cmr_screen_pkg::*;
(
    input  logic                   i_is_g,
    input  scr_word_t              i_lo,
    input  scr_word_t              i_hi,
    input  logic      [SCR_PE-1:0] i_beta,
    output scr_word_t              o_out
);

  localparam logic signed [LLR_W:0] SAT_HI = (LLR_W + 1)'(LLR_MAX);
  localparam logic signed [LLR_W:0] SAT_LO = -(LLR_W + 1)'(LLR_MAX);

  for (genvar lane = 0; lane < SCR_PE; lane++) begin : g_lane
    llr_t a;
    llr_t b;
    logic [LLR_W-1:0] mag_a;
    logic [LLR_W-1:0] mag_b;
    logic [LLR_W-1:0] mag_min;
    llr_t f_out;
    logic signed [LLR_W:0] g_sum;
    llr_t g_out;

    assign a = i_lo[lane];
    assign b = i_hi[lane];

    // Min-sum f
    assign mag_a = a[LLR_W-1] ? -a : a;
    assign mag_b = b[LLR_W-1] ? -b : b;
    assign mag_min = (mag_a < mag_b) ? mag_a : mag_b;
    assign f_out = (a[LLR_W-1] ^ b[LLR_W-1]) ? -mag_min : mag_min;

    // g with symmetric saturation
    assign g_sum = i_beta[lane] ? ((LLR_W + 1)'(b) - (LLR_W + 1)'(a))
                                : ((LLR_W + 1)'(b) + (LLR_W + 1)'(a));
    always_comb begin
      if (g_sum > SAT_HI) g_out = llr_t'(LLR_MAX);
      else if (g_sum < SAT_LO) g_out = -llr_t'(LLR_MAX);
      else g_out = llr_t'(g_sum);
    end

    assign o_out[lane] = i_is_g ? g_out : f_out;
  end

endmodule
