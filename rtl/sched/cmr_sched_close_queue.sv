// In-order queue of close tokens to the result unit
module cmr_sched_close_queue
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_push,
    input  close_t     i_token,
    output logic       o_room,
    output logic       o_valid,
    input  logic       i_ready,
    output close_t     o_token,
    output close_dec_t o_dec
);

  localparam int unsigned PTR_W = $clog2(CLOSE_DEPTH);

  close_t [CLOSE_DEPTH-1:0] mem_r;
  close_dec_t [CLOSE_DEPTH-1:0] dec_mem_r;
  close_dec_t token_dec;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] next_ptr;
  close_t head_r;
  close_t head_nxt;
  close_t head_hold;
  close_t head_next;
  close_dec_t dec_r;
  close_dec_t dec_nxt;
  close_dec_t dec_hold;
  close_dec_t dec_next;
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

  assign token_dec = close_decode(
      i_token.kind,
      i_token.status,
      i_token.job.ctx,
      i_token.job.pbch,
      i_token.job.a,
      i_token.job.uci
  );

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_token;
      dec_mem_r[wr_ptr_r] <= token_dec;
    end
  end

  // Head register, mem_r[rd_ptr_r] after this cycle's push and pop. The pop
  // comes late from the result unit, so both candidates are formed first and
  // the pop only picks one of them. The head is read only while the queue holds
  // a token, so a candidate takes the sequencer's token whenever the queue
  // would be empty without a push. This keeps the push decision and the reset
  // off the head multiplexers.
  always_comb begin
    next_ptr  = rd_ptr_r + PTR_W'(1);

    head_hold = mem_r[rd_ptr_r];
    dec_hold  = dec_mem_r[rd_ptr_r];
    if (fill_r == '0) begin
      head_hold = i_token;
      dec_hold  = token_dec;
    end

    head_next = mem_r[next_ptr];
    dec_next  = dec_mem_r[next_ptr];
    if (fill_r == (PTR_W + 1)'(1)) begin
      head_next = i_token;
      dec_next  = token_dec;
    end

    head_nxt = pop ? head_next : head_hold;
    dec_nxt  = pop ? dec_next : dec_hold;
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    dec_r  <= dec_nxt;
  end

  assign o_token = head_r;
  assign o_dec   = dec_r;

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room)
  else $error("close token pushed into a full queue");

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_token
  ))
  else $error("close token changed while waiting");

  a_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (head_r == mem_r[rd_ptr_r]))
  else $error("close queue head out of step");

  a_dec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (dec_r == close_decode(
      head_r.kind, head_r.status, head_r.job.ctx, head_r.job.pbch, head_r.job.a, head_r.job.uci
  )))
  else $error("decoded close token out of step with the head");

  a_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= (PTR_W + 1)'(CLOSE_DEPTH))
  else $error("close queue overfilled");
`endif

endmodule
