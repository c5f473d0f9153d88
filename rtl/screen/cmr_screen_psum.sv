// Partial sums of the single path: at every stage the beta of the last left
// child that finished. A finished leaf is folded upwards through the stages
// where it is a right child, up to the first stage where it is a left child,
// and the g beat issued in the same cycle reads the folded value directly.
module cmr_screen_psum
  import cmr_pkg::*;
  import cmr_screen_pkg::*;
(
    input logic i_clk,

    // Leaf beta, folded in this cycle
    input logic                    i_combine,
    input logic [SCR_LEAF_MAX-1:0] i_leaf_beta,
    input logic [ SCR_STAGE_W-1:0] i_leaf_stage,
    // The top start bit is never a right turn below the root
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    NLOG_MAX-1:0] i_leaf_start,
    /* verilator lint_on UNUSEDSIGNAL */

    // Beta of a g beat whose child is at i_rd_stage
    input  logic [SCR_STAGE_W-1:0] i_rd_stage,
    input  logic [ SCR_BEAT_W-1:0] i_rd_beat,
    output logic [     SCR_PE-1:0] o_beta
);

  // Stage t holds 2^t bits from bit 2^t - 1
  logic [SCR_PS_BITS-1:0] psum_r;
  logic [SCR_PS_BITS-1:0] psum_view;
  logic [NLOG_MAX-1:0] fold_on;

  // Fold chain
  for (genvar t = 0; t < NLOG_MAX; t++) begin : g_stage
    localparam int unsigned WIDTH = 1 << t;
    localparam int unsigned BASE = WIDTH - 1;
    logic [WIDTH-1:0] leaf_part;
    logic [WIDTH-1:0] folded;
    logic             right_run;

    if (WIDTH <= SCR_LEAF_MAX) begin : g_leaf
      assign leaf_part = i_leaf_beta[WIDTH-1:0];
    end else begin : g_zero
      assign leaf_part = '0;
    end

    if (t == 0) begin : g_bottom
      assign folded = leaf_part;
      assign right_run = (i_leaf_stage == 0);
    end else begin : g_upper
      localparam int unsigned BELOW = (1 << (t - 1)) - 1;
      assign folded = (i_leaf_stage == SCR_STAGE_W'(t)) ? leaf_part :
          {g_stage[t-1].folded, psum_r[BELOW+:WIDTH/2] ^ g_stage[t-1].folded};
      // Every stage from the leaf up to t - 1 was a right child
      assign right_run = (i_leaf_stage == SCR_STAGE_W'(t)) ||
          (g_stage[t-1].right_run && i_leaf_start[t-1] && (i_leaf_stage < SCR_STAGE_W'(t)));
    end

    assign fold_on[t] = i_combine && right_run;
    assign psum_view[BASE+:WIDTH] = fold_on[t] ? folded : psum_r[BASE+:WIDTH];
  end

  always_ff @(posedge i_clk) begin
    psum_r <= psum_view;
  end

  // Read
  always_comb begin
    o_beta = '0;
    unique case (i_rd_stage)
      4'd8: o_beta = psum_view[255+SCR_PE*int'(i_rd_beat[3:0])+:SCR_PE];
      4'd7: o_beta = psum_view[127+SCR_PE*int'(i_rd_beat[2:0])+:SCR_PE];
      4'd6: o_beta = psum_view[63+SCR_PE*int'(i_rd_beat[1:0])+:SCR_PE];
      4'd5: o_beta = psum_view[31+SCR_PE*int'(i_rd_beat[0])+:SCR_PE];
      4'd4: o_beta = psum_view[15+:SCR_PE];
      4'd3: o_beta[7:0] = psum_view[7+:8];
      4'd2: o_beta[3:0] = psum_view[3+:4];
      4'd1: o_beta[1:0] = psum_view[1+:2];
      4'd0: o_beta[0] = psum_view[0];
      default: ;
    endcase
  end

endmodule
