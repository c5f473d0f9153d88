// FIFO of flops that takes up to WRITE_MAX entries in one write and gives one
// per cycle. A write is taken whole, so the writer must check o_free first. The
// head entry is read straight from the flops and stays put until it is taken.
module cmr_fifo #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WRITE_MAX = 5,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned WCOUNT_W = $clog2(WRITE_MAX + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write side
    input  logic                            i_wr_valid,
    input  logic [ WCOUNT_W-1:0]            i_wr_count,
    input  logic [WRITE_MAX-1:0][WIDTH-1:0] i_wr_data,
    output logic [  COUNT_W-1:0]            o_free,

    // Read side
    output logic             o_rd_valid,
    input  logic             i_rd_ready,
    output logic [WIDTH-1:0] o_rd_data
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic not_empty_r;
  logic [WCOUNT_W-1:0] wr_count;
  logic rd_fire;

  assign wr_count  = i_wr_valid ? i_wr_count : '0;
  assign rd_fire   = not_empty_r && i_rd_ready;
  assign count_nxt = count_r + COUNT_W'(wr_count) - COUNT_W'(rd_fire);

  // Storage, entry e takes beat e - wr_ptr of the write
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      logic [ADDR_W-1:0] slot;
      slot = ADDR_W'(e) - wr_ptr_r;
      for (int b = 0; b < WRITE_MAX; b++) begin
        if ((slot == ADDR_W'(b)) && (WCOUNT_W'(b) < wr_count)) mem_r[e] <= i_wr_data[b];
      end
    end
  end

  // Pointers and fill level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      not_empty_r <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_r + ADDR_W'(wr_count);
      rd_ptr_r <= rd_ptr_r + ADDR_W'(rd_fire);
      count_r <= count_nxt;
      not_empty_r <= (count_nxt != '0);
    end
  end

  assign o_free = COUNT_W'(DEPTH) - count_r;
  assign o_rd_valid = not_empty_r;
  assign o_rd_data = mem_r[rd_ptr_r];

`ifndef SYNTHESIS
  initial begin
    assert ((1 << ADDR_W) == DEPTH)
    else $fatal(1, "cmr_fifo: DEPTH must be a power of two");
    assert (WRITE_MAX <= DEPTH)
    else $fatal(1, "cmr_fifo: WRITE_MAX exceeds DEPTH");
  end

  a_write_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_wr_valid |-> (i_wr_count != '0) && (i_wr_count <= WCOUNT_W'(WRITE_MAX)));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_wr_valid |-> (COUNT_W'(i_wr_count) <= o_free));
  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_valid_matches_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid == (count_r != '0));
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_data
  ));
`endif

endmodule
