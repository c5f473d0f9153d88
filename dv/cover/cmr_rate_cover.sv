// Cover points of rate recovery
module cmr_rate_cover
  import cmr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_ready,
    input job_t i_job
);

  localparam int unsigned PROD_W = 16;

  logic start;
  logic [PROD_W-1:0] code_len;
  logic [PROD_W-1:0] e;
  logic [PROD_W-1:0] e_x7;
  logic [PROD_W-1:0] k_x16;
  logic [PROD_W-1:0] k_up_x16;
  logic [PROD_W-1:0] k_down_x16;

  // Puncturing when 16 K is at most 7 E, shortening otherwise
  assign start = i_start && i_ready;
  assign code_len = PROD_W'(1) << i_job.n_log;
  assign e = PROD_W'(i_job.e);
  assign e_x7 = 7 * e;
  assign k_x16 = PROD_W'(i_job.k) << 4;
  assign k_up_x16 = k_x16 + PROD_W'(16);
  assign k_down_x16 = k_x16 - PROD_W'(16);

  cp_rate_repeat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (e > code_len));

  cp_rate_e_eq_n :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (e == code_len));

  cp_rate_puncture_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    start && (e < code_len) && (k_x16 <= e_x7) && (k_up_x16 > e_x7));

  cp_rate_shorten_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    start && (e < code_len) && (k_x16 > e_x7) && (k_down_x16 <= e_x7));

  // PBCH jobs at every v, and at both ends of the N_ID range
  cp_rate_pbch_v0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && i_job.pbch && (i_job.v == 3'd0));

  cp_rate_pbch_v1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && i_job.pbch && (i_job.v == 3'd1));

  cp_rate_pbch_v2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && i_job.pbch && (i_job.v == 3'd2));

  cp_rate_pbch_v3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && i_job.pbch && (i_job.v == 3'd3));

  cp_rate_pbch_v4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && i_job.pbch && (i_job.v == 3'd4));

  cp_rate_pbch_v5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && i_job.pbch && (i_job.v == 3'd5));

  cp_rate_pbch_v6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && i_job.pbch && (i_job.v == 3'd6));

  cp_rate_pbch_v7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && i_job.pbch && (i_job.v == 3'd7));

  cp_rate_pbch_nid_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    start && i_job.pbch && (i_job.cinit == '0));

  cp_rate_pbch_nid_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    start && i_job.pbch && (i_job.cinit == CINIT_W'(NID_MAX)));

endmodule

bind cmr_rate_recovery cmr_rate_cover u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_start(i_start),
    .i_ready(o_ready),
    .i_job  (i_job)
);
