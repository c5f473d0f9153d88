// Internal LLR memory of the SCL core. Stages 4 to 8 sit in two wide 1R1W RAMs,
// the lower half of each stage vector in one and the upper half in the other,
// with one bank per path slot side by side in a word. Stages 1 to 3 are flops.
// A pointer per slot and stage names the bank that holds the slot's LLRs (lazy
// copy), and every slot writes only its own bank.
module cmr_scl_llr_mem
  import cmr_pkg::*;
  import cmr_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Read issue, cycle A
    input step_t                i_step_a,
    input llr_t  [LLR_WORD-1:0] i_chan_lo,
    input llr_t  [LLR_WORD-1:0] i_chan_hi,
    input logic  [LLR_WORD-1:0] i_flip_lo,
    input logic  [LLR_WORD-1:0] i_flip_hi,

    // Operands, cycle B
    input  step_t                 i_step_b,
    output lane_word_t [LMAX-1:0] o_lo,
    output lane_word_t [LMAX-1:0] o_hi,

    // PE results, cycle B
    input lane_word_t [LMAX-1:0] i_result,

    // Lineage copy at the end of a node
    input logic      i_copy,
    input slot_map_t i_copy_origin
);

  typedef logic [LMAX-1:0][SLOT_W-1:0] ptr_row_t;

  // Pointer table, stages 1 to 8
  ptr_row_t [PS_STAGES-1:0] ptr_r;
  ptr_row_t [PS_STAGES-1:0] ptr_nxt;
  logic [STAGE_W-1:0] own_stage;
  logic [STAGE_W-1:0] read_stage;

  // Flop stages
  logic [LMAX-1:0][1:0][LLR_W-1:0] stage1_r;
  logic [LMAX-1:0][3:0][LLR_W-1:0] stage2_r;
  logic [LMAX-1:0][7:0][LLR_W-1:0] stage3_r;

  // RAM halves
  logic ram_re;
  logic [LLR_RAM_ADDR_W-1:0] ram_raddr;
  logic [LLR_RAM_WIDTH-1:0] ram_lo_rdata;
  logic [LLR_RAM_WIDTH-1:0] ram_hi_rdata;
  logic ram_lo_we_r;
  logic ram_hi_we_r;
  logic [LLR_RAM_ADDR_W-1:0] ram_waddr_r;
  logic [LLR_RAM_WIDTH-1:0] ram_wdata_r;
  logic [LLR_RAM_ADDR_W-1:0] ram_waddr_nxt;
  logic ram_lo_we_nxt;
  logic ram_hi_we_nxt;
  logic [BEAT_W-1:0] half_beats;

  // Write forwarding
  logic fwd_hi_r;
  logic [LLR_RAM_WIDTH-1:0] fwd_data_r;
  logic [LLR_RAM_WIDTH-1:0] ram_lo_word;
  logic [LLR_RAM_WIDTH-1:0] ram_hi_word;

  // Channel words
  lane_word_t chan_lo_r;
  lane_word_t chan_hi_r;
  logic [LANES-1:0] flip_lo_r;
  logic [LANES-1:0] flip_hi_r;
  lane_word_t chan_lo;
  lane_word_t chan_hi;

  // Read addresses
  assign ram_re = i_step_a.valid && !i_step_a.root && (i_step_a.stage >= STAGE_W'(RAM_STAGE_MIN));
  assign ram_raddr = ram_base(i_step_a.stage) + LLR_RAM_ADDR_W'(i_step_a.beat);

  // Channel words, -128 read as -127
  always_ff @(posedge i_clk) begin
    if (i_step_a.valid && i_step_a.root) begin
      for (int lane = 0; lane < LANES; lane++) begin
        chan_lo_r[lane] <= (i_chan_lo[lane] == llr_t'(-128)) ? -llr_t'(LLR_MAX) : i_chan_lo[lane];
        chan_hi_r[lane] <= (i_chan_hi[lane] == llr_t'(-128)) ? -llr_t'(LLR_MAX) : i_chan_hi[lane];
      end
      flip_lo_r <= i_flip_lo;
      flip_hi_r <= i_flip_hi;
    end
  end

  // Sign flips of the job, cycle B. We negate here rather than in cycle A,
  // whose path already runs through the buffer's read mux in rate recovery.
  // The words are clipped to -127 to 127, so the negation cannot overflow.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      chan_lo[lane] = flip_lo_r[lane] ? -chan_lo_r[lane] : chan_lo_r[lane];
      chan_hi[lane] = flip_hi_r[lane] ? -chan_hi_r[lane] : chan_hi_r[lane];
    end
  end

  // Child write, registered for the RAM
  assign half_beats = BEAT_W'(i_step_b.beats >> 1);
  always_comb begin
    ram_lo_we_nxt = 1'b0;
    ram_hi_we_nxt = 1'b0;
    ram_waddr_nxt = ram_base(i_step_b.stage - 4'd1) + LLR_RAM_ADDR_W'(i_step_b.beat);
    if (i_step_b.valid && !i_step_b.capture && (i_step_b.stage > STAGE_W'(RAM_STAGE_MIN))) begin
      if (i_step_b.beat < half_beats) begin
        ram_lo_we_nxt = 1'b1;
      end else begin
        ram_hi_we_nxt = 1'b1;
        ram_waddr_nxt = ram_base(i_step_b.stage - 4'd1) +
            LLR_RAM_ADDR_W'(i_step_b.beat - half_beats);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_lo_we_r <= 1'b0;
      ram_hi_we_r <= 1'b0;
    end else begin
      ram_lo_we_r <= ram_lo_we_nxt;
      ram_hi_we_r <= ram_hi_we_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_waddr_r <= ram_waddr_nxt;
    ram_wdata_r <= i_result;
  end

  cmr_ram_1r1w #(
      .DEPTH(LLR_RAM_DEPTH),
      .WIDTH(LLR_RAM_WIDTH)
  ) u_ram_lo (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_lo_rdata),
      .i_we   (ram_lo_we_r),
      .i_waddr(ram_waddr_r),
      .i_wdata(ram_wdata_r)
  );

  cmr_ram_1r1w #(
      .DEPTH(LLR_RAM_DEPTH),
      .WIDTH(LLR_RAM_WIDTH)
  ) u_ram_hi (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_hi_rdata),
      .i_we   (ram_hi_we_r),
      .i_waddr(ram_waddr_r),
      .i_wdata(ram_wdata_r)
  );

  // The next step reads the upper half of a RAM stage while its last words
  // are still being written, and a read in the cycle of a write to the same
  // word returns the old word. We hold the written word and substitute it. The
  // lower half is always written at least a cycle before it is read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fwd_hi_r <= 1'b0;
    else fwd_hi_r <= ram_re && ram_hi_we_r && (ram_waddr_r == ram_raddr);
  end

  always_ff @(posedge i_clk) begin
    fwd_data_r <= ram_wdata_r;
  end

  assign ram_lo_word = ram_lo_rdata;
  assign ram_hi_word = fwd_hi_r ? fwd_data_r : ram_hi_rdata;

  // Flop stages take the PE results at the end of cycle B
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_r <= '0;
      stage2_r <= '0;
      stage3_r <= '0;
    end else if (i_step_b.valid && !i_step_b.capture) begin
      for (int q = 0; q < LMAX; q++) begin
        case (i_step_b.stage)
          4'd2: stage1_r[q] <= i_result[q][1:0];
          4'd3: stage2_r[q] <= i_result[q][3:0];
          4'd4: stage3_r[q] <= i_result[q];
          default: ;
        endcase
      end
    end
  end

  // Read crossbar, cycle B
  assign read_stage = i_step_b.stage;

  always_comb begin
    for (int q = 0; q < LMAX; q++) begin
      logic [SLOT_W-1:0] bank;
      bank = '0;
      for (int st = 0; st < PS_STAGES; st++) begin
        if (read_stage == STAGE_W'(st)) bank = ptr_r[st][q];
      end
      o_lo[q] = '0;
      o_hi[q] = '0;
      if (i_step_b.root) begin
        o_lo[q] = chan_lo;
        o_hi[q] = chan_hi;
      end else begin
        case (i_step_b.stage)
          4'd1: begin
            o_lo[q][0] = stage1_r[bank][0];
            o_hi[q][0] = stage1_r[bank][1];
          end
          4'd2: begin
            o_lo[q][1:0] = stage2_r[bank][1:0];
            o_hi[q][1:0] = stage2_r[bank][3:2];
          end
          4'd3: begin
            o_lo[q][3:0] = stage3_r[bank][3:0];
            o_hi[q][3:0] = stage3_r[bank][7:4];
          end
          default: begin
            o_lo[q] = ram_lo_word[bank*LANES*LLR_W+:LANES*LLR_W];
            o_hi[q] = ram_hi_word[bank*LANES*LLR_W+:LANES*LLR_W];
          end
        endcase
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{i_step_a.is_g, i_step_a.beats, i_step_a.last, i_step_b.is_g, i_step_b.last};

  // Pointers: a node end copies the parent's row, and a written stage becomes
  // the slot's own bank.
  assign own_stage = i_step_a.stage - 4'd1;
  always_comb begin
    ptr_nxt = ptr_r;
    if (i_copy) begin
      for (int st = 0; st < PS_STAGES; st++) begin
        for (int r = 0; r < LMAX; r++) ptr_nxt[st][r] = ptr_r[st][i_copy_origin[r]];
      end
    end
    if (i_step_a.valid && !i_step_a.capture) begin
      for (int st = 0; st < PS_STAGES; st++) begin
        if (own_stage == STAGE_W'(st)) begin
          for (int r = 0; r < LMAX; r++) ptr_nxt[st][r] = SLOT_W'(r);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int st = 0; st < PS_STAGES; st++) begin
        for (int r = 0; r < LMAX; r++) ptr_r[st][r] <= SLOT_W'(r);
      end
    end else begin
      ptr_r <= ptr_nxt;
    end
  end

`ifndef SYNTHESIS
  // Flop stages hold at most eight LLRs, and the RAM takes stages 4 to 8
  a_stage_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_a.valid |-> (i_step_a.stage >= 4'd1) && (i_step_a.stage <= 4'(NLOG_MAX)));
  a_lower_half_written_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ram_re && ram_lo_we_r) |-> (ram_waddr_r != ram_raddr));
  a_no_write_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_lo_we_r && ram_hi_we_r));
`endif

endmodule
