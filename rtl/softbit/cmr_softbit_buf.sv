// Soft-bit buffer: two banks of 10,368 soft bits, one per slot context. The
// input side frames the stream into the open context's bank one beat per
// cycle, and the reader streams a job's soft bits out of either bank at eight
// per cycle. Banks are 1R1W macros holding one beat per word, so writes and
// reads never compete for a port.
module cmr_softbit_buf
  import cmr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Soft-bit stream
    input  logic               i_sb_tvalid,
    output logic               o_sb_tready,
    input  logic [       63:0] i_sb_tdata,
    input  logic [TUSER_W-1:0] i_sb_tuser,
    input  logic               i_sb_tlast,

    // Slot control
    input logic      i_slot_strobe,
    input logic      i_slot_accept,
    input logic      i_open_ctx,
    input slot_seq_t i_strobe_seq,

    // Context status
    output logic [1:0]                 o_frozen,
    output logic [1:0]                 o_short,
    output logic [1:0][BEAT_PTR_W-1:0] o_written,
    output logic                       o_disc_open,
    output logic                       o_disc_drop,

    // Read stream
    input  logic                     i_rd_start,
    input  logic                     i_rd_ctx,
    input  logic   [   SB_IDX_W-1:0] i_rd_first,
    input  e_len_t                   i_rd_count,
    input  logic                     i_rd_cancel,
    output logic                     o_rd_idle,
    output logic                     o_rd_valid,
    input  logic                     i_rd_ready,
    output ch_sb_t [SB_PER_BEAT-1:0] o_rd_data,
    output logic                     o_rd_last
);

  localparam int unsigned BEAT_W = SB_PER_BEAT * CH_W;
  localparam int unsigned WORD_ADDR_W = $clog2(MAX_BEATS);
  localparam int unsigned PTR_W = BEAT_PTR_W;

  logic wr_valid;
  logic wr_ctx;
  logic [WORD_ADDR_W-1:0] wr_addr;
  logic [BEAT_W-1:0] wr_data;
  logic [1:0][PTR_W-1:0] wptr;
  logic bank_re;
  logic bank_ctx;
  logic [WORD_ADDR_W-1:0] bank_raddr;
  logic [1:0][BEAT_W-1:0] bank_rdata;

  cmr_softbit_input u_input (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sb_tvalid  (i_sb_tvalid),
      .o_sb_tready  (o_sb_tready),
      .i_sb_tdata   (i_sb_tdata),
      .i_sb_tuser   (i_sb_tuser),
      .i_sb_tlast   (i_sb_tlast),
      .i_slot_strobe(i_slot_strobe),
      .i_slot_accept(i_slot_accept),
      .i_open_ctx   (i_open_ctx),
      .o_wr_valid   (wr_valid),
      .o_wr_ctx     (wr_ctx),
      .o_wr_addr    (wr_addr),
      .o_wr_data    (wr_data),
      .o_wptr       (wptr),
      .o_frozen     (o_frozen),
      .o_short      (o_short),
      .o_disc_open  (o_disc_open),
      .o_disc_drop  (o_disc_drop)
  );

  // Banks
  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_bank
    cmr_ram_1r1w #(
        .DEPTH(MAX_BEATS),
        .WIDTH(BEAT_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_re   (bank_re && (bank_ctx == 1'(ctx))),
        .i_raddr(bank_raddr),
        .o_rdata(bank_rdata[ctx]),
        .i_we   (wr_valid && (wr_ctx == 1'(ctx))),
        .i_waddr(wr_addr),
        .i_wdata(wr_data)
    );
  end


  cmr_softbit_reader u_reader (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_start  (i_rd_start),
      .i_rd_ctx    (i_rd_ctx),
      .i_rd_first  (i_rd_first),
      .i_rd_count  (i_rd_count),
      .i_rd_cancel (i_rd_cancel),
      .o_rd_idle   (o_rd_idle),
      .o_rd_valid  (o_rd_valid),
      .i_rd_ready  (i_rd_ready),
      .o_rd_data   (o_rd_data),
      .o_rd_last   (o_rd_last),
      .i_wptr      (wptr),
      .i_frozen    (o_frozen),
      .o_bank_re   (bank_re),
      .o_bank_ctx  (bank_ctx),
      .o_bank_addr (bank_raddr),
      .i_bank_rdata(bank_rdata[bank_ctx])
  );

  // Written length of each bank in beats, for the result unit's INCOMPLETE flag
  assign o_written = wptr;

  // The slot tag is counted locally from the strobes
  logic unused_strobe_seq;
  assign unused_strobe_seq = ^i_strobe_seq;

endmodule
