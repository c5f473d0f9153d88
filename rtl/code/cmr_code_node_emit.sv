// Node list writer
//
// We read the classified tree in windows of 16 positions through a one-deep
// fetch register. When the work stage takes a window it fixes each node's rank
// in it, and it then passes up to four nodes per cycle with their k0 to the
// write stage, holding a window with more nodes for extra cycles. The list is
// banked by index modulo four, so each bank takes at most one write per cycle.
module cmr_code_node_emit
  import cmr_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_start,
    input  logic                                  i_cancel,
    input  logic                                  i_buf_sel,
    input  n_log_t                                i_n_log,
    input  logic       [NMAX-1:0]                 i_frozen,
    input  logic       [NMAX-1:0]                 i_node_start,
    input  node_type_e [NMAX-1:0]                 i_node_kind,
    input  logic       [NMAX-1:0][           3:0] i_node_size_log,
    output logic                                  o_done,
    output node_t      [     1:0][  NODE_MAX-1:0] o_nodes,
    output logic       [     1:0][NODE_IDX_W-1:0] o_node_count
);

  localparam int unsigned WIDTH = 16;
  localparam int unsigned WINDOWS = NMAX / WIDTH;
  localparam int unsigned WIN_W = $clog2(WINDOWS);
  localparam int unsigned LANE_W = $clog2(WIDTH);
  localparam int unsigned PREFIX_W = LANE_W + 1;
  localparam int unsigned WRITES = 4;
  localparam int unsigned BANK_W = $clog2(WRITES);
  localparam int unsigned ROWS = NODE_MAX / WRITES;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned WIN_LOG = $clog2(WIDTH);

  typedef struct packed {
    node_type_e [WIDTH-1:0] kind;
    logic [WIDTH-1:0][3:0]  size_log;
    logic [WIN_W-1:0]       index;
    logic                   last;
  } window_t;

  // Fetch
  logic                fetch_run_r;
  logic    [WIN_W-1:0] fetch_index_r;
  logic    [WIN_W-1:0] fetch_last_r;
  logic                fetch_valid_r;
  logic    [WIDTH-1:0] fetch_start_r;
  logic    [WIDTH-1:0] fetch_info_r;
  window_t             fetch_r;
  logic                fetch_load;
  logic                work_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_run_r   <= 1'b0;
      fetch_index_r <= '0;
      fetch_last_r  <= '0;
      fetch_valid_r <= 1'b0;
    end else if (i_cancel) begin
      fetch_run_r   <= 1'b0;
      fetch_index_r <= '0;
      fetch_valid_r <= 1'b0;
    end else if (i_start) begin
      fetch_run_r   <= 1'b1;
      fetch_index_r <= '0;
      fetch_last_r  <= WIN_W'((1 << (i_n_log - n_log_t'(WIN_LOG))) - 1);
      fetch_valid_r <= 1'b0;
    end else begin
      if (fetch_load) begin
        fetch_index_r <= fetch_index_r + WIN_W'(1);
        if (fetch_index_r == fetch_last_r) fetch_run_r <= 1'b0;
      end
      if (fetch_load) fetch_valid_r <= 1'b1;
      else if (work_take) fetch_valid_r <= 1'b0;
    end
  end

  assign fetch_load = fetch_run_r && (!fetch_valid_r || work_take);

  always_ff @(posedge i_clk) begin
    if (fetch_load) begin
      for (int lane = 0; lane < WIDTH; lane++) begin
        fetch_start_r[lane] <= i_node_start[WIDTH*int'(fetch_index_r)+lane];
        fetch_r.kind[lane] <= i_node_kind[WIDTH*int'(fetch_index_r)+lane];
        fetch_r.size_log[lane] <= i_node_size_log[WIDTH*int'(fetch_index_r)+lane];
        fetch_info_r[lane] <= !i_frozen[WIDTH*int'(fetch_index_r)+lane];
      end
      fetch_r.index <= fetch_index_r;
      fetch_r.last  <= fetch_index_r == fetch_last_r;
    end
  end

  // Work stage, ranks fixed when the window is taken
  localparam int unsigned ROUND_W = PREFIX_W - BANK_W;

  logic                                   work_valid_r;
  window_t                                work_r;
  logic    [     WIDTH-1:0]               node_r;
  logic    [     WIDTH-1:0][PREFIX_W-1:0] node_rank_r;
  logic    [  PREFIX_W-1:0]               node_total_r;
  logic    [     WIDTH-1:0][PREFIX_W-1:0] info_rank_r;
  logic    [  PREFIX_W-1:0]               info_total_r;
  logic    [   ROUND_W-1:0]               round_r;
  k_len_t                                 info_base_r;
  logic    [NODE_IDX_W-1:0]               count_r;

  logic                                   work_finish;
  logic    [      BANK_W:0]               write_count;
  logic    [  PREFIX_W-1:0]               round_base;
  node_t   [    WRITES-1:0]               entry;
  logic    [    WRITES-1:0]               entry_valid;

  always_comb begin
    entry = '0;
    entry_valid = '0;
    round_base = PREFIX_W'(round_r) << BANK_W;
    for (int lane = 0; lane < WIDTH; lane++) begin
      for (int slot = 0; slot < WRITES; slot++) begin
        if (node_r[lane] && node_rank_r[lane] == (round_base | PREFIX_W'(slot))) begin
          entry_valid[slot] = work_valid_r;
          entry[slot].kind = work_r.kind[lane];
          entry[slot].size_log = work_r.size_log[lane];
          entry[slot].start = NLOG_MAX'({work_r.index, LANE_W'(lane)});
          entry[slot].k0 = info_base_r + k_len_t'(info_rank_r[lane]);
        end
      end
    end
    work_finish = work_valid_r && (node_total_r <= round_base + PREFIX_W'(WRITES));
    if (!work_valid_r) write_count = '0;
    else if (work_finish) write_count = (BANK_W + 1)'(node_total_r - round_base);
    else write_count = (BANK_W + 1)'(WRITES);
  end

  assign work_take = fetch_valid_r && (!work_valid_r || work_finish);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      work_valid_r <= 1'b0;
      round_r <= '0;
      info_base_r <= '0;
      count_r <= '0;
    end else if (i_cancel) begin
      work_valid_r <= 1'b0;
      round_r <= '0;
    end else if (i_start) begin
      work_valid_r <= 1'b0;
      round_r <= '0;
      info_base_r <= '0;
      count_r <= '0;
    end else begin
      count_r <= count_r + NODE_IDX_W'(write_count);
      if (work_finish) info_base_r <= info_base_r + k_len_t'(info_total_r);
      if (work_take) begin
        work_valid_r <= 1'b1;
        round_r <= '0;
      end else if (work_finish) begin
        work_valid_r <= 1'b0;
        round_r <= '0;
      end else if (work_valid_r) begin
        round_r <= round_r + ROUND_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (work_take) begin
      work_r <= fetch_r;
      node_r <= fetch_start_r;
      node_total_r <= PREFIX_W'($countones(fetch_start_r));
      info_total_r <= PREFIX_W'($countones(fetch_info_r));
      for (int lane = 0; lane < WIDTH; lane++) begin
        node_rank_r[lane] <= PREFIX_W'($countones(
            fetch_start_r & ((WIDTH'(1) << lane) - WIDTH'(1))
        ));
        info_rank_r[lane] <= PREFIX_W'($countones(
            fetch_info_r & ((WIDTH'(1) << lane) - WIDTH'(1))
        ));
      end
    end
  end

  // Write stage, banked by index modulo four
  logic                   write_valid_r;
  logic                   write_last_r;
  node_t [    WRITES-1:0] write_entry_r;
  logic  [    WRITES-1:0] write_slot_valid_r;
  logic  [NODE_IDX_W-1:0] write_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      write_last_r  <= 1'b0;
    end else begin
      write_valid_r <= work_valid_r && !i_cancel && !i_start;
      write_last_r  <= work_finish && work_r.last && !i_cancel && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    write_entry_r <= entry;
    write_slot_valid_r <= entry_valid;
    write_base_r <= count_r;
  end

  logic  [    WRITES-1:0]             bank_we;
  logic  [    WRITES-1:0][ ROW_W-1:0] bank_row;
  node_t [    WRITES-1:0]             bank_entry;
  logic  [    WRITES-1:0][BANK_W-1:0] bank_slot;
  logic  [NODE_IDX_W-1:0]             bank_index;

  always_comb begin
    for (int bank = 0; bank < WRITES; bank++) begin
      bank_slot[bank] = BANK_W'(bank) - write_base_r[BANK_W-1:0];
      bank_index = write_base_r + NODE_IDX_W'(bank_slot[bank]);
      bank_we[bank] = write_valid_r && write_slot_valid_r[bank_slot[bank]]
          && (bank_index < NODE_IDX_W'(NODE_MAX));
      bank_row[bank] = bank_index[BANK_W+:ROW_W];
      bank_entry[bank] = write_entry_r[bank_slot[bank]];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < ROWS; row++) begin
      for (int bank = 0; bank < WRITES; bank++) begin
        if (bank_we[bank] && bank_row[bank] == ROW_W'(row)) begin
          o_nodes[i_buf_sel][WRITES*row+bank] <= bank_entry[bank];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_node_count <= '0;
      o_done <= 1'b0;
    end else begin
      o_done <= write_last_r && !i_cancel;
      if (work_finish && work_r.last) o_node_count[i_buf_sel] <= count_r + NODE_IDX_W'(write_count);
    end
  end

`ifndef SYNTHESIS
  // Nodes tile the code in order
  logic [NLOG_MAX:0] next_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      next_start_r <= '0;
    end else begin
      for (int slot = 0; slot < WRITES; slot++) begin
        if (work_valid_r && entry_valid[slot]) begin
          next_start_r <= (NLOG_MAX + 1)'(entry[slot].start) + ((NLOG_MAX + 1)'(1) << entry[slot].size_log);
        end
      end
    end
  end

  property p_tiling;
    @(posedge i_clk) disable iff (!i_rst_n || i_cancel) (work_valid_r && entry_valid[0]) |-> (NLOG_MAX + 1)'(entry[0].start) == next_start_r;
  endproperty
  a_tiling :
  assert property (p_tiling);

  property p_node_limit;
    @(posedge i_clk) disable iff (!i_rst_n) work_valid_r |-> (count_r + NODE_IDX_W'(write_count)) <= NODE_IDX_W'(NODE_MAX);
  endproperty
  a_node_limit :
  assert property (p_node_limit);

  property p_start_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) (work_valid_r && entry_valid[0]) |-> ((entry[0].start & ((NLOG_MAX'(1) << entry[0].size_log) - NLOG_MAX'(1))) == '0);
  endproperty
  a_start_aligned :
  assert property (p_start_aligned);

  property p_code_end;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> next_start_r == ((NLOG_MAX + 1)'(1) << i_n_log);
  endproperty
  a_code_end :
  assert property (p_code_end);
`endif

endmodule
