// Staging memory of a UCI job, which undoes the triangular channel
// interleaver. The column pass writes the received soft bits into the
// triangle eight rows of one column per cycle, and the row pass then reads it
// eight cells of one row per cycle, so the cells leave in e order. Cell (i, j)
// sits in bank (i + j) mod 8, so eight consecutive cells of a row or of a
// column are in eight banks. A realigning buffer regroups the row pass output
// into groups of e aligned to multiples of eight for the combining pass.
module cmr_rate_staging
  import cmr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_start,
    input e_len_t i_e,
    input logic   i_flush,

    // Soft bits in received order
    input  logic                     i_in_valid,
    output logic                     o_in_ready,
    input  ch_sb_t [SB_PER_BEAT-1:0] i_in_data,

    // Soft bits in e order, aligned groups of eight
    output logic                     o_out_valid,
    output ch_sb_t [SB_PER_BEAT-1:0] o_out_data,
    output logic                     o_out_last
);

  localparam int unsigned LANES = SB_PER_BEAT;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SIDE_MAX = 128;
  localparam int unsigned SIDE_W = $clog2(SIDE_MAX + 1);
  localparam int unsigned SPAN_W = $clog2(SIDE_MAX / LANES + 1);
  localparam int unsigned OCT_W = SIDE_W - LANE_W;
  localparam int unsigned BANK_DEPTH = 1088;
  localparam int unsigned ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned OFF_W = $clog2(LANES * SIDE_MAX / LANES);
  localparam int unsigned SLOTS = 4;
  localparam int unsigned BUF_SIZE = SLOTS * LANES;
  localparam int unsigned BUF_W = $clog2(BUF_SIZE);
  localparam int unsigned IN_SLOT_W = $clog2(SLOTS);
  localparam int unsigned BEAT_W = E_W - LANE_W + 1;
  localparam int unsigned COUNT_W = LANE_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_SHAPE = 3'd1,
    ST_COL   = 3'd2,
    ST_DRAIN = 3'd3,
    ST_ROW   = 3'd4,
    ST_OUT   = 3'd5
  } stage_state_e;

  stage_state_e state_r;
  e_len_t e_r;

  // Triangle shape
  logic shape_valid;
  logic [SIDE_W-1:0] side;
  logic [SIDE_W-1:0] full_rows;
  logic [SIDE_W-1:0] last_len;
  logic [SPAN_W-1:0] span;

  cmr_rate_triangle u_triangle (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start),
      .i_e        (i_e),
      .o_valid    (shape_valid),
      .o_side     (side),
      .o_full_rows(full_rows),
      .o_last_len (last_len),
      .o_span     (span)
  );

  // Input buffer of four beats, entry f mod 32 holds soft bit f
  ch_sb_t [BUF_SIZE-1:0] in_buf_r;
  logic [BEAT_W-1:0] rx_r;
  logic [BEAT_W-1:0] in_used;
  logic in_take;

  // Column pass
  logic [SIDE_W-1:0] col_r;
  logic [OCT_W-1:0] oct_r;
  logic [SIDE_W-1:0] col_len_r;
  logic [ADDR_W-1:0] col_base_r;
  logic [SPAN_W-1:0] col_step_r;
  logic [LANES-1:0][OFF_W-1:0] lane_off_r;
  logic [LANES-1:0][OFF_W-1:0] span_off;
  e_len_t f_r;
  logic [SIDE_W-1:0] col_rem;
  logic [COUNT_W-1:0] col_count;
  logic col_fire;
  logic col_end;
  logic col_last;
  logic [SIDE_W-1:0] next_col;
  logic [SIDE_W-1:0] next_down;
  logic [SIDE_W-1:0] next_col_len;

  // Write stage, in lane order
  logic w_valid_r;
  logic [LANES-1:0] w_en_r;
  ch_sb_t [LANES-1:0] w_data_r;
  logic [LANES-1:0][ADDR_W-1:0] w_addr_r;
  logic [LANE_W-1:0] w_rot_r;

  // Row pass
  logic [SIDE_W-1:0] row_r;
  logic [SPAN_W-1:0] grp_r;
  logic [SIDE_W-1:0] row_len_r;
  logic [ADDR_W-1:0] row_base_r;
  e_len_t row_e_r;
  logic [SIDE_W-1:0] row_rem;
  logic [COUNT_W-1:0] row_count;
  logic row_fire;
  logic row_end;
  logic row_last;
  logic [LANE_W-1:0] row_rot;
  logic [SIDE_W-1:0] next_row;

  // Read stages
  logic r1_valid_r;
  logic [LANE_W-1:0] r1_rot_r;
  e_len_t r1_e_r;
  logic [COUNT_W-1:0] r1_count_r;
  logic r2_valid_r;
  logic [LANE_W-1:0] r2_rot_r;
  e_len_t r2_e_r;
  logic [COUNT_W-1:0] r2_count_r;

  // Banks
  logic [LANES-1:0] ram_en_r;
  logic ram_we_r;
  logic [LANES-1:0][ADDR_W-1:0] ram_addr_r;
  ch_sb_t [LANES-1:0] ram_wdata_r;
  ch_sb_t [LANES-1:0] ram_rdata;

  // Realigning buffer, entry e mod 32 holds soft bit e
  ch_sb_t [BUF_SIZE-1:0] out_buf_r;
  e_len_t wr_e_r;
  e_len_t out_e_r;

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else if (i_flush) begin
      state_r <= ST_IDLE;
    end else begin
      unique case (state_r)
        ST_IDLE:  if (i_start) state_r <= ST_SHAPE;
        ST_SHAPE: if (shape_valid) state_r <= ST_COL;
        ST_COL:   if (col_fire && col_last) state_r <= ST_DRAIN;
        ST_DRAIN: if (!w_valid_r) state_r <= ST_ROW;
        ST_ROW:   if (row_last) state_r <= ST_OUT;
        ST_OUT:   if (o_out_valid && o_out_last) state_r <= ST_IDLE;
        default:  state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) e_r <= '0;
    else if (i_start) e_r <= i_e;
  end

  // Input buffer
  assign in_used = rx_r - BEAT_W'(f_r >> LANE_W);
  assign o_in_ready = ((state_r == ST_SHAPE) || (state_r == ST_COL)) && (in_used < BEAT_W'(SLOTS));
  assign in_take = i_in_valid && o_in_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_r <= '0;
    end else if (i_start) begin
      rx_r <= '0;
    end else if (in_take) begin
      rx_r <= rx_r + BEAT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take) in_buf_r[{rx_r[IN_SLOT_W-1:0], LANE_W'(0)}+:LANES] <= i_in_data;
  end

  // Column pass: a group is up to eight rows of one column from a multiple of eight
  assign col_rem = col_len_r - {oct_r, LANE_W'(0)};
  assign col_count = (col_rem >= SIDE_W'(LANES)) ? COUNT_W'(LANES) : COUNT_W'(col_rem);
  assign col_fire = (state_r == ST_COL) && ({rx_r, LANE_W'(0)} >= (E_W + 1)'(f_r + e_len_t'(col_count)));
  assign col_end = (col_rem <= SIDE_W'(LANES));
  assign col_last = (f_r + e_len_t'(col_count) == e_r);

  // Column j holds the full rows that reach it and the last row if it is short enough
  assign next_col = col_r + SIDE_W'(1);
  assign next_down = side - next_col;
  assign next_col_len = ((full_rows < next_down) ? full_rows : next_down) +
      SIDE_W'(next_col < last_len);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_span_off
    assign span_off[lane] = OFF_W'(lane) * OFF_W'(span);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_r <= '0;
      oct_r <= '0;
      col_len_r <= '0;
      col_base_r <= '0;
      col_step_r <= '0;
      lane_off_r <= '0;
      f_r <= '0;
    end else if (i_start) begin
      f_r <= '0;
    end else if ((state_r == ST_SHAPE) && shape_valid) begin
      col_r <= '0;
      oct_r <= '0;
      col_len_r <= full_rows + SIDE_W'(1);
      col_base_r <= '0;
      col_step_r <= span;
      lane_off_r <= span_off;
      f_r <= '0;
    end else if (col_fire) begin
      if (col_end) begin
        col_r <= next_col;
        oct_r <= '0;
        col_len_r <= next_col_len;
        col_base_r <= '0;
        col_step_r <= span;
        lane_off_r <= span_off;
        f_r <= f_r + e_len_t'(col_count);
      end else begin
        oct_r <= oct_r + OCT_W'(1);
        col_base_r <= col_base_r + (ADDR_W'(col_step_r) << LANE_W);
        col_step_r <= col_step_r - SPAN_W'(1);
        for (int lane = 0; lane < LANES; lane++) begin
          lane_off_r[lane] <= lane_off_r[lane] - OFF_W'(lane);
        end
        f_r <= f_r + e_len_t'(LANES);
      end
    end
  end

  // Row i0 + k of a group lies at its row start plus k times the row's width
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_en_r <= '0;
    end else begin
      w_valid_r <= col_fire;
      for (int lane = 0; lane < LANES; lane++) begin
        w_en_r[lane] <= col_fire && (COUNT_W'(lane) < col_count);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (col_fire) begin
      w_rot_r <= col_r[LANE_W-1:0];
      for (int lane = 0; lane < LANES; lane++) begin
        w_data_r[lane] <= in_buf_r[BUF_W'(f_r)+BUF_W'(lane)];
        w_addr_r[lane] <= col_base_r + ADDR_W'(lane_off_r[lane]) + ADDR_W'(col_r >> LANE_W) +
            ADDR_W'((col_r[LANE_W-1:0] + (LANE_W + 1)'(lane)) >= (LANE_W + 1)'(LANES));
      end
    end
  end

  // Row pass: a group is up to eight cells of one row from a multiple of eight
  assign row_rem   = row_len_r - {grp_r, LANE_W'(0)};
  assign row_count = (row_rem >= SIDE_W'(LANES)) ? COUNT_W'(LANES) : COUNT_W'(row_rem);
  assign row_fire  = (state_r == ST_ROW);
  assign row_end   = (row_rem <= SIDE_W'(LANES));
  assign row_last  = row_fire && (row_e_r + e_len_t'(row_count) == e_r);
  assign row_rot   = row_r[LANE_W-1:0];
  assign next_row  = row_r + SIDE_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
      grp_r <= '0;
      row_len_r <= '0;
      row_base_r <= '0;
      row_e_r <= '0;
    end else if (state_r == ST_DRAIN) begin
      row_r <= '0;
      grp_r <= '0;
      row_len_r <= (full_rows == '0) ? last_len : side;
      row_base_r <= '0;
      row_e_r <= '0;
    end else if (row_fire) begin
      if (row_end) begin
        row_r <= next_row;
        grp_r <= '0;
        row_len_r <= (next_row == full_rows) ? last_len : side - next_row;
        row_base_r <= row_base_r + ADDR_W'(span) - ADDR_W'(row_r >> LANE_W);
        row_e_r <= row_e_r + e_len_t'(row_count);
      end else begin
        grp_r   <= grp_r + SPAN_W'(1);
        row_e_r <= row_e_r + e_len_t'(LANES);
      end
    end
  end

  // Bank inputs: writes rotate lane k to bank j + k, reads take bank i + k for lane k
  logic [LANES-1:0][LANE_W-1:0] read_lane;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_read_lane
    assign read_lane[bank] = LANE_W'(bank) - row_rot;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_en_r <= '0;
      ram_we_r <= 1'b0;
    end else begin
      ram_we_r <= w_valid_r;
      for (int bank = 0; bank < LANES; bank++) begin
        if (w_valid_r) begin
          ram_en_r[bank] <= w_en_r[LANE_W'(bank)-w_rot_r];
        end else begin
          ram_en_r[bank] <= row_fire && (COUNT_W'(read_lane[bank]) < row_count);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < LANES; bank++) begin
      if (w_valid_r) begin
        ram_addr_r[bank]  <= w_addr_r[LANE_W'(bank)-w_rot_r];
        ram_wdata_r[bank] <= w_data_r[LANE_W'(bank)-w_rot_r];
      end else begin
        ram_addr_r[bank] <= row_base_r + ADDR_W'(grp_r) + ADDR_W'(LANE_W'(bank) < row_rot);
      end
    end
  end

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    cmr_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CH_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (ram_en_r[bank]),
        .i_we   (ram_we_r),
        .i_addr (ram_addr_r[bank]),
        .i_wdata(ram_wdata_r[bank]),
        .o_rdata(ram_rdata[bank])
    );
  end

  // Read stages follow the bank latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= row_fire && !w_valid_r && !i_flush;
      r2_valid_r <= r1_valid_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_rot_r   <= row_rot;
    r1_e_r     <= row_e_r;
    r1_count_r <= row_count;
    r2_rot_r   <= r1_rot_r;
    r2_e_r     <= r1_e_r;
    r2_count_r <= r1_count_r;
  end

  // Realigning buffer: soft bit e goes to entry e mod 32
  for (genvar entry = 0; entry < BUF_SIZE; entry++) begin : g_realign
    logic [BUF_W-1:0] lane;
    assign lane = BUF_W'(entry) - BUF_W'(r2_e_r);
    always_ff @(posedge i_clk) begin
      if (r2_valid_r && (lane < BUF_W'(r2_count_r))) begin
        out_buf_r[entry] <= ram_rdata[r2_rot_r+LANE_W'(lane)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_e_r  <= '0;
      out_e_r <= '0;
    end else if (i_start) begin
      wr_e_r  <= '0;
      out_e_r <= '0;
    end else begin
      if (r2_valid_r) wr_e_r <= r2_e_r + e_len_t'(r2_count_r);
      if (o_out_valid) out_e_r <= out_e_r + e_len_t'(LANES);
    end
  end

  assign o_out_valid = ((state_r == ST_ROW) || (state_r == ST_OUT)) && (out_e_r < e_r) &&
      ((wr_e_r >= out_e_r + e_len_t'(LANES)) || (wr_e_r == e_r));
  assign o_out_last = (E_W + 1)'(out_e_r) + (E_W + 1)'(LANES) >= (E_W + 1)'(e_r);
  assign o_out_data = out_buf_r[{out_e_r[BUF_W-1:LANE_W], LANE_W'(0)}+:LANES];

  // Assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));
  a_in_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_take |-> (in_used < BEAT_W'(SLOTS)));
  a_column_in_triangle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      col_fire && col_end && !col_last |-> (next_col < side) && (next_col_len != '0));
  a_row_in_triangle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_fire && row_end && !row_last |-> (row_r < full_rows));
  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank_check
    a_bank_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ram_en_r[bank] |-> (32'(ram_addr_r[bank]) < BANK_DEPTH));
  end
  a_realign_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r2_valid_r |-> (r2_e_r == wr_e_r) && (32'(wr_e_r - out_e_r) < 2 * LANES));
  a_read_in_row_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (r1_valid_r || r2_valid_r) |-> (state_r inside {ST_ROW, ST_OUT}));
  a_out_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid |-> (out_e_r[LANE_W-1:0] == '0));
  a_write_lanes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r |=> ($countones(
      ram_en_r
  ) == $past(
      $countones(w_en_r)
  )));
  a_read_lanes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_fire |=> ($countones(
      ram_en_r
  ) == 32'($past(
      row_count
  ))));
  a_write_then_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_valid_r |-> !row_fire);

endmodule
