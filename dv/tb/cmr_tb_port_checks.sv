// Protocol checks on the instance ports
module cmr_tb_port_checks (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic        i_pready,
    input logic        i_pslverr,
    input logic        i_sb_tready,
    input logic        i_res_tvalid,
    input logic        i_res_tready,
    input logic [63:0] i_res_tdata,
    input logic        i_res_tlast,
    input logic        i_irq
);

  logic was_in_reset;
  logic read_captured;
  logic [64:0] res_word;
  logic [64:0] res_word_r;
  logic [4:0] controls;


  assign res_word = {i_res_tlast, i_res_tdata};
  assign controls = {i_pready, i_pslverr, i_sb_tready, i_res_tvalid, i_irq};

  // A read decoded in the cycle before: its setup phase, or the first cycle
  // after reset of a read access phase held through it
  always @(posedge i_clk) begin
    was_in_reset  <= !i_rst_n;
    read_captured <= i_rst_n && i_psel && !i_pwrite && (!i_penable || was_in_reset);
    res_word_r    <= res_word;
  end

  // Result stream holds a stalled beat
  res_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_tvalid && !i_res_tready |=> i_res_tvalid && (res_word == res_word_r))
  else $error("TEST FAILED: o_res_tvalid dropped or o_res_tdata/o_res_tlast changed while stalled");

  res_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_tvalid |-> !$isunknown(res_word))
  else $error("TEST FAILED: unknown bits on the result stream");

  // PSLVERR only in the access phase (PREADY may stay high between accesses)
  pslverr_phase_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pslverr |-> i_psel && i_penable && i_pready)
  else $error("TEST FAILED: o_pslverr outside a completing access phase");

  // Quiet in reset. Registered outputs get the reset edge first.
  reset_streams_a :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_sb_tready && !i_res_tvalid)
  else $error("TEST FAILED: o_sb_tready or o_res_tvalid high in reset");

  reset_quiet_a :
  assert property (@(posedge i_clk) !i_rst_n && was_in_reset |-> !i_pready && !i_pslverr && !i_irq)
  else $error("TEST FAILED: o_pready, o_pslverr or o_irq high in reset");

  // PREADY is 0 in the first cycle after reset and in the wait state of each
  // read, and 1 in every other cycle. So a write held through reset completes
  // in the second cycle after it and a read in the third.
  pready_after_reset_a :
  assert property (@(posedge i_clk) i_rst_n && was_in_reset |-> !i_pready)
  else $error("TEST FAILED: o_pready high in the first cycle after reset");

  pready_running_a :
  assert property (@(posedge i_clk) i_rst_n && was_in_reset === 1'b0 |-> i_pready == !read_captured)
  else $error("TEST FAILED: o_pready not low exactly in the wait state of a read");

  outputs_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(controls))
  else $error("TEST FAILED: unknown control output");

endmodule
