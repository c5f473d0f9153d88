// Prepared jobs in core-start order, for the scheduler checker and its proof
module cmr_sched_prep_track
  import cmr_sched_pkg::*;
#(
    parameter int unsigned TAG_W  = JOB_CNT_W + 1,
    parameter int unsigned FILL_W = 3,
    parameter int unsigned DEPTH  = 3
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_prep_start,
    input  logic [ TAG_W-1:0] i_prep_tag,
    input  logic              i_core_start,
    output logic [FILL_W-1:0] o_fill,
    output logic [ TAG_W-1:0] o_head
);

  logic [FILL_W-1:0] fill_r;
  logic [DEPTH-1:0][TAG_W-1:0] tag_r;

  // Tags shift down at a core start, and a new tag lands behind the last one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else begin
      if (i_core_start) begin
        for (int i = 0; i < DEPTH - 1; i++) begin
          tag_r[i] <= tag_r[i+1];
        end
      end
      if (i_prep_start) begin
        tag_r[fill_r-FILL_W'(i_core_start)] <= i_prep_tag;
      end
      fill_r <= fill_r + FILL_W'(i_prep_start) - FILL_W'(i_core_start);
    end
  end

  assign o_fill = fill_r;
  assign o_head = tag_r[0];

endmodule
