// Simple dual-port RAM, one read and one write port on one clock. Arrays of
// up to 4,096 bits are flops. Larger arrays are tiled from the PDK's 1R1W
// register-file macros, picking the macro that needs the least area for this
// depth and width.
module cmr_ram_1r1w
  import cmr_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

  localparam int unsigned FLOP_BITS_MAX = 4096;

  // Macros in the order of the instances below. fakeregfile_128x64 is left
  // out because its M4 power stripes run 0.048 um from its M4 pins, which the
  // router cannot reach without spacing faults.
  localparam int unsigned NUM_MACROS = 2;
  localparam ram_macro_t MACROS[NUM_MACROS] = '{
      '{depth: 32, width: 46, area: 10214},
      '{depth: 64, width: 64, area: 23408}
  };

  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_area;
    int unsigned area;
    best = 0;
    best_area = '1;
    for (int unsigned m = 0; m < NUM_MACROS; m++) begin
      area = ram_tiled_area(DEPTH, WIDTH, MACROS[m]);
      if (area < best_area) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= i_wdata;
      if (i_re) rdata_r <= mem[i_raddr];
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned TILE_DEPTH = MACROS[MACRO].depth;
    localparam int unsigned TILE_WIDTH = MACROS[MACRO].width;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = ceil_div(DEPTH, TILE_DEPTH);
    localparam int unsigned COLS = ceil_div(WIDTH, TILE_WIDTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_BITS = COLS * TILE_WIDTH;

    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row_r;
    logic [TILE_ADDR_W-1:0] read_offset;
    logic [TILE_ADDR_W-1:0] write_offset;
    logic [ROW_BITS-1:0] wdata_padded;
    logic [(1<<ROW_W)-1:0][ROW_BITS-1:0] row_rdata;
    logic [ROW_BITS-1:0] rdata_padded;

    // Address split
    if (ROWS > 1) begin : g_rows
      assign read_row  = ROW_W'(i_raddr >> TILE_ADDR_W);
      assign write_row = ROW_W'(i_waddr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end
    assign read_offset  = TILE_ADDR_W'(i_raddr);
    assign write_offset = TILE_ADDR_W'(i_waddr);
    assign wdata_padded = ROW_BITS'(i_wdata);

    always_ff @(posedge i_clk) begin
      if (i_re) read_row_r <= read_row;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = i_re && (read_row == ROW_W'(r));
      assign row_we = i_we && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (MACRO == 0) begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (read_offset),
              .rdata_out(tile_rdata),
              .wclk     (i_clk),
              .wen_in   (row_we),
              .waddr_in (write_offset),
              .wdata_in (tile_wdata),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (read_offset),
              .rdata_out(tile_rdata),
              .wclk     (i_clk),
              .wen_in   (row_we),
              .waddr_in (write_offset),
              .wdata_in (tile_wdata),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    // Rows past the array read as zero, so the output mux has no undefined entries
    for (genvar r = ROWS; r < (1 << ROW_W); r++) begin : g_spare_row
      assign row_rdata[r] = '0;
    end

    assign rdata_padded = row_rdata[read_row_r];
    assign o_rdata = rdata_padded[WIDTH-1:0];

    if (ROW_BITS > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_padded[ROW_BITS-1:WIDTH];
    end

  end

  // Parameter checks. Address ranges are checked by the callers, because the
  // wrapper has no reset and cannot tell a stray access before reset.
  if (DEPTH < 2) begin : g_depth_check
    $error("cmr_ram_1r1w: DEPTH must be at least 2");
  end
  if (WIDTH < 1) begin : g_width_check
    $error("cmr_ram_1r1w: WIDTH must be at least 1");
  end

endmodule
