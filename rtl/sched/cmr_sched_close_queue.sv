// In-order queue of close tokens to the result unit
module cmr_sched_close_queue
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_push,
    input  close_t i_token,
    output logic   o_room,
    output logic   o_valid,
    input  logic   i_ready,
    output close_t o_token
);

  localparam int unsigned PTR_W = $clog2(CLOSE_DEPTH);

  close_t [CLOSE_DEPTH-1:0] mem_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  close_t head_r;
  close_t head_nxt;
  logic [PTR_W:0] fill_r;
  logic push;
  logic pop;

  assign o_room = (fill_r != (PTR_W + 1)'(CLOSE_DEPTH));
  assign o_valid = (fill_r != '0);
  assign push = i_push && o_room;
  assign pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      fill_r   <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      end
      fill_r <= fill_r + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_token;
    end
  end

  // Head register, mem_r[rd_ptr_r] after this cycle's push and pop
  always_comb begin
    rd_ptr_nxt = rd_ptr_r + PTR_W'(pop);
    if (!i_rst_n) begin
      rd_ptr_nxt = '0;
    end
    head_nxt = mem_r[rd_ptr_nxt];
    if (push && (wr_ptr_r == rd_ptr_nxt)) begin
      head_nxt = i_token;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  assign o_token = head_r;

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room)
  else $error("close token pushed into a full queue");

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_token
  ))
  else $error("close token changed while waiting");

  a_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (head_r == mem_r[rd_ptr_r]))
  else $error("close queue head out of step");

  a_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= (PTR_W + 1)'(CLOSE_DEPTH))
  else $error("close queue overfilled");
`endif

endmodule
