// Single-path LLR memory of the screen in flops, one array per stage from 1
// to 8. Stages 4 and up are rows of 16 LLRs and a beat reads one row of each
// half of the parent. The smaller stages are read whole, split into halves.
// Stage 0 is never a parent, so it is not kept.
module cmr_screen_llr_mem
  import cmr_pkg::*;
  import cmr_screen_pkg::*;
(
    input logic i_clk,

    // Results of a beat at its child stage
    input logic                        i_wr_en,
    input logic      [SCR_STAGE_W-1:0] i_wr_stage,
    input logic      [ SCR_BEAT_W-1:0] i_wr_beat,
    input scr_word_t                   i_wr_data,

    // Operands of a beat whose child is at i_rd_stage
    input  logic      [SCR_STAGE_W-1:0] i_rd_stage,
    // A child at stage 8 reads the channel buffer, so the top beat bit is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [ SCR_BEAT_W-1:0] i_rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output scr_word_t                   o_lo,
    output scr_word_t                   o_hi
);

  // Row stages 4 to 8 start at rows 0, 1, 3, 7 and 15
  scr_word_t row_r[SCR_ROWS];
  llr_t stage3_r[8];
  llr_t stage2_r[4];
  llr_t stage1_r[2];

  // Write
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      unique case (i_wr_stage)
        4'd8: row_r[15+int'(i_wr_beat[3:0])] <= i_wr_data;
        4'd7: row_r[7+int'(i_wr_beat[2:0])] <= i_wr_data;
        4'd6: row_r[3+int'(i_wr_beat[1:0])] <= i_wr_data;
        4'd5: row_r[1+int'(i_wr_beat[0])] <= i_wr_data;
        4'd4: row_r[0] <= i_wr_data;
        4'd3: for (int i = 0; i < 8; i++) stage3_r[i] <= i_wr_data[i];
        4'd2: for (int i = 0; i < 4; i++) stage2_r[i] <= i_wr_data[i];
        4'd1: for (int i = 0; i < 2; i++) stage1_r[i] <= i_wr_data[i];
        default: ;
      endcase
    end
  end

  // Read from the parent stage, one above the child
  always_comb begin
    o_lo = '0;
    o_hi = '0;
    unique case (i_rd_stage)
      4'd7: begin
        o_lo = row_r[15+int'(i_rd_beat[2:0])];
        o_hi = row_r[23+int'(i_rd_beat[2:0])];
      end
      4'd6: begin
        o_lo = row_r[7+int'(i_rd_beat[1:0])];
        o_hi = row_r[11+int'(i_rd_beat[1:0])];
      end
      4'd5: begin
        o_lo = row_r[3+int'(i_rd_beat[0])];
        o_hi = row_r[5+int'(i_rd_beat[0])];
      end
      4'd4: begin
        o_lo = row_r[1];
        o_hi = row_r[2];
      end
      4'd3: begin
        for (int i = 0; i < 8; i++) begin
          o_lo[i] = row_r[0][i];
          o_hi[i] = row_r[0][i+8];
        end
      end
      4'd2: begin
        for (int i = 0; i < 4; i++) begin
          o_lo[i] = stage3_r[i];
          o_hi[i] = stage3_r[i+4];
        end
      end
      4'd1: begin
        for (int i = 0; i < 2; i++) begin
          o_lo[i] = stage2_r[i];
          o_hi[i] = stage2_r[i+2];
        end
      end
      4'd0: begin
        o_lo[0] = stage1_r[0];
        o_hi[0] = stage1_r[1];
      end
      default: ;
    endcase
  end

endmodule
