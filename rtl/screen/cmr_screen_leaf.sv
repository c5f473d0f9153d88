// Leaf decisions and the screen metric. Every beat of a node's own LLRs enters
// here from the PEs. Rate-0 and rate-1 nodes know their beta at once, from the
// signs. Repetition and parity nodes decide after a three-stage reduction over
// their beats: the sign of the sum of all LLRs picks the repetition word, and
// the smallest magnitude (lowest position on a tie) takes the parity flip. The
// penalties follow two stages later into the saturating metric P.
module cmr_screen_leaf
  import cmr_pkg::*;
  import cmr_screen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Beat at the PE output
    // The operand fields of the beat are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input scr_beat_t i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input scr_word_t i_alpha,

    // Leaf beta for the partial sums
    output logic                    o_beta_next,
    output logic                    o_combine,
    output logic [SCR_LEAF_MAX-1:0] o_leaf_beta,
    output logic [ SCR_STAGE_W-1:0] o_leaf_stage,
    output logic [    NLOG_MAX-1:0] o_leaf_start,

    // Metric
    output scr_metric_t o_p,
    output logic        o_done
);

  typedef struct packed {
    logic                   valid;
    node_type_e             kind;
    logic [SCR_STAGE_W-1:0] stage;
    logic [SCR_BEAT_W-1:0]  beat;
    logic                   step_last;
    logic                   job_last;
  } tag_t;

  typedef struct packed {
    logic [SCR_KEY_W-1:0]  key;
    logic [SCR_LANE_W-1:0] lane;
  } pick_t;

  typedef struct packed {
    logic [SCR_KEY_W-1:0]      key;
    logic [SCR_LEAF_POS_W-1:0] pos;
  } node_pick_t;

  typedef logic signed [LLR_W:0] sum1_t;
  typedef logic signed [LLR_W+1:0] sum_mid_t;
  typedef logic signed [LLR_W+2:0] sum2_t;

  function automatic pick_t pick_min(pick_t low, pick_t high);
    return (high.key < low.key) ? high : low;
  endfunction

  logic                         leaf_in;
  logic                         fast_last;
  logic                         slow_last;
  tag_t                         tag1_r;
  tag_t                         tag2_r;
  tag_t                         tag3_r;
  scr_word_t                    alpha1_r;

  // Leaf beta and its node
  logic      [SCR_LEAF_MAX-1:0] leaf_beta_r;
  logic      [ SCR_STAGE_W-1:0] leaf_stage_r;
  logic      [    NLOG_MAX-1:0] leaf_start_r;
  logic                         combine_r;

  assign leaf_in = i_beat.valid && i_beat.leaf;
  assign fast_last = leaf_in && i_beat.step_last &&
      ((i_beat.kind == NODE_R0) || (i_beat.kind == NODE_R1));
  assign slow_last = tag3_r.valid && tag3_r.step_last &&
      ((tag3_r.kind == NODE_REP) || (tag3_r.kind == NODE_SPC));

  // Capture at the PE output; lanes past the node read as zero
  logic [SCR_PE-1:0] lane_on;
  scr_word_t alpha_in;
  logic [SCR_PE-1:0] sign_in;

  always_comb begin
    for (int lane = 0; lane < SCR_PE; lane++) begin
      lane_on[lane] = (i_beat.stage >= SCR_STAGE_W'(SCR_ROW_STAGE)) || (lane < (1 << i_beat.stage));
      alpha_in[lane] = lane_on[lane] ? i_alpha[lane] : '0;
      sign_in[lane] = alpha_in[lane][LLR_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tag1_r <= '0;
    end else begin
      tag1_r.valid <= leaf_in;
      tag1_r.kind <= i_beat.kind;
      tag1_r.stage <= i_beat.stage;
      tag1_r.beat <= i_beat.beat;
      tag1_r.step_last <= i_beat.step_last;
      tag1_r.job_last <= i_beat.job_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (leaf_in) alpha1_r <= alpha_in;
  end

  // Stage 1: magnitudes and the first level of sums and minimum
  logic [SCR_PE-1:0] on1;
  logic [SCR_PE-1:0][SCR_KEY_W-1:0] key1;
  logic [SCR_PE-1:0][LLR_W-2:0] neg1;
  sum1_t [SCR_PE/2-1:0] sum1;
  logic [SCR_PE/2-1:0][LLR_W-1:0] negsum1;
  pick_t [SCR_PE/2-1:0] pick1;
  logic gamma1;

  always_comb begin
    gamma1 = 1'b0;
    for (int lane = 0; lane < SCR_PE; lane++) begin
      logic [LLR_W-1:0] mag;
      on1[lane] = (tag1_r.stage >= SCR_STAGE_W'(SCR_ROW_STAGE)) || (lane < (1 << tag1_r.stage));
      mag = alpha1_r[lane][LLR_W-1] ? -alpha1_r[lane] : alpha1_r[lane];
      key1[lane] = on1[lane] ? mag : '1;
      neg1[lane] = alpha1_r[lane][LLR_W-1] ? mag[LLR_W-2:0] : '0;
      gamma1 ^= alpha1_r[lane][LLR_W-1];
    end
    for (int pair = 0; pair < SCR_PE / 2; pair++) begin
      sum1[pair] = (LLR_W + 1)'(alpha1_r[2*pair]) + (LLR_W + 1)'(alpha1_r[2*pair+1]);
      negsum1[pair] = LLR_W'(neg1[2*pair]) + LLR_W'(neg1[2*pair+1]);
      pick1[pair] = pick_min(
        '{key: key1[2*pair], lane: SCR_LANE_W'(2 * pair)},
        '{key: key1[2*pair+1], lane: SCR_LANE_W'(2 * pair + 1)}
      );
    end
  end

  sum1_t [SCR_PE/2-1:0] sum2_r;
  logic [SCR_PE/2-1:0][LLR_W-1:0] negsum2_r;
  pick_t [SCR_PE/2-1:0] pick2_r;
  logic gamma2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) tag2_r <= '0;
    else tag2_r <= tag1_r;
  end

  always_ff @(posedge i_clk) begin
    if (tag1_r.valid) begin
      sum2_r <= sum1;
      negsum2_r <= negsum1;
      pick2_r <= pick1;
      gamma2_r <= gamma1;
    end
  end

  // Stage 2: two more levels, eight to two
  sum2_t [1:0] sum2;
  logic [1:0][LLR_W+1:0] negsum2;
  pick_t [1:0] pick2;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      sum_mid_t [1:0] sum_mid;
      logic [1:0][LLR_W:0] neg_mid;
      pick_t [1:0] pick_mid;
      for (int quarter = 0; quarter < 2; quarter++) begin
        int unsigned first;
        first = 4 * half + 2 * quarter;
        sum_mid[quarter] = (LLR_W + 2)'(sum2_r[first]) + (LLR_W + 2)'(sum2_r[first+1]);
        neg_mid[quarter] = (LLR_W + 1)'(negsum2_r[first]) + (LLR_W + 1)'(negsum2_r[first+1]);
        pick_mid[quarter] = pick_min(pick2_r[first], pick2_r[first+1]);
      end
      sum2[half] = (LLR_W + 3)'(sum_mid[0]) + (LLR_W + 3)'(sum_mid[1]);
      negsum2[half] = (LLR_W + 2)'(neg_mid[0]) + (LLR_W + 2)'(neg_mid[1]);
      pick2[half] = pick_min(pick_mid[0], pick_mid[1]);
    end
  end

  sum2_t [1:0] sum3_r;
  logic [1:0][LLR_W+1:0] negsum3_r;
  pick_t [1:0] pick3_r;
  logic gamma3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) tag3_r <= '0;
    else tag3_r <= tag2_r;
  end

  always_ff @(posedge i_clk) begin
    if (tag2_r.valid) begin
      sum3_r <= sum2;
      negsum3_r <= negsum2;
      pick3_r <= pick2;
      gamma3_r <= gamma2_r;
    end
  end

  // Stage 3: the beat's totals and the node's, and the decision at its last beat
  logic signed [SCR_BEAT_SUM_W-1:0] sum_beat;
  logic [SCR_BEAT_NEG_W-1:0] neg_beat;
  pick_t pick_beat;
  node_pick_t pick_beat_pos;
  logic signed [SCR_NODE_SUM_W-1:0] sum_node;
  logic [SCR_NODE_NEG_W-1:0] neg_node;
  node_pick_t pick_node;
  logic gamma_node;
  logic first_beat;

  logic signed [SCR_NODE_SUM_W-1:0] sum_acc_r;
  logic [SCR_NODE_NEG_W-1:0] neg_acc_r;
  node_pick_t pick_acc_r;
  logic gamma_acc_r;

  always_comb begin
    sum_beat = SCR_BEAT_SUM_W'(sum3_r[0]) + SCR_BEAT_SUM_W'(sum3_r[1]);
    neg_beat = SCR_BEAT_NEG_W'(negsum3_r[0]) + SCR_BEAT_NEG_W'(negsum3_r[1]);
    pick_beat = pick_min(pick3_r[0], pick3_r[1]);
    pick_beat_pos.key = pick_beat.key;
    pick_beat_pos.pos = {tag3_r.beat[0], pick_beat.lane};
    first_beat = (tag3_r.beat == '0);

    // A later beat wins the minimum only when strictly smaller
    if (first_beat) begin
      sum_node   = SCR_NODE_SUM_W'(sum_beat);
      neg_node   = SCR_NODE_NEG_W'(neg_beat);
      pick_node  = pick_beat_pos;
      gamma_node = gamma3_r;
    end else begin
      sum_node   = sum_acc_r + SCR_NODE_SUM_W'(sum_beat);
      neg_node   = neg_acc_r + SCR_NODE_NEG_W'(neg_beat);
      pick_node  = (pick_beat_pos.key < pick_acc_r.key) ? pick_beat_pos : pick_acc_r;
      gamma_node = gamma_acc_r ^ gamma3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag3_r.valid) begin
      sum_acc_r   <= sum_node;
      neg_acc_r   <= neg_node;
      pick_acc_r  <= pick_node;
      gamma_acc_r <= gamma_node;
    end
  end

  // Leaf beta: signs at the PE output, then the REP or SPC decision
  always_ff @(posedge i_clk) begin
    if (leaf_in) begin
      leaf_stage_r <= i_beat.stage;
      leaf_start_r <= i_beat.start;
    end
    if (slow_last) begin
      if (tag3_r.kind == NODE_REP) leaf_beta_r <= {SCR_LEAF_MAX{sum_node[SCR_NODE_SUM_W-1]}};
      else leaf_beta_r[pick_node.pos] <= leaf_beta_r[pick_node.pos] ^ gamma_node;
    end else if (leaf_in && (i_beat.beat < SCR_BEAT_W'(SCR_LEAF_MAX / SCR_PE))) begin
      leaf_beta_r[SCR_PE*i_beat.beat[0]+:SCR_PE] <= (i_beat.kind == NODE_R0) ? '0 : sign_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) combine_r <= 1'b0;
    else combine_r <= fast_last || slow_last;
  end

  assign o_beta_next = fast_last || slow_last;
  assign o_combine = combine_r;
  assign o_leaf_beta = leaf_beta_r;
  assign o_leaf_stage = leaf_stage_r;
  assign o_leaf_start = leaf_start_r;

  // Stage 4: the penalty of a rate-0 beat or of a finished REP or SPC node
  // Stage and beat are not needed past the reduction
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t tag4_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SCR_NODE_SUM_W-1:0] sum4_r;
  logic [SCR_NODE_NEG_W-1:0] neg4_r;
  logic [LLR_W-2:0] min4_r;
  logic gamma4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) tag4_r <= '0;
    else tag4_r <= tag3_r;
  end

  always_ff @(posedge i_clk) begin
    if (tag3_r.valid) begin
      sum4_r   <= sum_node;
      neg4_r   <= (tag3_r.kind == NODE_R0) ? SCR_NODE_NEG_W'(neg_beat) : neg_node;
      min4_r   <= pick_node.key[LLR_W-2:0];
      gamma4_r <= gamma_node;
    end
  end

  logic [SCR_NODE_NEG_W-1:0] penalty;

  always_comb begin
    penalty = '0;
    if (tag4_r.valid) begin
      unique case (tag4_r.kind)
        NODE_R0: penalty = neg4_r;
        NODE_REP: begin
          // The ones cost the zeros' penalty plus the sum of all LLRs
          if (tag4_r.step_last) begin
            penalty = sum4_r[SCR_NODE_SUM_W-1] ? neg4_r + SCR_NODE_NEG_W'(sum4_r) : neg4_r;
          end
        end
        NODE_SPC: begin
          if (tag4_r.step_last && gamma4_r) penalty = SCR_NODE_NEG_W'(min4_r);
        end
        default: ;
      endcase
    end
  end

  // Stage 5: P, saturating after every addition
  logic [SCR_NODE_NEG_W-1:0] penalty5_r;
  logic add5_r;
  logic done5_r;
  logic [SCR_P_W:0] p_sum;
  scr_metric_t p_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      add5_r <= 1'b0;
      done5_r <= 1'b0;
      penalty5_r <= '0;
    end else begin
      add5_r <= tag4_r.valid;
      done5_r <= tag4_r.valid && tag4_r.step_last && tag4_r.job_last;
      penalty5_r <= penalty;
    end
  end

  assign p_sum = (SCR_P_W + 1)'(p_r) + (SCR_P_W + 1)'(penalty5_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      p_r <= '0;
      done_r <= 1'b0;
    end else begin
      if (add5_r) p_r <= p_sum[SCR_P_W] ? '1 : p_sum[SCR_P_W-1:0];
      done_r <= done5_r;
    end
  end

  assign o_p = p_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  // A slow leaf has decided before the next leaf's first beat arrives
  a_one_leaf_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag3_r.valid && !tag3_r.step_last && (tag3_r.kind inside {NODE_REP, NODE_SPC}) |->
      !(leaf_in && (i_beat.beat == '0)))
  else $error("a leaf began while a REP or SPC node was still deciding");

  // REP and SPC nodes fit the leaf beta
  a_slow_leaf_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leaf_in && (i_beat.kind inside {NODE_REP, NODE_SPC}) |->
      (i_beat.beat < SCR_BEAT_W'(SCR_LEAF_MAX / SCR_PE)))
  else $error("REP or SPC node larger than the leaf beta");

  // The metric only grows within a job
  a_p_grows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && add5_r && !i_clear |=> (p_r >= $past(
      p_r
  )))
  else $error("screen metric decreased");
`endif

endmodule
