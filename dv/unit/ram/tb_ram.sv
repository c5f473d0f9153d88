// RAM wrapper testbench: random reads and writes on both wrappers at flop and
// macro sizes, checked against a plain array.
module tb_ram_pair #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic        clk,
    input  logic        run,
    output int unsigned errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic re;
  logic we;
  logic [ADDR_W-1:0] raddr;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic en;
  logic we1;
  logic [ADDR_W-1:0] addr1;
  logic [WIDTH-1:0] wdata1;
  logic [WIDTH-1:0] rdata1;

  cmr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_1r1w (
      .i_clk  (clk),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata)
  );

  cmr_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_1p (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we1),
      .i_addr (addr1),
      .i_wdata(wdata1),
      .o_rdata(rdata1)
  );

  logic [WIDTH-1:0] model_1r1w[DEPTH];
  logic [WIDTH-1:0] model_1p  [DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  initial begin
    logic [WIDTH-1:0] want;
    logic [WIDTH-1:0] want1;
    bit check;
    bit check1;
    errors = 0;
    re = 1'b0;
    we = 1'b0;
    en = 1'b0;
    we1 = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    addr1 = '0;
    wdata1 = '0;
    check = 1'b0;
    check1 = 1'b0;
    wait (run);

    // Fill both arrays
    for (int unsigned a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = ADDR_W'(a);
      wdata = random_word();
      model_1r1w[a] = wdata;
      en = 1'b1;
      we1 = 1'b1;
      addr1 = ADDR_W'(a);
      wdata1 = random_word();
      model_1p[a] = wdata1;
    end

    // Random traffic, including reads of the address being written
    for (int i = 0; i < 4000; i++) begin
      @(negedge clk);
      if (check && (rdata !== want)) errors++;
      if (check1 && (rdata1 !== want1)) errors++;
      re = 1'($urandom);
      raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      we = 1'($urandom);
      waddr = ($urandom_range(0, 3) == 0) ? raddr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      check = re;
      if (re) want = model_1r1w[raddr];
      if (we) model_1r1w[waddr] = wdata;
      en = 1'($urandom);
      we1 = 1'($urandom);
      addr1 = ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata1 = random_word();
      // The one-port read data holds until the next read
      if (en && !we1) begin
        want1  = model_1p[addr1];
        check1 = 1'b1;
      end
      if (en && we1) model_1p[addr1] = wdata1;
    end
    @(negedge clk);
    re = 1'b0;
    we = 1'b0;
    en = 1'b0;
    if (errors != 0) $display("DEPTH %0d WIDTH %0d: %0d mismatches", DEPTH, WIDTH, errors);
  end

endmodule

module tb_ram;

  localparam int unsigned WATCHDOG = 100_000;
  localparam int unsigned SIZES = 6;

  logic clk = 1'b0;
  logic run = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors[SIZES];

  // Flops, then macro tilings of several depths and widths
  tb_ram_pair #(64, 64) u_flops (
      .clk(clk),
      .run(run),
      .errors(errors[0])
  );
  tb_ram_pair #(1296, 48) u_softbit_bank (
      .clk(clk),
      .run(run),
      .errors(errors[1])
  );
  tb_ram_pair #(64, 512) u_wide (
      .clk(clk),
      .run(run),
      .errors(errors[2])
  );
  tb_ram_pair #(100, 50) u_odd (
      .clk(clk),
      .run(run),
      .errors(errors[3])
  );
  tb_ram_pair #(600, 70) u_deep (
      .clk(clk),
      .run(run),
      .errors(errors[4])
  );
  tb_ram_pair #(4096, 40) u_large (
      .clk(clk),
      .run(run),
      .errors(errors[5])
  );

  initial begin
    int unsigned total;
    repeat (2) @(negedge clk);
    run = 1'b1;
    repeat (4096 + 4000 + 10) @(negedge clk);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $display("TEST FAILED: %0d read mismatches", total);
      $fatal(1, "TEST FAILED: %0d read mismatches", total);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog expired");
    $fatal(1, "TEST FAILED: watchdog expired");
  end

endmodule
