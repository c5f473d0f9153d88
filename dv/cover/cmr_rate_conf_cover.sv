// Cover points of the confidence sums and the screen port of the channel LLR buffers
module cmr_rate_conf_cover
  import cmr_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_sel,
    input logic                                i_init,
    input logic                                i_acc_valid,
    input logic      [LLR_WORD-1:0]            i_acc_en,
    input ch_sb_t    [LLR_WORD-1:0]            i_acc_value,
    input logic      [LLR_WORD-1:0][LLR_W-2:0] i_old_mag,
    input logic      [LLR_WORD-1:0]            i_old_neg,
    input logic                                i_scr_buf,
    input logic                                i_rd_buf,
    input scr_conf_t [         1:0]            i_conf
);

  localparam int unsigned MAG_W = LLR_W - 1;

  // Per lane: the sum saturates, the magnitude falls, the sign flips
  logic [LLR_WORD-1:0] saturates;
  logic [LLR_WORD-1:0] falls;
  logic [LLR_WORD-1:0] flips;

  for (genvar lane = 0; lane < LLR_WORD; lane++) begin : g_lane
    logic value_neg;
    logic [MAG_W-1:0] value_mag;
    logic same_sign;

    assign value_neg = i_acc_value[lane][CH_W-1];
    assign value_mag = MAG_W'(value_neg ? -i_acc_value[lane] : i_acc_value[lane]);
    assign same_sign = (value_neg == i_old_neg[lane]) || (i_old_mag[lane] == '0);
    assign saturates[lane] = i_acc_en[lane] && same_sign &&
        (value_mag > MAG_W'(LLR_MAX) - i_old_mag[lane]);
    assign falls[lane] = i_acc_en[lane] && !same_sign && (value_mag != '0) &&
        (value_mag <= i_old_mag[lane]);
    assign flips[lane] = i_acc_en[lane] && !same_sign && (value_mag > i_old_mag[lane]);
  end

  cp_conf_saturates :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid && (saturates != '0));

  cp_conf_all_lanes_saturate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid && (&saturates));

  cp_conf_falls :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid && (falls != '0));

  cp_conf_sign_flips :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid && (flips != '0));

  // A buffer is refilled while the other keeps its sum
  cp_conf_init_other_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_init && (i_conf[!i_sel] != '0));

  // The screen reads one buffer while the other is filled or the core reads it
  cp_screen_reads_during_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid && (i_scr_buf != i_sel));

  cp_screen_and_core_apart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_scr_buf != i_rd_buf);

endmodule

bind cmr_rate_llr_buf cmr_rate_conf_cover u_conf_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_sel      (i_sel),
    .i_init     (i_init),
    .i_acc_valid(i_acc_valid),
    .i_acc_en   (i_acc_en),
    .i_acc_value(i_acc_value),
    .i_old_mag  (old_mag_r),
    .i_old_neg  (old_neg_r),
    .i_scr_buf  (i_scr_buf),
    .i_rd_buf   (i_rd_buf),
    .i_conf     (o_conf)
);
