// Proof harness of the result FIFO: whole writes, no beat lost, duplicated or reordered
module cmr_fv_fifo #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WRITE_MAX = 5,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned WCOUNT_W = $clog2(WRITE_MAX + 1),
    localparam int unsigned PICK_W = $clog2(WRITE_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                            i_wr_valid,
    input logic [ WCOUNT_W-1:0]            i_wr_count,
    input logic [WRITE_MAX-1:0][WIDTH-1:0] i_wr_data,
    input logic                            i_rd_ready,

    // Beat to follow through the FIFO
    input logic              i_pick,
    input logic [PICK_W-1:0] i_pick_beat
);

  logic [COUNT_W-1:0] free;
  logic rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic rd_fire;

  cmr_fifo #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .WRITE_MAX(WRITE_MAX)
  ) u_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_wr_valid),
      .i_wr_count(i_wr_count),
      .i_wr_data (i_wr_data),
      .o_free    (free),
      .o_rd_valid(rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_data (rd_data)
  );

  // Reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  a_init_reset :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // The writer checks the room first and writes one to WRITE_MAX beats
  a_write_room :
  assume property (@(posedge i_clk)
    !i_wr_valid || ((i_wr_count != '0) && (32'(i_wr_count) <= WRITE_MAX) &&
                    (32'(i_wr_count) <= 32'(free))));

  assign rd_fire = i_rst_n && rd_valid && i_rd_ready;

  // Beats held: every beat of a write counts at once
  logic [COUNT_W:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + (COUNT_W + 1)'(i_wr_valid ? i_wr_count : '0) - (COUNT_W + 1)'(rd_fire);
    end
  end

  f_free :
  assert property (@(posedge i_clk) !i_rst_n || (32'(free) == DEPTH - 32'(held_r)));

  f_valid :
  assert property (@(posedge i_clk) !i_rst_n || (rd_valid == (held_r != '0)));

  // One picked beat, counted down to the head as the beats ahead of it leave
  logic picked_r;
  logic [COUNT_W:0] ahead_r;
  logic [WIDTH-1:0] data_r;
  logic pick;

  assign pick = i_rst_n && i_wr_valid && i_pick && !picked_r &&
                (32'(i_pick_beat) < 32'(i_wr_count));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r <= 1'b0;
    end else if (pick) begin
      picked_r <= 1'b1;
      ahead_r  <= held_r - (COUNT_W + 1)'(rd_fire) + (COUNT_W + 1)'(i_pick_beat);
      data_r   <= i_wr_data[i_pick_beat];
    end else if (picked_r && rd_fire) begin
      if (ahead_r == '0) begin
        picked_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - (COUNT_W + 1)'(1);
      end
    end
  end

  f_picked_held :
  assert property (@(posedge i_clk) !i_rst_n || !picked_r || (ahead_r < held_r));

  f_picked_data :
  assert property (@(posedge i_clk)
    !i_rst_n || !picked_r || (ahead_r != '0) || !rd_valid || (rd_data == data_r));

endmodule
