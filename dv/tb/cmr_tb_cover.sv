// Cover points of the test plan that are observed at the instance ports
module cmr_tb_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_psel,
    input logic i_penable,
    input logic i_pready,
    input logic i_sb_tvalid,
    input logic i_sb_tready,
    input logic i_sb_first,
    input logic i_sb_tlast,
    input logic i_decode_owed,
    input logic i_read_start,
    input logic i_deadline_expiry,
    input logic i_start_due
);

  logic running = 1'b0;
  logic in_packet = 1'b0;
  logic reset_in_packet = 1'b0;
  logic reset_in_decode = 1'b0;
  logic access_held = 1'b0;
  logic first_after_reset;
  logic setup_phase;
  logic access_done;
  int unsigned hits_mid_packet = 0;
  int unsigned hits_mid_decode = 0;
  int unsigned hits_held = 0;
  int unsigned hits_expiry_before_start = 0;
  int unsigned hits_expiry_at_start = 0;
  int unsigned hits_expiry_after_start = 0;

  assign first_after_reset = i_rst_n && !running;
  assign setup_phase = i_psel && !i_penable;
  assign access_done = i_psel && i_penable && i_pready;

  // What the reset interrupted, latched in its first cycle
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (running) begin
        reset_in_packet <= in_packet;
        reset_in_decode <= i_decode_owed;
        access_held <= i_psel && i_penable;
      end else begin
        access_held <= access_held && i_psel && i_penable;
      end
      in_packet <= 1'b0;
      running   <= 1'b0;
    end else begin
      running <= 1'b1;
      if (!first_after_reset) begin
        reset_in_packet <= 1'b0;
        reset_in_decode <= 1'b0;
      end
      if (access_done) access_held <= 1'b0;
      if (i_sb_tvalid && i_sb_tready && (i_sb_first || in_packet)) in_packet <= !i_sb_tlast;
    end
  end

  // Reset in mid-packet, then a setup phase in the first cycle after reset
  cp_reset_mid_packet_apb :
  cover property (@(posedge i_clk) first_after_reset && reset_in_packet && setup_phase);

  // Reset while a slot owes job records, then a setup phase in the first cycle after it
  cp_reset_mid_decode_apb :
  cover property (@(posedge i_clk) first_after_reset && reset_in_decode && setup_phase);

  // Access phase that began before reset completes after it
  cp_apb_held_through_reset :
  cover property (@(posedge i_clk) i_rst_n && access_held && access_done);

  // Deadline expiry against the soft-bit read start of a job. The start cycles
  // that the expiry is placed against were observed from the design in a run
  // with the deadline far away, because the specification does not give them.
  logic expiry_r = 1'b0;
  logic read_start_r = 1'b0;

  always @(posedge i_clk) begin
    expiry_r <= i_rst_n && i_deadline_expiry;
    read_start_r <= i_rst_n && i_read_start;
  end

  cp_deadline_before_read_start :
  cover property (@(posedge i_clk) i_rst_n && expiry_r && i_start_due);

  cp_deadline_at_read_start :
  cover property (@(posedge i_clk) i_rst_n && i_deadline_expiry && i_start_due);

  cp_deadline_after_read_start :
  cover property (@(posedge i_clk) i_rst_n && i_deadline_expiry && read_start_r);

  // The same conditions counted for the log, because not every simulator runs
  // the action of a cover property
  always @(posedge i_clk) begin
    if (first_after_reset && reset_in_packet && setup_phase) hits_mid_packet++;
    if (first_after_reset && reset_in_decode && setup_phase) hits_mid_decode++;
    if (i_rst_n && access_held && access_done) hits_held++;
    if (i_rst_n && expiry_r && i_start_due) hits_expiry_before_start++;
    if (i_rst_n && i_deadline_expiry && i_start_due) hits_expiry_at_start++;
    if (i_rst_n && i_deadline_expiry && read_start_r) hits_expiry_after_start++;
  end

  final
    $display(
        "Reset cover: %0d in mid-packet, %0d in mid-decode, %0d accesses held through reset",
        hits_mid_packet,
        hits_mid_decode,
        hits_held
    );

  final
    $display(
        "Deadline cover: expiry %0d times one cycle before, %0d at, %0d one cycle after a read start",
        hits_expiry_before_start,
        hits_expiry_at_start,
        hits_expiry_after_start
    );

endmodule
