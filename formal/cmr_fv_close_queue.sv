// Proof harness of the close-token queue: no token lost, duplicated, reordered or
// changed, and the decoded head fields always those of the head token
module cmr_fv_close_queue
  import cmr_pkg::*;
  import cmr_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input logic [1:0] i_tag,
    input close_kind_e i_kind,
    input status_e i_status,
    input logic i_pbch,
    input pay_len_t i_a,
    input logic i_ready,
    input logic i_pick
);

  localparam int unsigned COUNT_W = $clog2(CLOSE_DEPTH + 1);

  logic room;
  logic valid;
  close_t head;
  close_dec_t dec;
  logic push;
  logic pop;
  close_t token;

  // The queue looks into a token only for the decoded fields, so two bits of
  // it tell tokens apart and the decoded ones are left free
  always_comb begin
    token = '0;
    token.ctx = i_tag[0];
    token.job.job = job_idx_t'(i_tag[1]);
    token.kind = i_kind;
    token.status = i_status;
    token.job.pbch = i_pbch;
    token.job.a = i_a;
  end

  cmr_sched_close_queue u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_token(token),
      .o_room (room),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_token(head),
      .o_dec  (dec)
  );

  // Reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  a_init_reset :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // The sequencer pushes only when there is room
  assign push = i_push && room;
  assign pop  = i_rst_n && valid && i_ready;

  // Tokens held
  logic [COUNT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  f_valid :
  assert property (@(posedge i_clk) !i_rst_n || (valid == (held_r != '0)));

  f_room :
  assert property (@(posedge i_clk) !i_rst_n || (room == (held_r != COUNT_W'(CLOSE_DEPTH))));

  // One picked token, followed to the head
  logic picked_r;
  logic [COUNT_W-1:0] ahead_r;
  close_t token_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r <= 1'b0;
    end else if (push && i_pick && !picked_r) begin
      picked_r <= 1'b1;
      ahead_r  <= held_r - COUNT_W'(pop);
      token_r  <= token;
    end else if (picked_r && pop) begin
      if (ahead_r == '0) begin
        picked_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - COUNT_W'(1);
      end
    end
  end

  f_picked_held :
  assert property (@(posedge i_clk) !i_rst_n || !picked_r || (ahead_r < held_r));

  f_dec :
  assert property (@(posedge i_clk) !i_rst_n || !valid || (dec == close_decode(
      head.kind, head.status, head.job.ctx, head.job.pbch, head.job.a
  )));

  f_picked_token :
  assert property (@(posedge i_clk) !i_rst_n || !picked_r || (ahead_r != '0) || (head == token_r));

endmodule
