// Proof harness of the CRC tracker: ready for every event when events are spaced out
module cmr_tracker_ready_fv
  import cmr_pkg::*;
#(
    parameter int unsigned SPACING = 6,
    parameter bit          REFUSE  = 1'b0
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic                                       i_start,
    input logic       [   CRC_W-1:0]                  i_crc_init,
    input rnti_mask_t                                 i_rnti_mask,
    input rnti_t      [NUM_RNTI-1:0]                  i_rnti,
    input pay_len_t                                   i_a,
    input logic                                       i_ev_valid,
    input logic       [    LMAX-1:0][     SLOT_W-1:0] i_ev_parent,
    input logic       [    LMAX-1:0]                  i_ev_occupied,
    input k_len_t                                     i_ev_k0,
    input logic       [         5:0]                  i_ev_nbits,
    input logic       [    LMAX-1:0][SPECIAL_MAX-1:0] i_ev_bits,
    input logic       [   K_MAX-1:0][      CRC_W-1:0] i_crc_col,
    input logic       [   K_MAX-1:0][            7:0] i_pi
);

  localparam int unsigned GAP_W = $clog2(SPACING + 1);
  localparam int unsigned COUNT_W = 3;

  logic                     ev_ready;
  logic                     idle;
  logic       [   LMAX-1:0] alive;
  rnti_mask_t [   LMAX-1:0] mask;
  logic                     any_alive;
  logic       [COUNT_W-1:0] queued;

  cmr_crc_tracker u_tracker (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_crc_init   (i_crc_init),
      .i_rnti_mask  (i_rnti_mask),
      .i_rnti       (i_rnti),
      .i_a          (i_a),
      .i_ev_valid   (i_ev_valid),
      .o_ev_ready   (ev_ready),
      .i_ev_parent  (i_ev_parent),
      .i_ev_occupied(i_ev_occupied),
      .i_ev_k0      (i_ev_k0),
      .i_ev_nbits   (i_ev_nbits),
      .i_ev_bits    (i_ev_bits),
      .i_crc_col    (i_crc_col),
      .i_pi         (i_pi),
      .o_idle       (idle),
      .o_alive      (alive),
      .o_mask       (mask),
      .o_any_alive  (any_alive)
  );

  assign queued = COUNT_W'(u_tracker.count_r);

  // Reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Cycles since the last event of this job, held at SPACING
  logic [GAP_W-1:0] gap_r;
  logic reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      gap_r <= GAP_W'(SPACING);
    end else if (i_ev_valid) begin
      gap_r <= GAP_W'(1);
    end else if (gap_r != GAP_W'(SPACING)) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    reset_r <= !i_rst_n;
  end

  // Events as the core offers them
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_rst_n && i_ev_valid) begin
      assume (i_ev_nbits <= 6'(SPECIAL_MAX));
      assume (gap_r == GAP_W'(SPACING));
      assume (!reset_r);
    end
  end

  // Every event taken, and at most one waiting. The covers show an event that
  // finds the previous one still queued, and with REFUSE, that events closer than
  // the tracker can clear them do fill the queue.
  if (!REFUSE) begin : g_prove
    always_ff @(posedge i_clk) begin
      if (i_rst_n && i_ev_valid) assert (ev_ready);
      if (i_rst_n) assert (queued <= COUNT_W'(1));
      if (i_rst_n) cover (i_ev_valid && (queued == COUNT_W'(1)) && (i_ev_nbits == 6'(SPECIAL_MAX)));
    end
  end else begin : g_refuse
    always_ff @(posedge i_clk) begin
      if (i_rst_n) cover (i_ev_valid && !ev_ready);
    end
  end

endmodule
