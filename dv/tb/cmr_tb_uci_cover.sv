// Cover points of ABORT and reset in the phases of a UCI job
module cmr_tb_uci_cover (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic        i_pready,
    input logic        i_pslverr,
    input logic        i_slot_strobe
);

  localparam logic [11:0] CTRL_ADDR = 12'h008;
  localparam int ABORT_BIT = 2;

  // Margins on the row pass. The column pass ends at most T + 40 cycles after
  // the last beat of the read stream, and the row pass then reads at least
  // ceil(E/8) groups, one per cycle (rate recovery page, staging memory).
  localparam int ROW_AFTER_COLUMN = 40;
  localparam int COLUMN_BEATS = 4;

  logic running;
  logic phases_shown = 1'b0;
  longint unsigned now = 0;
  longint unsigned strobe_at = 0;

  // UCI job in rate recovery
  logic rate_busy = 1'b0;
  int unsigned rate_e = 0;
  int unsigned rate_side = 0;
  int unsigned beats = 0;
  logic last_seen = 1'b0;
  int unsigned since_last = 0;

  logic read_beat;
  logic read_last;
  logic uci_start;
  logic rate_done;
  logic pc_leaf;
  logic last_sort;
  logic abort_new;
  logic column_pass;
  logic row_pass;
  logic abort_write;

  assign read_beat = cmr_tb_probe_pkg::read_beat === 1'b1;
  assign read_last = cmr_tb_probe_pkg::read_last === 1'b1;
  assign uci_start = cmr_tb_probe_pkg::rate_uci_start === 1'b1;
  assign rate_done = cmr_tb_probe_pkg::rate_done === 1'b1;
  assign pc_leaf   = cmr_tb_probe_pkg::core_uci_pc_leaf === 1'b1;
  assign last_sort = cmr_tb_probe_pkg::core_uci_last_sort === 1'b1;
  assign abort_new = cmr_tb_probe_pkg::core_abort_new === 1'b1;

  function automatic int unsigned triangle_side(input int unsigned e);
    int unsigned side = 1;
    while (side * (side + 1) / 2 < e) side++;
    return side;
  endfunction

  assign column_pass = rate_busy && beats >= COLUMN_BEATS && !last_seen;
  assign row_pass = rate_busy && last_seen && since_last >= rate_side + ROW_AFTER_COLUMN &&
      since_last < (rate_e + 7) / 8;

  assign abort_write = i_psel && i_penable && i_pready && i_pwrite && !i_pslverr &&
      i_paddr == CTRL_ADDR && i_pwdata[ABORT_BIT];

  always @(posedge i_clk) begin
    now <= now + 1;
    if (i_rst_n && i_slot_strobe) strobe_at <= now;
    if (!i_rst_n) begin
      rate_busy <= 1'b0;
      last_seen <= 1'b0;
    end else if (uci_start) begin
      rate_busy  <= 1'b1;
      rate_e     <= cmr_tb_probe_pkg::rate_uci_e;
      rate_side  <= triangle_side(cmr_tb_probe_pkg::rate_uci_e);
      beats      <= 0;
      last_seen  <= 1'b0;
      since_last <= 0;
    end else if (rate_busy) begin
      if (rate_done) rate_busy <= 1'b0;
      if (read_beat) beats <= beats + 1;
      if (read_last) last_seen <= 1'b1;
      if (last_seen) since_last <= since_last + 1;
    end
  end

  // Phase that a reset interrupted
  logic [3:0] access_after_reset;

  cmr_tb_reset_watch #(
      .WIDTH(4)
  ) reset_watch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_state       ({last_sort, pc_leaf, row_pass, column_pass}),
      .o_running     (running),
      .o_access_after(access_after_reset)
  );

  cp_uci_abort_column_pass :
  cover property (@(posedge i_clk) i_rst_n && abort_write && column_pass);

  cp_uci_abort_row_pass :
  cover property (@(posedge i_clk) i_rst_n && abort_write && row_pass);

  cp_uci_abort_pc_leaf :
  cover property (@(posedge i_clk) i_rst_n && abort_new && pc_leaf);

  cp_uci_abort_last_sort :
  cover property (@(posedge i_clk) i_rst_n && abort_new && last_sort);

  cp_uci_reset_column_pass_apb :
  cover property (@(posedge i_clk) access_after_reset[0]);

  cp_uci_reset_row_pass_apb :
  cover property (@(posedge i_clk) access_after_reset[1]);

  cp_uci_reset_pc_leaf_apb :
  cover property (@(posedge i_clk) access_after_reset[2]);

  cp_uci_reset_last_sort_apb :
  cover property (@(posedge i_clk) access_after_reset[3]);

  // The same conditions counted for the log and for the test's required covers
  int unsigned hits_abort[4] = '{0, 0, 0, 0};
  int unsigned hits_reset[4] = '{0, 0, 0, 0};

  always @(posedge i_clk) begin
    if (i_rst_n && abort_write && column_pass) hits_abort[0]++;
    if (i_rst_n && abort_write && row_pass) hits_abort[1]++;
    if (i_rst_n && abort_new && pc_leaf) hits_abort[2]++;
    if (i_rst_n && abort_new && last_sort) hits_abort[3]++;
    for (int p = 0; p < 4; p++) if (access_after_reset[p]) hits_reset[p]++;
  end

  // With +uci_phases the phases are logged against the latest strobe, which is
  // how the cycles of the ABORT and reset cases are placed
  logic column_r = 1'b0;
  logic row_r = 1'b0;
  logic pc_r = 1'b0;

  initial phases_shown = $test$plusargs("uci_phases");

  always @(posedge i_clk) begin
    column_r <= column_pass;
    row_r <= row_pass;
    pc_r <= pc_leaf;
    if (phases_shown && i_rst_n) begin
      if (uci_start)
        $display(
            "UCI phase: rate recovery takes a UCI of E = %0d at %0d",
            cmr_tb_probe_pkg::rate_uci_e,
            now - strobe_at
        );
      if (column_pass != column_r)
        $display(
            "UCI phase: column pass window %s at %0d",
            column_pass ? "opens" : "closes",
            now - strobe_at
        );
      if (row_pass != row_r)
        $display(
            "UCI phase: row pass window %s at %0d", row_pass ? "opens" : "closes", now - strobe_at
        );
      if (pc_leaf != pc_r)
        $display("UCI phase: PC leaf %s at %0d", pc_leaf ? "begins" : "ends", now - strobe_at);
      if (last_sort) $display("UCI phase: last sort stage 2 at %0d", now - strobe_at);
      if (abort_new) $display("UCI phase: core sees ABORT at %0d", now - strobe_at);
      if (abort_write) $display("UCI phase: ABORT written at %0d", now - strobe_at);
      if (rate_done && rate_busy) $display("UCI phase: rate recovery done at %0d", now - strobe_at);
    end
    if (phases_shown && !i_rst_n && running) $display("UCI phase: reset at %0d", now - strobe_at);
  end

  final
    $display(
        "UCI phase cover: ABORT in column pass %0d, row pass %0d, PC leaf %0d, last sort %0d; reset in column pass %0d, row pass %0d, PC leaf %0d, last sort %0d",
        hits_abort[0],
        hits_abort[1],
        hits_abort[2],
        hits_abort[3],
        hits_reset[0],
        hits_reset[1],
        hits_reset[2],
        hits_reset[3]
    );

endmodule
