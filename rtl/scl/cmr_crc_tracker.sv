// CRC tracker: running syndrome, alive flag and RNTI hypothesis mask per path slot.
// Decision events from the core wait in a small queue and are taken eight
// information bits per cycle. A read stage fetches the eight table entries of
// those bits, the syndrome stage applies the parent map and XORs in the columns of
// the bits that are 1, and the check stage then tests the CRC rows decided in the
// node and updates alive flags and masks.
module cmr_crc_tracker
  import cmr_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_start,
    input  logic       [   CRC_W-1:0]                  i_crc_init,
    input  rnti_mask_t                                 i_rnti_mask,
    input  rnti_t      [NUM_RNTI-1:0]                  i_rnti,
    input  pay_len_t                                   i_a,
    input  logic                                       i_ev_valid,
    output logic                                       o_ev_ready,
    input  logic       [    LMAX-1:0][     SLOT_W-1:0] i_ev_parent,
    input  logic       [    LMAX-1:0]                  i_ev_occupied,
    input  k_len_t                                     i_ev_k0,
    input  logic       [         5:0]                  i_ev_nbits,
    input  logic       [    LMAX-1:0][SPECIAL_MAX-1:0] i_ev_bits,
    input  logic       [   K_MAX-1:0][      CRC_W-1:0] i_crc_col,
    input  logic       [   K_MAX-1:0][            7:0] i_pi,
    output logic                                       o_idle,
    output logic       [    LMAX-1:0]                  o_alive,
    output rnti_mask_t [    LMAX-1:0]                  o_mask,
    output logic                                       o_any_alive
);

  localparam int unsigned EV_DEPTH = 4;
  localparam int unsigned EV_PTR_W = $clog2(EV_DEPTH);
  localparam int unsigned EV_CNT_W = $clog2(EV_DEPTH + 1);
  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned CHUNKS = SPECIAL_MAX / LANES;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned BANK_ROWS = (K_MAX + LANES - 1) / LANES;
  localparam int unsigned ROW_W = $bits(k_len_t) - LANE_W;
  localparam int unsigned NBITS_W = 6;
  localparam int unsigned PI_W = 8;
  localparam int unsigned RNTI_ROWS = CRC_W - CRC_PLAIN;

  typedef logic [CRC_W-1:0] syndrome_t;

  typedef struct packed {
    logic [LMAX-1:0][SLOT_W-1:0]      parent;
    logic [LMAX-1:0]                  occupied;
    k_len_t                           k0;
    logic [NBITS_W-1:0]               nbits;
    logic [LMAX-1:0][SPECIAL_MAX-1:0] bits;
  } crc_event_t;

  // Event queue
  crc_event_t                               queue_r          [EV_DEPTH];
  logic       [EV_PTR_W-1:0]                write_ptr_r;
  logic       [EV_PTR_W-1:0]                read_ptr_r;
  logic       [EV_CNT_W-1:0]                count_r;
  logic       [EV_CNT_W-1:0]                count_nxt;
  logic                                     ready_r;
  logic                                     push;
  logic                                     pop;

  // Issue: one chunk of eight bits per cycle from the queue head
  crc_event_t                               head;
  logic       [ CHUNK_W-1:0]                chunk_r;
  logic                                     issue;
  logic                                     issue_first;
  logic                                     issue_last;
  logic       [   LANES-1:0]                lane_valid;
  logic       [    LMAX-1:0][    LANES-1:0] lane_bits;

  // Table read stage
  logic                                     read_valid_r;
  logic                                     read_first_r;
  logic                                     read_last_r;
  logic       [    LMAX-1:0][   SLOT_W-1:0] read_parent_r;
  logic       [    LMAX-1:0]                read_occupied_r;
  k_len_t                                   read_window_r;
  logic       [   LANES-1:0]                read_lane_r;
  logic       [    LMAX-1:0][    LANES-1:0] read_bits_r;
  logic       [   ROW_W-1:0]                window_row;
  logic       [  LANE_W-1:0]                window_lane;
  logic       [   LANES-1:0][    CRC_W-1:0] bank_col;
  logic       [   LANES-1:0][     PI_W-1:0] bank_pi;
  logic       [   LANES-1:0][    CRC_W-1:0] lane_col;
  logic       [   LANES-1:0][     PI_W-1:0] lane_pi;

  // Syndrome stage
  logic                                     syn_valid_r;
  logic                                     syn_first_r;
  logic                                     syn_last_r;
  logic       [    LMAX-1:0][   SLOT_W-1:0] syn_parent_r;
  logic       [    LMAX-1:0]                syn_occupied_r;
  logic       [   LANES-1:0][    CRC_W-1:0] syn_col_r;
  logic       [   LANES-1:0][     PI_W-1:0] syn_pi_r;
  logic       [   LANES-1:0]                syn_lane_r;
  logic       [    LMAX-1:0][    LANES-1:0] syn_bits_r;
  syndrome_t  [    LMAX-1:0]                syndrome_r;
  syndrome_t  [    LMAX-1:0]                syndrome_nxt;
  syndrome_t                                rows_r;
  syndrome_t                                rows_hit;
  syndrome_t                                rows_nxt;

  // Check stage
  logic                                     check_valid_r;
  logic       [    LMAX-1:0][   SLOT_W-1:0] check_parent_r;
  logic       [    LMAX-1:0]                check_occupied_r;
  syndrome_t                                check_rows_r;
  logic       [NUM_RNTI-1:0][RNTI_ROWS-1:0] rnti_rows;
  logic       [    LMAX-1:0]                plain_fail;
  rnti_mask_t [    LMAX-1:0]                mismatch;
  logic       [    LMAX-1:0]                alive_r;
  logic       [    LMAX-1:0]                alive_nxt;
  rnti_mask_t [    LMAX-1:0]                mask_r;
  rnti_mask_t [    LMAX-1:0]                mask_nxt;
  logic       [    LMAX-1:0]                occupied_r;

  // Queue
  assign push = i_ev_valid && o_ev_ready;
  assign pop  = issue && issue_last;

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
      ready_r <= i_rst_n;
    end else begin
      if (push) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (pop) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      count_r <= count_nxt;
      ready_r <= (count_nxt != EV_CNT_W'(EV_DEPTH));
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[write_ptr_r].parent <= i_ev_parent;
      queue_r[write_ptr_r].occupied <= i_ev_occupied;
      queue_r[write_ptr_r].k0 <= i_ev_k0;
      queue_r[write_ptr_r].nbits <= i_ev_nbits;
      queue_r[write_ptr_r].bits <= i_ev_bits;
    end
  end

  // Ready is held low during reset itself too, so that no event is taken in the
  // cycle before the reset reaches the queue.
  assign o_ev_ready = ready_r && i_rst_n;

  // Chunk sequencing
  assign head = queue_r[read_ptr_r];
  assign issue = (count_r != '0);
  assign issue_first = (chunk_r == '0);
  assign issue_last = (head.nbits <= NBITS_W'({chunk_r, LANE_W'(0)} + LANES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      chunk_r <= '0;
    end else if (issue) begin
      chunk_r <= issue_last ? '0 : chunk_r + 1'b1;
    end
  end

  // Bits of this chunk
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane_valid[j] = (NBITS_W'({chunk_r, LANE_W'(j)}) < head.nbits);
    end
    for (int r = 0; r < LMAX; r++) begin
      for (int j = 0; j < LANES; j++) begin
        lane_bits[r][j] = lane_valid[j] && head.bits[r][{chunk_r, LANE_W'(j)}];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      read_first_r <= issue_first;
      read_last_r <= issue_last;
      read_parent_r <= head.parent;
      read_occupied_r <= head.occupied;
      read_window_r <= head.k0 + k_len_t'({chunk_r, LANE_W'(0)});
      read_lane_r <= lane_valid;
      read_bits_r <= lane_bits;
    end
  end

  // Table window. Entry k sits in bank k mod 8, so every bank gives one entry
  // and a rotation puts them in lane order.
  assign window_row  = read_window_r[$bits(k_len_t)-1:LANE_W];
  assign window_lane = read_window_r[LANE_W-1:0];

  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      logic [ROW_W-1:0] row;
      row = window_row + ROW_W'(b < int'(window_lane));
      bank_col[b] = '0;
      bank_pi[b] = '0;
      for (int i = 0; i < BANK_ROWS; i++) begin
        if ((LANES * i + b < K_MAX) && (row == ROW_W'(i))) begin
          bank_col[b] = i_crc_col[LANES*i+b];
          bank_pi[b]  = i_pi[LANES*i+b];
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane_col[j] = bank_col[LANE_W'(window_lane+LANE_W'(j))];
      lane_pi[j]  = bank_pi[LANE_W'(window_lane+LANE_W'(j))];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      syn_valid_r <= 1'b0;
    end else begin
      syn_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      syn_first_r <= read_first_r;
      syn_last_r <= read_last_r;
      syn_parent_r <= read_parent_r;
      syn_occupied_r <= read_occupied_r;
      syn_col_r <= lane_col;
      syn_pi_r <= lane_pi;
      syn_lane_r <= read_lane_r;
      syn_bits_r <= read_bits_r;
    end
  end

  // Syndromes. The first chunk of a node starts from the parent slot.
  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      syndrome_nxt[r] = syn_first_r ? syndrome_r[syn_parent_r[r]] : syndrome_r[r];
      for (int j = 0; j < LANES; j++) begin
        if (syn_bits_r[r][j]) begin
          syndrome_nxt[r] = syndrome_nxt[r] ^ syn_col_r[j];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      syndrome_r <= '0;
      syndrome_r[0] <= i_crc_init;
    end else if (syn_valid_r) begin
      syndrome_r <= syndrome_nxt;
    end
  end

  // CRC rows decided in the node
  always_comb begin
    rows_hit = '0;
    for (int j = 0; j < LANES; j++) begin
      logic [PI_W-1:0] row;
      row = syn_pi_r[j] - i_a;
      if (syn_lane_r[j] && (syn_pi_r[j] >= i_a) && (row < PI_W'(CRC_W))) begin
        rows_hit[row[$clog2(CRC_W)-1:0]] = 1'b1;
      end
    end
    rows_nxt = (syn_first_r ? '0 : rows_r) | rows_hit;
  end

  always_ff @(posedge i_clk) begin
    if (syn_valid_r) begin
      rows_r <= rows_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= syn_valid_r && syn_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (syn_valid_r && syn_last_r) begin
      check_parent_r <= syn_parent_r;
      check_occupied_r <= syn_occupied_r;
      check_rows_r <= rows_nxt;
    end
  end

  // Row 8 + i of the syndrome carries RNTI bit 15 - i
  always_comb begin
    for (int h = 0; h < NUM_RNTI; h++) begin
      for (int i = 0; i < RNTI_ROWS; i++) begin
        rnti_rows[h][i] = i_rnti[h][RNTI_ROWS-1-i];
      end
    end
  end

  // Checks. The syndromes of this node were written in the previous cycle.
  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      plain_fail[r] = |(syndrome_r[r][CRC_PLAIN-1:0] & check_rows_r[CRC_PLAIN-1:0]);
      for (int h = 0; h < NUM_RNTI; h++) begin
        mismatch[r][h] = |((syndrome_r[r][CRC_W-1:CRC_PLAIN] ^ rnti_rows[h]) &
                           check_rows_r[CRC_W-1:CRC_PLAIN]);
      end
      mask_nxt[r] = check_occupied_r[r] ? (mask_r[check_parent_r[r]] & ~mismatch[r]) : '0;
      alive_nxt[r] = check_occupied_r[r] && alive_r[check_parent_r[r]] && !plain_fail[r] &&
          (|mask_nxt[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= '0;
      mask_r <= '0;
      occupied_r <= '0;
    end else if (i_start) begin
      alive_r <= LMAX'(|i_rnti_mask);
      mask_r <= '0;
      mask_r[0] <= i_rnti_mask;
      occupied_r <= LMAX'(1);
    end else if (check_valid_r) begin
      alive_r <= alive_nxt;
      mask_r <= mask_nxt;
      occupied_r <= check_occupied_r;
    end
  end

  assign o_idle = !issue && !read_valid_r && !syn_valid_r && !check_valid_r;
  assign o_alive = alive_r;
  assign o_mask = mask_r;
  assign o_any_alive = |alive_r;

`ifndef SYNTHESIS
  int unsigned chk_accepted;
  int unsigned chk_retired;
  logic [LMAX-1:0] chk_has_mask;
  crc_event_t chk_event;
  crc_event_t chk_event_r;
  logic chk_waiting_r;

  assign chk_event = '{
          parent: i_ev_parent,
          occupied: i_ev_occupied,
          k0: i_ev_k0,
          nbits: i_ev_nbits,
          bits: i_ev_bits
      };

  always_comb begin
    for (int r = 0; r < LMAX; r++) begin
      chk_has_mask[r] = |o_mask[r];
    end
  end

  // Offered event not taken yet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_waiting_r <= 1'b0;
    end else begin
      chk_waiting_r <= i_ev_valid && !o_ev_ready;
    end
    chk_event_r <= chk_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      chk_accepted <= 0;
      chk_retired  <= 0;
    end else begin
      chk_accepted <= chk_accepted + int'(push);
      chk_retired  <= chk_retired + int'(check_valid_r);
    end
  end

  // Event handshake
  a_ev_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
                   chk_waiting_r |-> i_ev_valid && (chk_event == chk_event_r));
  a_ev_nbits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ev_valid |-> (i_ev_nbits <= NBITS_W'(SPECIAL_MAX)));
  a_ev_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ev_valid |-> (int'(i_ev_k0) + int'(i_ev_nbits) <= K_MAX));
  a_start_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !i_ev_valid);
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ev_ready);

  // Queue
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push |-> (count_r < EV_CNT_W'(EV_DEPTH)));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (count_r != '0));
  a_events_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
                   o_idle |-> (chk_accepted == chk_retired));
  a_retire_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_retired <= chk_accepted);

  // Path state
  a_alive_occupied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_alive & ~occupied_r) == '0);
  a_alive_has_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_alive & ~chk_has_mask) == '0);
  a_any_alive_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_any_alive && !i_start |=> !o_any_alive);
`endif

endmodule
