// Cover points of the UCI staging memory, which only the base-station build holds
module cmr_rate_staging_cover
  import cmr_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_column,
    input logic   i_col_fire,
    input e_len_t i_col_taken,
    input logic   i_row_last,
    input logic   i_write,
    input e_len_t i_written,
    input e_len_t i_sent
);

  localparam int unsigned REALIGN_MAX = 2 * SB_PER_BEAT - 1;

  // Column pass past its first group, waiting for the soft bits of its next
  cp_uci_column_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_column && !i_col_fire && (i_col_taken != '0));

  cp_uci_row_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_row_last);

  // A row-pass group written while the realigning buffer holds the most that
  // it may hold before a write, 15 soft bits not yet handed on
  cp_uci_realign_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write && (32'(i_written - i_sent) == REALIGN_MAX));

endmodule

bind cmr_rate_staging cmr_rate_staging_cover u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_column   (state_r == ST_COL),
    .i_col_fire (col_fire),
    .i_col_taken(f_r),
    .i_row_last (row_last),
    .i_write    (r2_valid_r),
    .i_written  (wr_e_r),
    .i_sent     (out_e_r)
);
