// Unit testbench of the register file
module tb_regs;
  import cmr_tb_pkg::*;
  import cmr_pkg::*;

  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_SLOT_SEQ = 12'h018;
  localparam logic [11:0] A_ERR_STATUS = 12'h01C;
  localparam logic [11:0] A_COUNT = 12'h020;
  localparam logic [11:0] A_CFG = 12'h040;
  localparam logic [11:0] A_GUARD = 12'h044;
  localparam logic [11:0] A_RNTI0 = 12'h080;
  localparam logic [11:0] A_DESC0 = 12'h100;
  localparam logic [11:0] A_PBCHS = 12'h03C;
  localparam logic [11:0] A_PBCH_CFG = 12'h1C0;
  localparam logic [11:0] A_PBCH_KMASK = 12'h1C4;
  localparam logic [11:0] A_PBCH_KVAL = 12'h1C8;
  localparam logic [11:0] A_PBCH_DESC0 = 12'h1D0;
  localparam logic [11:0] A_UCI_LO0 = 12'h200;
  localparam logic [11:0] A_SCREEN_THR0 = 12'h058;
  localparam logic [11:0] A_SCREEN_THR1 = 12'h05C;
  localparam logic [11:0] A_CAPS = 12'h3F0;
  localparam logic [11:0] A_UCIS = 12'h3F4;
  localparam logic [11:0] ACTIVE = 12'h400;

  localparam logic [31:0] VERSION = 32'h0001_0004;
  localparam logic [31:0] CAPS_PHONE = 32'h0000_0002;
  localparam logic [31:0] CAPS_BASE_STATION = 32'h0000_2003;

  // SC pre-screen: CFG.SCREEN_EN and the thresholds after reset
  localparam logic [31:0] CFG_SCREEN_EN = 32'h0000_1000;
  localparam logic [31:0] THR0_RESET = 32'h4C48_3420;
  localparam logic [31:0] THR1_RESET = 32'h0000_004D;
  localparam logic [31:0] UCI_LO_MASK = 32'h0FFF_0001;
  localparam logic [31:0] UCI_HI_MASK = 32'h07FF_3FFF;

  localparam logic [31:0] COMMIT = 32'h1;
  localparam logic [31:0] CANCEL = 32'h2;
  localparam logic [31:0] ABORT = 32'h4;

  // LIST codes without a list size
  localparam logic [31:0] ILLEGAL_LIST[4] = '{32'h0, 32'h5, 32'h6, 32'h7};

  // Codes from 8 paths that switch once between every two list sizes
  localparam logic [31:0] LIST_WALK[12] = '{1, 4, 2, 3, 2, 4, 3, 4, 1, 2, 1, 3};

  // Strobe or event placement relative to an APB transfer
  localparam int NONE = -1;
  localparam int IN_SETUP = 0;
  localparam int IN_ACCESS = 1;
  localparam int IN_FIRST_ACCESS = 2;

  typedef struct {
    logic [11:0] addr;
    string kind;
    bit err;
    logic [31:0] reset;
    logic [31:0] mask;
  } map_row_t;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic slot_strobe;
  logic slot_accept;
  bank_t active;
  uci_bank_t active_uci;
  gen_t generation;
  logic abort_req;
  logic abort_busy;
  logic [1:0] ctx_busy;
  slot_seq_t slot_seq;
  event_t events;
  logic irq;

  // Outputs of the two builds, which see the same inputs. +uci selects the
  // base-station build as the one that the tests check.
  bit uci_build = 1'b0;
  string suffix;
  logic [31:0] prdata_phone;
  logic pready_phone;
  logic pslverr_phone;
  bank_t active_phone;
  uci_bank_t active_uci_phone;
  gen_t generation_phone;
  logic abort_req_phone;
  logic irq_phone;
  logic [31:0] prdata_station;
  logic pready_station;
  logic pslverr_station;
  bank_t active_station;
  uci_bank_t active_uci_station;
  gen_t generation_station;
  logic abort_req_station;
  logic irq_station;

  assign prdata = uci_build ? prdata_station : prdata_phone;
  assign pready = uci_build ? pready_station : pready_phone;
  assign pslverr = uci_build ? pslverr_station : pslverr_phone;
  assign active = uci_build ? active_station : active_phone;
  assign active_uci = uci_build ? active_uci_station : active_uci_phone;
  assign generation = uci_build ? generation_station : generation_phone;
  assign abort_req = uci_build ? abort_req_station : abort_req_phone;
  assign irq = uci_build ? irq_station : irq_phone;

  map_row_t regmap[$];
  longint unsigned cycle;
  longint unsigned max_cycles;
  int unsigned abort_pulses;
  int unsigned checks;
  string build_dir;
  string test;

  cmr_regs u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata_phone),
      .o_pready     (pready_phone),
      .o_pslverr    (pslverr_phone),
      .i_slot_strobe(slot_strobe),
      .i_slot_accept(slot_accept),
      .o_active     (active_phone),
      .o_active_uci (active_uci_phone),
      .o_generation (generation_phone),
      .o_abort_req  (abort_req_phone),
      .i_abort_busy (abort_busy),
      .i_ctx_busy   (ctx_busy),
      .i_slot_seq   (slot_seq),
      .i_events     (events),
      .o_irq        (irq_phone)
  );

  cmr_regs #(
      .UCI_EN(1'b1)
  ) u_dut_station (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata_station),
      .o_pready     (pready_station),
      .o_pslverr    (pslverr_station),
      .i_slot_strobe(slot_strobe),
      .i_slot_accept(slot_accept),
      .o_active     (active_station),
      .o_active_uci (active_uci_station),
      .o_generation (generation_station),
      .o_abort_req  (abort_req_station),
      .i_abort_busy (abort_busy),
      .i_ctx_busy   (ctx_busy),
      .i_slot_seq   (slot_seq),
      .i_events     (events),
      .o_irq        (irq_station)
  );

  // The phone build has no UCI table
  always @(posedge clk) begin
    if (active_uci_phone !== '0) fail("UCI table of the phone build is not zero");
  end

  // In the tests of the phone build the base-station build must answer
  // exactly alike at every address that both builds map the same way.
  // IRQ_ENABLE differs in bit 6, and CAPS, UCIS and the UCI words differ by
  // design. After a UCI event IRQ_STATUS and the interrupt line may differ too.
  bit compare_builds = 1'b0;
  bit compared_reset = 1'b0;
  bit uci_event_seen = 1'b0;

  function automatic bit differs_by_build(logic [11:0] addr, bit after_uci_event);
    if ((addr[11:2] == 10'h005) || (addr[11:3] == 9'h07E)) return 1'b1;
    if (!addr[11] && (addr[9:8] == 2'b10)) return 1'b1;
    return after_uci_event && (addr[11:2] == 10'h004);
  endfunction

  always @(posedge clk) begin
    if (events.uci) uci_event_seen = 1'b1;
    if (compare_builds && compared_reset) begin
      if (!(psel && differs_by_build(paddr, uci_event_seen))) begin
        if ({pready_phone, pslverr_phone, prdata_phone} !==
            {pready_station, pslverr_station, prdata_station}) begin
          fail($sformatf("the builds answer %h differently", paddr));
        end
      end
      if ({active_phone, generation_phone, abort_req_phone} !==
          {active_station, generation_station, abort_req_station}) begin
        fail("the builds' bank, generation or abort request differ");
      end
      if (!uci_event_seen && (irq_phone !== irq_station))
        fail("the builds' interrupt lines differ");
    end
    if (!rst_n) compared_reset = 1'b1;
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic expect_eq(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got %h, expected %h", what, got, want));
  endtask

  always @(posedge clk) begin
    $display("%0t rst %b psel %b pen %b addr %h pready %b prdata %h err %b", $time, rst_n, psel,
             penable, paddr, pready, prdata, pslverr);
    cycle <= cycle + 1;
    if (cycle > max_cycles) fail("watchdog");
  end

  // Read data is checked from the first reset edge on
  bit reset_edge_seen = 1'b0;

  // ABORT pulses are counted and must come with a completing CTRL write. The
  // testbench drives on falling edges, so the DUT's inputs and outputs are
  // stable at every rising edge.
  always @(posedge clk) begin
    if (rst_n && abort_req) begin
      abort_pulses++;
      if (!(psel && penable && pwrite && pready && (paddr == A_CTRL) && !pslverr)) begin
        fail("o_abort_req outside an ABORT write");
      end
    end
    if (!rst_n && (pready || pslverr || irq || abort_req)) fail("output active in reset");
    if (pslverr && !(psel && penable && pready)) fail("PSLVERR outside a completing access phase");
    if (reset_edge_seen && !(psel && penable && !pwrite && pready) && (prdata !== '0))
      fail("read data outside the last cycle of a read");
    if (!rst_n) reset_edge_seen = 1'b1;
  end

  // APB master, called and returning at a falling edge. The strobe and the
  // events can be placed in the setup or the first access cycle of the
  // transfer. A write must complete without a wait state and a read with one.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     input int strobe_at = NONE, input bit accept = 1'b1, input int event_at = NONE,
                     input event_t event_value = '0);
    int waits;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    slot_strobe = (strobe_at == IN_SETUP);
    slot_accept = (strobe_at == IN_SETUP) && accept;
    events = (event_at == IN_SETUP) ? event_value : '0;
    @(negedge clk);
    penable = 1'b1;
    slot_strobe = (strobe_at == IN_ACCESS);
    slot_accept = (strobe_at == IN_ACCESS) && accept;
    events = (event_at == IN_ACCESS) ? event_value : '0;
    waits = 0;
    forever begin
      #1;
      if (pready) break;
      if (pslverr) fail("PSLVERR in a wait state");
      waits++;
      @(negedge clk);
      slot_strobe = 1'b0;
      slot_accept = 1'b0;
      events = '0;
    end
    expect_eq($sformatf("wait states of a %s at %h", write ? "write" : "read", addr), 64'(waits),
              64'(write ? 0 : 1));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    slot_strobe = 1'b0;
    slot_accept = 1'b0;
    events = '0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, input bit want_err,
                           input int strobe_at = NONE, input bit accept = 1'b1);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, 4'hF, rdata, err, strobe_at, accept);
    expect_eq($sformatf("PSLVERR of write %h to %h", data, addr), 64'(err), 64'(want_err));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    expect_eq($sformatf("PSLVERR of read of %h", addr), 64'(err), 64'(0));
  endtask

  task automatic check_reg(input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    read_reg(addr, data);
    expect_eq($sformatf("read of %h", addr), 64'(data), 64'(want));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic strobe(input bit accept);
    slot_strobe = 1'b1;
    slot_accept = accept;
    @(negedge clk);
    slot_strobe = 1'b0;
    slot_accept = 1'b0;
  endtask

  task automatic pulse(input event_t value);
    events = value;
    @(negedge clk);
    events = '0;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic load_map();
    int fd;
    map_row_t row;
    int unsigned addr;
    int unsigned err;
    string kind;
    fd = $fopen({build_dir, "/cases/regmap", suffix, ".txt"}, "r");
    if (fd == 0) fail("cannot open regmap.txt");
    while ($fscanf(
        fd, "%h %s %d %h %h", addr, kind, err, row.reset, row.mask
    ) == 5) begin
      row.addr = 12'(addr);
      row.kind = kind;
      row.err  = (err != 0);
      regmap.push_back(row);
    end
    $fclose(fd);
    if (regmap.size() != 1024) fail("regmap.txt does not cover every word address");
  endtask

  // Every word address reads its reset value or PSLVERR, unaligned addresses always PSLVERR
  task automatic check_reset_values();
    logic [31:0] data;
    bit err;
    foreach (regmap[i]) begin
      apb(1'b0, regmap[i].addr, '0, 4'h0, data, err);
      expect_eq($sformatf("read error at %h", regmap[i].addr), 64'(err), 64'(regmap[i].err));
      expect_eq($sformatf("reset value at %h", regmap[i].addr), 64'(data),
                64'(regmap[i].err ? 32'h0 : regmap[i].reset));
      if (regmap[i].kind != "none") begin
        apb(1'b0, regmap[i].addr + 12'(1 + $urandom_range(2)), '0, 4'h0, data, err);
        expect_eq("unaligned read error", 64'(err), 64'(1));
        expect_eq("unaligned read data", 64'(data), 64'(0));
      end
    end
    expect_eq("generation at reset", 64'(generation), 64'(0));
    expect_eq("irq at reset", 64'(irq), 64'(0));
  endtask

  // Writes of every kind, each read back at once
  task automatic run_write_cases();
    int fd;
    int unsigned addr;
    int unsigned read_addr;
    logic [31:0] data;
    logic [31:0] rdata;
    logic [31:0] expect_data;
    int unsigned strb;
    int unsigned want_err;
    int unsigned read_err;
    bit err;
    bank_t active_before;
    uci_bank_t active_uci_before;
    active_before = active;
    active_uci_before = active_uci;
    fd = $fopen({build_dir, "/cases/writes", suffix, ".txt"}, "r");
    if (fd == 0) fail("cannot open writes.txt");
    while ($fscanf(
        fd, "%h %h %h %d %h %d %h", addr, data, strb, want_err, read_addr, read_err, expect_data
    ) == 7) begin
      apb(1'b1, 12'(addr), data, 4'(strb), rdata, err);
      expect_eq($sformatf("PSLVERR of write %h to %h strobe %h", data, addr, strb), 64'(err),
                64'(want_err));
      if (err) expect_eq("read data of a refused write", 64'(rdata), 64'(0));
      apb(1'b0, 12'(read_addr), '0, 4'h0, rdata, err);
      expect_eq($sformatf("read error at %h", read_addr), 64'(err), 64'(read_err));
      expect_eq($sformatf("read back %h after write %h to %h", read_addr, data, addr), 64'(rdata),
                64'(expect_data));
    end
    $fclose(fd);
    if (active !== active_before) fail("active bank changed without a commit");
    if (active_uci !== active_uci_before) fail("active UCI table changed without a commit");
    expect_eq("generation without a commit", 64'(generation), 64'(0));
  endtask

  // Bank images, committed and compared on the port and through the active half
  task automatic run_bank_images();
    int fd;
    string tag;
    int unsigned width;
    logic [$bits(bank_t)-1:0] image;
    logic [$bits(uci_bank_t)-1:0] uci_image;
    int unsigned addr;
    logic [31:0] data;
    int unsigned written[$];
    logic [31:0] values[$];
    int images;
    gen_t gen_before;
    fd = $fopen({build_dir, "/cases/banks", suffix, ".txt"}, "r");
    if (fd == 0) fail("cannot open banks.txt");
    images = 0;
    while ($fscanf(
        fd, "%s", tag
    ) == 1) begin
      if (tag == "B") begin
        void'($fscanf(fd, "%d %h", width, image));
        if (width != $bits(bank_t)) fail("bank image width does not match bank_t");
        uci_image = '0;
        written.delete();
        values.delete();
      end else if (tag == "U") begin
        void'($fscanf(fd, "%d %h", width, uci_image));
        if (width != $bits(uci_bank_t)) fail("UCI image width does not match uci_bank_t");
      end else if (tag == "E") begin
        gen_before = generation;
        write_reg(A_CTRL, COMMIT, 1'b0);
        idle($urandom_range(3));
        strobe(1'b1);
        expect_eq("generation after commit", 64'(generation), 64'(gen_before + 1'b1));
        if (active !== bank_t'(image)) fail($sformatf("o_active differs from image %0d", images));
        if (active_uci !== uci_bank_t'(uci_image)) begin
          fail($sformatf("o_active_uci differs from image %0d", images));
        end
        foreach (written[i]) check_reg(12'(written[i]) + ACTIVE, values[i]);
        images++;
      end else begin
        void'($sscanf(tag, "%h", addr));
        void'($fscanf(fd, "%h", data));
        write_reg(12'(addr), data, 1'b0);
        written.push_back(addr);
        values.push_back(data);
      end
    end
    $fclose(fd);
    if (images == 0) fail("no bank images");
  endtask

  // Commit, cancel and strobe in every order of the same-cycle table
  task automatic run_commit();
    logic [31:0] data;
    bit err;

    // Commit well before an accepted strobe, nothing at an unaccepted one
    write_reg(A_GUARD, 32'h1111, 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    check_reg(A_STATUS, 32'h0000_0001);
    strobe(1'b0);
    check_reg(A_STATUS, 32'h0000_0001);
    check_reg(A_GUARD + ACTIVE, 32'h800);
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0001_0000);
    check_reg(A_GUARD + ACTIVE, 32'h1111);
    expect_eq("active guard", 64'(active.glob.deadline_guard), 64'(16'h1111));
    check_reg(A_IRQ_STATUS, 32'h4);
    write_reg(A_IRQ_STATUS, 32'h4, 1'b0);
    check_reg(A_IRQ_STATUS, 32'h0);

    // Commit in the cycle just before the strobe
    write_reg(A_GUARD, 32'h2222, 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0002_0000);
    check_reg(A_GUARD + ACTIVE, 32'h2222);

    // Commit in a strobe cycle with none pending waits for the next strobe
    write_reg(A_GUARD, 32'h3333, 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0, IN_ACCESS);
    check_reg(A_STATUS, 32'h0002_0001);
    check_reg(A_GUARD + ACTIVE, 32'h2222);
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0003_0000);
    check_reg(A_GUARD + ACTIVE, 32'h3333);

    // Commit in the cycle after a strobe waits for the next one
    write_reg(A_GUARD, 32'h3434, 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0, IN_SETUP);
    check_reg(A_STATUS, 32'h0003_0001);

    // Commit written in the cycle of an applying strobe is applied and pends again
    write_reg(A_CTRL, COMMIT, 1'b0, IN_ACCESS);
    check_reg(A_STATUS, 32'h0004_0001);
    check_reg(A_GUARD + ACTIVE, 32'h3434);

    // Cancel in the cycle of an applying strobe has no effect
    write_reg(A_CTRL, CANCEL, 1'b0, IN_ACCESS);
    check_reg(A_STATUS, 32'h0005_0000);

    // Shadow writes refused while pending, also in the applying strobe cycle
    write_reg(A_GUARD, 32'h4444, 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_GUARD, 32'h5555, 1'b1);
    write_reg(A_RNTI0, 32'h5555, 1'b1);
    write_reg(A_DESC0, 32'h0101_0001, 1'b1);
    write_reg(A_GUARD, 32'h6666, 1'b1, IN_ACCESS);
    check_reg(A_STATUS, 32'h0006_0000);
    check_reg(A_GUARD, 32'h4444);
    check_reg(A_GUARD + ACTIVE, 32'h4444);

    // Shadow write in a strobe cycle with none pending is written and waits
    write_reg(A_GUARD, 32'h7777, 1'b0, IN_ACCESS);
    check_reg(A_GUARD, 32'h7777);
    check_reg(A_GUARD + ACTIVE, 32'h4444);
    check_reg(A_STATUS, 32'h0006_0000);

    // Cancel lets firmware edit again
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_GUARD, 32'h8888, 1'b1);
    write_reg(A_CTRL, CANCEL, 1'b0);
    check_reg(A_STATUS, 32'h0006_0000);
    write_reg(A_GUARD, 32'h8888, 1'b0);
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0006_0000);
    check_reg(A_GUARD + ACTIVE, 32'h4444);

    // COMMIT and CANCEL in one write is refused, with ABORT ignored too
    write_reg(A_CTRL, COMMIT | CANCEL | ABORT, 1'b1);
    check_reg(A_STATUS, 32'h0006_0000);
    if (abort_pulses != 0) fail("refused write pulsed o_abort_req");

    // A commit left pending by an unaccepted strobe in its access cycle
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_ID, 32'h0, 1'b1, IN_ACCESS, 1'b0);
    check_reg(A_STATUS, 32'h0006_0001);
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0007_0000);
    check_reg(A_GUARD + ACTIVE, 32'h8888);

    // Generation wraps at 16 bits
    for (int i = 0; i < 65536 - 7; i++) begin
      write_reg(A_CTRL, COMMIT, 1'b0, IN_ACCESS);
    end
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0000_0000);
    apb(1'b0, A_IRQ_STATUS, '0, 4'h0, data, err);
    expect_eq("commit interrupt", 64'(data & 32'h4), 64'(32'h4));
  endtask

  // ABORT pulse, abort and context status
  task automatic run_abort();
    write_reg(A_CTRL, ABORT, 1'b0);
    expect_eq("abort pulses", 64'(abort_pulses), 64'(1));
    write_reg(A_CTRL, ABORT | COMMIT, 1'b0, IN_ACCESS);
    expect_eq("abort pulses", 64'(abort_pulses), 64'(2));
    check_reg(A_STATUS, 32'h0000_0001);
    write_reg(A_CTRL, ABORT | COMMIT | CANCEL, 1'b1);
    expect_eq("abort pulses", 64'(abort_pulses), 64'(2));
    apb_refused_strobe_abort();
    abort_busy = 1'b1;
    ctx_busy   = 2'b10;
    slot_seq   = 16'hBEEF;
    idle(1);
    check_reg(A_STATUS, 32'h0000_000B);
    check_reg(A_SLOT_SEQ, 32'h0000_BEEF);
    ctx_busy   = 2'b01;
    abort_busy = 1'b0;
    idle(1);
    check_reg(A_STATUS, 32'h0000_0005);
    pulse('{abort_done: 1'b1, default: 1'b0});
    check_reg(A_IRQ_STATUS, 32'h8);
  endtask

  task automatic apb_refused_strobe_abort();
    logic [31:0] rdata;
    bit err;
    apb(1'b1, A_CTRL, ABORT, 4'h7, rdata, err);
    expect_eq("ABORT with a partial strobe refused", 64'(err), 64'(1));
    expect_eq("abort pulses", 64'(abort_pulses), 64'(2));
  endtask

  // Interrupt bits, W1C with set-wins, counters and the interrupt line
  task automatic run_irq();
    event_t ev;
    logic [31:0] data;
    bit err;

    // Each event sets its bits and counts
    ev = '{summary: 1'b1, default: 1'b0};
    pulse(ev);
    check_reg(A_IRQ_STATUS, 32'h01);
    ev = '{dci: 1'b1, record: 1'b1, default: 1'b0};
    repeat (3) pulse(ev);
    check_reg(A_IRQ_STATUS, 32'h03);
    ev = '{err_beats: 1'b1, default: 1'b0};
    repeat (5) pulse(ev);
    check_reg(A_IRQ_STATUS, 32'h13);
    check_reg(A_ERR_STATUS, 32'h1);
    ev = '{err_skip: 1'b1, default: 1'b0};
    repeat (2) pulse(ev);
    ev = '{slot_drop: 1'b1, default: 1'b0};
    repeat (4) pulse(ev);
    ev = '{err_deadline: 1'b1, default: 1'b0};
    repeat (6) pulse(ev);
    ev = '{slot_open: 1'b1, default: 1'b0};
    repeat (7) pulse(ev);
    ev = '{err_overrun: 1'b1, default: 1'b0};
    pulse(ev);
    check_reg(A_ERR_STATUS, 32'hF);
    check_reg(A_COUNT + 12'h00, 7);
    check_reg(A_COUNT + 12'h04, 4);
    check_reg(A_COUNT + 12'h08, 3);
    check_reg(A_COUNT + 12'h0C, 3);
    check_reg(A_COUNT + 12'h10, 5);
    check_reg(A_COUNT + 12'h14, 2);
    check_reg(A_COUNT + 12'h18, 6);

    // The line follows status AND enable
    expect_eq("irq with no enable", 64'(irq), 64'(0));
    write_reg(A_IRQ_ENABLE, 32'hFFFF_FFC4, 1'b0);
    check_reg(A_IRQ_ENABLE, 32'h04);
    expect_eq("irq with commit enabled only", 64'(irq), 64'(0));
    write_reg(A_IRQ_ENABLE, 32'h02, 1'b0);
    expect_eq("irq with dci enabled", 64'(irq), 64'(1));

    // W1C clears, and an event in the access cycle wins over the clear of its own set bit
    ev = '{dci: 1'b1, default: 1'b0};
    apb(1'b1, A_IRQ_STATUS, 32'h13, 4'hF, data, err, NONE, 1'b1, IN_ACCESS, ev);
    expect_eq("W1C error", 64'(err), 64'(0));
    check_reg(A_IRQ_STATUS, 32'h02);
    expect_eq("irq after set-wins", 64'(irq), 64'(1));
    write_reg(A_IRQ_STATUS, 32'h02, 1'b0);
    expect_eq("irq after clear", 64'(irq), 64'(0));
    check_reg(A_IRQ_STATUS, 32'h00);
    ev = '{err_skip: 1'b1, default: 1'b0};
    apb(1'b1, A_ERR_STATUS, 32'hF, 4'hF, data, err, NONE, 1'b1, IN_ACCESS, ev);
    check_reg(A_ERR_STATUS, 32'h2);
    check_reg(A_IRQ_STATUS, 32'h10);

    // An event in the setup cycle is cleared by the write
    ev = '{summary: 1'b1, default: 1'b0};
    apb(1'b1, A_IRQ_STATUS, 32'h1F, 4'hF, data, err, NONE, 1'b1, IN_SETUP, ev);
    check_reg(A_IRQ_STATUS, 32'h00);
    write_reg(A_ERR_STATUS, 32'hF, 1'b0);
    check_reg(A_ERR_STATUS, 32'h0);
    expect_eq("irq when clear", 64'(irq), 64'(0));

    // The line rises one cycle after the event that sets an enabled bit
    write_reg(A_IRQ_ENABLE, 32'h01, 1'b0);
    events = '{summary: 1'b1, default: 1'b0};
    #1;
    expect_eq("irq in the event cycle", 64'(irq), 64'(0));
    @(negedge clk);
    events = '0;
    expect_eq("irq one cycle after the event", 64'(irq), 64'(1));

    // Counters wrap at 32 bits, counted here only up to a few
    check_reg(A_COUNT + 12'h14, 3);
  endtask

  // Access phase of a transfer from its first cycle on: a read gets exactly one
  // wait state. Returns at the falling edge after the completing cycle.
  task automatic access_phase(input string what, output bit err);
    #1;
    if (!pwrite) begin
      if (pready || pslverr) fail({"no wait state on the read of ", what});
      @(negedge clk);
      slot_strobe = 1'b0;
      slot_accept = 1'b0;
      #1;
    end
    if (!pready) fail({"more wait states than expected in ", what});
    err = pslverr;
    @(negedge clk);
  endtask

  // Two transfers back to back: the second setup phase follows the cycle in
  // which the first completes. The strobe is placed in the first transfer's
  // first access cycle or in the second transfer's setup or first access cycle.
  task automatic apb_pair(
      input bit first_write, input logic [11:0] first_addr, input logic [31:0] first_data,
      input bit second_write, input logic [11:0] second_addr, input logic [31:0] second_data,
      input int strobe_at, input bit accept, output bit first_err, output bit second_err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = first_write;
    paddr = first_addr;
    pwdata = first_data;
    pstrb = first_write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    slot_strobe = (strobe_at == IN_FIRST_ACCESS);
    slot_accept = (strobe_at == IN_FIRST_ACCESS) && accept;
    access_phase("first of two transfers", first_err);
    penable = 1'b0;
    pwrite = second_write;
    paddr = second_addr;
    pwdata = second_data;
    pstrb = second_write ? 4'hF : 4'h0;
    slot_strobe = (strobe_at == IN_SETUP);
    slot_accept = (strobe_at == IN_SETUP) && accept;
    #1;
    if (pslverr) fail("PSLVERR in a setup phase");
    @(negedge clk);
    penable = 1'b1;
    slot_strobe = (strobe_at == IN_ACCESS);
    slot_accept = (strobe_at == IN_ACCESS) && accept;
    access_phase("second of two transfers", second_err);
    psel = 1'b0;
    penable = 1'b0;
    slot_strobe = 1'b0;
    slot_accept = 1'b0;
  endtask

  task automatic check_pair(input string what, input bit first_write, input logic [11:0] first_addr,
                            input logic [31:0] first_data, input bit second_write,
                            input logic [11:0] second_addr, input logic [31:0] second_data,
                            input int strobe_at, input bit want_first, input bit want_second);
    bit first_err;
    bit second_err;
    apb_pair(first_write, first_addr, first_data, second_write, second_addr, second_data, strobe_at,
             1'b1, first_err, second_err);
    expect_eq({what, ", first PSLVERR"}, 64'(first_err), 64'(want_first));
    expect_eq({what, ", second PSLVERR"}, 64'(second_err), 64'(want_second));
  endtask

  // A write held through reset, decided again in the first cycle after reset
  task automatic held_write(input logic [11:0] addr, input logic [31:0] data, input bit want_err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (pready || pslverr) fail("held write answered in the first cycle after reset");
    @(negedge clk);
    #1;
    if (!pready) fail("held write not served in the second cycle after reset");
    expect_eq($sformatf("PSLVERR of write %h to %h held through reset", data, addr), 64'(pslverr),
              64'(want_err));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // PSLVERR is decided from COMMIT_PENDING as it stands in the setup cycle
  task automatic run_refusal_timing();
    logic [31:0] data;
    bit err;

    // Shadow write set up in the cycle of an applying strobe is refused
    write_reg(A_GUARD, 32'h0A01, 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_GUARD, 32'h0B02, 1'b1, IN_SETUP);
    check_reg(A_STATUS, 32'h0001_0000);
    check_reg(A_GUARD, 32'h0A01);
    check_reg(A_GUARD + ACTIVE, 32'h0A01);

    // and so is one whose access phase is that cycle
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_GUARD, 32'h0C03, 1'b1, IN_ACCESS);
    check_reg(A_STATUS, 32'h0002_0000);
    check_reg(A_GUARD, 32'h0A01);

    // The first write set up after the applying strobe is taken
    write_reg(A_CTRL, COMMIT, 1'b0);
    strobe(1'b1);
    write_reg(A_GUARD, 32'h0D04, 1'b0);
    check_reg(A_STATUS, 32'h0003_0000);
    check_reg(A_GUARD, 32'h0D04);
    check_reg(A_GUARD + ACTIVE, 32'h0A01);

    // A strobe that drops its slot leaves the commit pending and the write refused
    write_reg(A_CTRL, COMMIT, 1'b0);
    apb(1'b1, A_RNTI0, 32'h1234, 4'hF, data, err, IN_SETUP, 1'b0);
    expect_eq("shadow write set up in an unaccepted strobe cycle", 64'(err), 64'(1));
    check_reg(A_STATUS, 32'h0003_0001);
    check_reg(A_RNTI0, 32'h0);
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0004_0000);

    // Back to back after COMMIT: refused, also when the setup cycle applies it
    check_pair("shadow write right after COMMIT", 1'b1, A_CTRL, COMMIT, 1'b1, A_GUARD, 32'h0E05,
               NONE, 1'b0, 1'b1);
    check_reg(A_STATUS, 32'h0004_0001);
    check_reg(A_GUARD, 32'h0D04);
    write_reg(A_CTRL, CANCEL, 1'b0);
    check_pair("shadow write right after COMMIT, applying strobe in its setup", 1'b1, A_CTRL,
               COMMIT, 1'b1, A_GUARD, 32'h0F06, IN_SETUP, 1'b0, 1'b1);
    check_reg(A_STATUS, 32'h0005_0000);
    check_reg(A_GUARD, 32'h0D04);
    check_reg(A_GUARD + ACTIVE, 32'h0D04);

    // Back to back after CANCEL: taken, also when the CANCEL met an applying strobe
    write_reg(A_CTRL, COMMIT, 1'b0);
    check_pair("shadow write right after CANCEL", 1'b1, A_CTRL, CANCEL, 1'b1, A_GUARD, 32'h1007,
               NONE, 1'b0, 1'b0);
    check_reg(A_STATUS, 32'h0005_0000);
    check_reg(A_GUARD, 32'h1007);
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_CTRL, CANCEL, 1'b0, IN_ACCESS);
    check_reg(A_STATUS, 32'h0006_0000);
    check_reg(A_GUARD + ACTIVE, 32'h1007);
    write_reg(A_CTRL, COMMIT, 1'b0);
    check_pair("shadow write right after CANCEL in an applying strobe cycle", 1'b1, A_CTRL, CANCEL,
               1'b1, A_GUARD, 32'h1108, IN_FIRST_ACCESS, 1'b0, 1'b0);
    check_reg(A_STATUS, 32'h0007_0000);
    check_reg(A_GUARD, 32'h1108);

    // A refusal ends with its own access phase
    check_pair("refused, then a legal write", 1'b1, A_ID, 32'h0, 1'b1, A_GUARD, 32'h1209, NONE,
               1'b1, 1'b0);
    check_pair("legal write, then a refused one", 1'b1, A_GUARD, 32'h130A, 1'b1, A_ID, 32'h0, NONE,
               1'b0, 1'b1);
    check_pair("refused read, then a read", 1'b0, A_ID + 12'h2, 32'h0, 1'b0, A_ID, 32'h0, NONE,
               1'b1, 1'b0);
    check_reg(A_GUARD, 32'h130A);

    // Writes held through reset are decided from the reset state
    write_reg(A_CTRL, COMMIT, 1'b0);
    held_write(A_GUARD, 32'h140B, 1'b0);
    check_reg(A_STATUS, 32'h0);
    check_reg(A_GUARD, 32'h140B);
    held_write(A_ID, 32'h0, 1'b1);
    held_write(A_DESC0, 32'h0000_7001, 1'b1);
    check_reg(A_DESC0, 32'h0);
    held_write(A_CTRL, COMMIT | CANCEL, 1'b1);
    check_reg(A_STATUS, 32'h0);
    held_write(A_CTRL, COMMIT, 1'b0);
    check_reg(A_STATUS, 32'h1);
    check_reg(A_GUARD, 32'h800);

    // Writes set up in the first cycle after reset, with a commit pending before it
    do_reset(1);
    write_reg(A_GUARD, 32'h150C, 1'b0);
    check_reg(A_GUARD, 32'h150C);
    write_reg(A_CTRL, COMMIT, 1'b0);
    do_reset(2);
    write_reg(A_ID, 32'h0, 1'b1);
    write_reg(A_GUARD, 32'h160D, 1'b0);
    check_reg(A_STATUS, 32'h0);
    check_reg(A_GUARD, 32'h160D);
  endtask

  // One read with event pulses in the cycle before its setup phase, in the setup
  // phase, in the wait state and in the cycle in which it completes
  task automatic read_around(input logic [11:0] addr, input event_t earlier, input event_t in_setup,
                             input event_t in_wait, input event_t in_last,
                             output logic [31:0] data);
    events = earlier;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    pstrb = 4'h0;
    events = in_setup;
    @(negedge clk);
    penable = 1'b1;
    events  = in_wait;
    #1;
    if (pready) fail("no wait state on a read");
    @(negedge clk);
    events = in_last;
    #1;
    if (!pready) fail("second wait state on a read");
    data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    events = '0;
  endtask

  task automatic check_around(input string what, input logic [11:0] addr, input event_t earlier,
                              input event_t in_setup, input event_t in_wait, input event_t in_last,
                              input logic [31:0] want);
    logic [31:0] data;
    read_around(addr, earlier, in_setup, in_wait, in_last, data);
    expect_eq(what, 64'(data), 64'(want));
  endtask

  // A read returns the registers as they stand in its wait state
  task automatic run_read_timing();
    event_t none;
    event_t summary;
    event_t dci;
    event_t done;
    event_t pbch;
    event_t record;
    logic [31:0] data;
    bit err;
    none = '0;
    summary = '{summary: 1'b1, default: 1'b0};
    dci = '{dci: 1'b1, default: 1'b0};
    done = '{abort_done: 1'b1, default: 1'b0};
    pbch = '{pbch: 1'b1, default: 1'b0};
    record = '{record: 1'b1, default: 1'b0};

    // Status bits: events up to the setup phase are seen, later ones are not
    check_around("IRQ_STATUS, event before setup", A_IRQ_STATUS, summary, none, none, none, 32'h01);
    check_around("IRQ_STATUS, event in setup", A_IRQ_STATUS, none, dci, none, none, 32'h03);
    check_around("IRQ_STATUS, event in wait", A_IRQ_STATUS, none, none, done, none, 32'h03);
    check_reg(A_IRQ_STATUS, 32'h0B);
    check_around("IRQ_STATUS, event in last cycle", A_IRQ_STATUS, none, none, none, pbch, 32'h0B);
    check_reg(A_IRQ_STATUS, 32'h2B);

    // Counters step one cycle later than status bits
    check_around("RECORDS, event before setup", A_COUNT + 12'h08, record, none, none, none, 32'd1);
    check_around("RECORDS, event in setup", A_COUNT + 12'h08, none, record, none, none, 32'd1);
    check_reg(A_COUNT + 12'h08, 32'd2);
    check_around("RECORDS, event in wait", A_COUNT + 12'h08, none, none, record, none, 32'd2);
    check_around("RECORDS, event in last cycle", A_COUNT + 12'h08, none, none, none, record, 32'd3);
    check_reg(A_COUNT + 12'h08, 32'd4);

    // A commit applied in the setup phase or the wait state of a STATUS read
    write_reg(A_CTRL, COMMIT, 1'b0);
    apb(1'b0, A_STATUS, '0, 4'h0, data, err, IN_SETUP);
    expect_eq("STATUS, commit applied in setup", 64'(data), 64'(32'h0001_0000));
    check_reg(A_STATUS, 32'h0001_0000);
    write_reg(A_CTRL, COMMIT, 1'b0);
    apb(1'b0, A_STATUS, '0, 4'h0, data, err, IN_ACCESS);
    expect_eq("STATUS, commit applied in wait", 64'(data), 64'(32'h0001_0001));
    check_reg(A_STATUS, 32'h0002_0000);

    // Inputs of STATUS and SLOT_SEQ are taken in the wait state
    ctx_busy = 2'b01;
    slot_seq = 16'h0011;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_STATUS;
    @(negedge clk);
    penable = 1'b1;
    ctx_busy = 2'b10;
    abort_busy = 1'b1;
    @(negedge clk);
    ctx_busy   = 2'b01;
    abort_busy = 1'b0;
    #1;
    expect_eq("STATUS, inputs changed in wait", 64'(prdata), 64'(32'h0002_000A));
    @(negedge clk);
    penable = 1'b0;
    paddr   = A_SLOT_SEQ;
    @(negedge clk);
    penable  = 1'b1;
    slot_seq = 16'h0012;
    @(negedge clk);
    slot_seq = 16'h0013;
    #1;
    expect_eq("SLOT_SEQ, changed in wait", 64'(prdata), 64'(32'h0000_0012));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check_reg(A_STATUS, 32'h0002_0004);
    check_reg(A_SLOT_SEQ, 32'h0000_0013);
    ctx_busy = 2'b00;

    // Back to back: a W1C write then a read of the same register, and the reverse
    write_reg(A_IRQ_STATUS, 32'h21, 1'b0);
    check_reg(A_IRQ_STATUS, 32'h0E);
    check_reg(A_IRQ_STATUS, 32'h0E);
    write_reg(A_IRQ_STATUS, 32'h0E, 1'b0);
    check_reg(A_IRQ_STATUS, 32'h00);

    // A W1C write whose access phase has an event, then a read at once
    apb(1'b1, A_IRQ_STATUS, 32'h1F, 4'hF, data, err, NONE, 1'b1, IN_ACCESS, summary);
    check_reg(A_IRQ_STATUS, 32'h01);

    // A W1C write, then at once a read with an event in its setup phase
    write_reg(A_IRQ_STATUS, 32'h01, 1'b0);
    apb(1'b0, A_IRQ_STATUS, '0, 4'h0, data, err, NONE, 1'b1, IN_SETUP, dci);
    expect_eq("IRQ_STATUS after a W1C, event in setup", 64'(data), 64'(32'h02));
    write_reg(A_IRQ_STATUS, 32'h02, 1'b0);
    check_reg(A_IRQ_STATUS, 32'h00);

    // A read, then at once a write of the same register
    apb(1'b0, A_GUARD, '0, 4'h0, data, err);
    write_reg(A_GUARD, 32'h0F0F, 1'b0);
    expect_eq("DEADLINE_GUARD read before a write", 64'(data), 64'(32'h800));
    check_reg(A_GUARD, 32'h0F0F);
    write_reg(A_GUARD, 32'h800, 1'b0);

    // Back-to-back reads of different registers
    check_reg(A_ID, 32'h434D_5253);
    check_reg(A_GUARD, 32'h800);
    check_reg(A_ID + 12'h004, VERSION);
    check_reg(A_GUARD + ACTIVE, 32'h800);
  endtask

  // Generated read timing: an event, a strobe or an input change placed from
  // two cycles before a read's setup phase to the cycle in which it completes,
  // and whether the read sees it. The next read must always see it.
  task automatic run_read_sweep();
    int fd;
    string source;
    int offset;
    int seen;
    int rows;
    logic [11:0] addr;
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    event_t pulse_value;
    bit strobe_pulse;
    fd = $fopen({build_dir, "/cases/read_timing", suffix, ".txt"}, "r");
    if (fd == 0) fail("cannot open read_timing.txt");
    rows = 0;
    while ($fscanf(
        fd, "%s %d %d", source, offset, seen
    ) == 3) begin
      pulse_value = '0;
      strobe_pulse = 1'b0;
      ctx_busy = 2'b00;
      slot_seq = 16'h0100;
      case (source)
        "irq": begin
          addr = A_IRQ_STATUS;
          pulse_value.summary = 1'b1;
          write_reg(A_IRQ_STATUS, 32'h3F, 1'b0);
        end
        "err": begin
          addr = A_ERR_STATUS;
          pulse_value.err_deadline = 1'b1;
          write_reg(A_ERR_STATUS, 32'hF, 1'b0);
        end
        "count": begin
          addr = A_COUNT + 12'h0C;
          pulse_value.dci = 1'b1;
        end
        "commit": begin
          addr = A_STATUS;
          strobe_pulse = 1'b1;
          write_reg(A_CTRL, COMMIT, 1'b0);
        end
        "busy":  addr = A_STATUS;
        "seq":   addr = A_SLOT_SEQ;
        "uci_irq": begin
          addr = A_IRQ_STATUS;
          pulse_value.uci = 1'b1;
          write_reg(A_IRQ_STATUS, 32'h7F, 1'b0);
        end
        "ucis": begin
          addr = A_UCIS;
          pulse_value.uci = 1'b1;
        end
        "uci_commit": begin
          // A new START in descriptor 5 for every row, seen through its active copy
          addr = A_UCI_LO0 + 12'h028 + ACTIVE;
          strobe_pulse = 1'b1;
          write_reg(A_UCI_LO0 + 12'h028, {4'h0, 12'(rows + 1), 15'h0, 1'b1}, 1'b0);
          write_reg(A_CTRL, COMMIT, 1'b0);
        end
        default: fail({"read_timing.txt: unknown source ", source});
      endcase
      idle(3);
      read_reg(addr, old_value);

      // Cycles -2 and -1 idle, 0 setup, 1 wait state, 2 completing
      for (int k = -2; k <= 2; k++) begin
        events = (k == offset) ? pulse_value : '0;
        slot_strobe = (k == offset) && strobe_pulse;
        slot_accept = (k == offset) && strobe_pulse;
        if (k == offset && source == "busy") ctx_busy = 2'b11;
        if (k == offset && source == "seq") slot_seq = 16'h0101;
        psel = (k >= 0);
        penable = (k >= 1);
        pwrite = 1'b0;
        paddr = addr;
        #1;
        if (pready != (k != 1)) fail("o_pready out of step with the read");
        if (k == 2) data = prdata;
        @(negedge clk);
      end
      psel = 1'b0;
      penable = 1'b0;
      events = '0;
      slot_strobe = 1'b0;
      slot_accept = 1'b0;
      idle(2);
      read_reg(addr, new_value);
      if (old_value == new_value)
        fail($sformatf("read_timing: %s at %0d changed nothing", source, offset));
      expect_eq($sformatf("read with %s at %0d", source, offset), 64'(data),
                64'(seen ? new_value : old_value));
      rows++;
    end
    $fclose(fd);
    if (rows == 0) fail("no read timing rows");
  endtask

  // A read held through reset is served in the third cycle after it, with the
  // values of the second cycle after reset
  task automatic run_read_reset();
    event_t first_cycle;
    first_cycle = '{summary: 1'b1, record: 1'b1, default: 1'b0};
    for (int round = 0; round < 4; round++) begin
      pulse(first_cycle);
      write_reg(A_GUARD, 32'h0123, 1'b0);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      case (round)
        0: paddr = A_IRQ_STATUS;
        1: paddr = A_GUARD;
        2: paddr = A_ID;
        default: paddr = A_COUNT + 12'h08;
      endcase
      @(negedge clk);
      penable = 1'b1;
      rst_n   = 1'b0;
      repeat (2) @(negedge clk);
      rst_n  = 1'b1;
      events = first_cycle;
      #1;
      if (pready) fail("pready in the first cycle after reset");
      @(negedge clk);
      events = '0;
      #1;
      if (pready || pslverr) fail("held read answered in the second cycle after reset");
      @(negedge clk);
      #1;
      if (!pready || pslverr) fail("held read not served in the third cycle after reset");
      case (round)
        0: expect_eq("IRQ_STATUS held through reset", 64'(prdata), 64'(32'h01));
        1: expect_eq("DEADLINE_GUARD held through reset", 64'(prdata), 64'(32'h800));
        2: expect_eq("ID held through reset", 64'(prdata), 64'(32'h434D_5253));
        default: expect_eq("RECORDS held through reset", 64'(prdata), 64'(0));
      endcase
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      check_reg(A_IRQ_STATUS, 32'h01);
      check_reg(A_COUNT + 12'h08, 32'h01);
      write_reg(A_IRQ_STATUS, 32'h01, 1'b0);
    end

    // Setup phase in the first cycle after reset, with events in that cycle
    for (int round = 0; round < 2; round++) begin
      do_reset(2);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = (round == 0) ? A_IRQ_STATUS : A_COUNT + 12'h08;
      events = first_cycle;
      #1;
      if (pready) fail("pready in the first cycle after reset");
      @(negedge clk);
      penable = 1'b1;
      events  = '0;
      #1;
      if (pready) fail("no wait state on a read set up right after reset");
      @(negedge clk);
      #1;
      if (!pready || pslverr) fail("read set up right after reset not served");
      expect_eq(
          round == 0 ? "IRQ_STATUS read set up right after reset" :
                "RECORDS read set up right after reset",
          64'(prdata), 64'(round == 0 ? 32'h01 : 0));
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      check_reg(A_IRQ_STATUS, 32'h01);
      check_reg(A_COUNT + 12'h08, 32'h01);
    end
  endtask

  // A transfer whose setup phase is the first cycle after reset
  task automatic run_first_access();
    logic [31:0] data;
    bit err;
    write_reg(A_GUARD, 32'h1234, 1'b0);
    do_reset(3);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_ID;
    #1;
    expect_eq("pready in the first cycle after reset", 64'(pready), 64'(0));
    @(negedge clk);
    penable = 1'b1;
    #1;
    expect_eq("pready in the wait state", 64'(pready), 64'(0));
    expect_eq("read data in the wait state", 64'(prdata), 64'(0));
    @(negedge clk);
    #1;
    expect_eq("pready in the completing cycle", 64'(pready), 64'(1));
    expect_eq("ID in the first access", 64'(prdata), 64'(32'h434D_5253));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check_reg(A_GUARD, 32'h800);

    // Again with a write, which has no wait state
    do_reset(2);
    apb(1'b1, A_GUARD, 32'h4321, 4'hF, data, err);
    expect_eq("first write error", 64'(err), 64'(0));
    check_reg(A_GUARD, 32'h4321);

    // And with a refused read, PSLVERR only in its completing cycle
    do_reset(2);
    apb(1'b0, A_ID + 12'h1, '0, 4'h0, data, err);
    expect_eq("first read of an unaligned address, error", 64'(err), 64'(1));
    expect_eq("first read of an unaligned address, data", 64'(data), 64'(0));
    check_reg(A_GUARD, 32'h800);
  endtask

  // Reset in mid-traffic, with a transfer waiting through it
  task automatic run_reset_mid_traffic();
    logic [31:0] data;
    bit err;
    event_t ev;
    for (int round = 0; round < 20; round++) begin
      for (int i = 0; i < 10 + $urandom_range(30); i++) begin
        ev = event_t'($urandom);
        case ($urandom_range(
            3
        ))
          0: apb(1'b1, A_GUARD + 12'(4 * $urandom_range(2)), $urandom, 4'hF, data, err);
          1: apb(1'b1, A_CTRL, COMMIT, 4'hF, data, err, $urandom_range(1), 1'b1);
          2: apb(1'b1, A_IRQ_ENABLE, $urandom, 4'hF, data, err, NONE, 1'b1, IN_ACCESS, ev);
          default: apb(1'b0, A_STATUS, '0, 4'h0, data, err, IN_SETUP, 1'b1, IN_SETUP, ev);
        endcase
      end

      // Reset lands in the access cycle of a write to the shadow bank
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = A_GUARD;
      pwdata = 32'hDEAD;
      pstrb = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      rst_n = 1'b0;
      events = event_t'($urandom);
      slot_strobe = 1'b1;
      slot_accept = 1'b1;
      #1;
      if (pready || pslverr || abort_req) fail("transfer taken in reset");
      repeat (1 + $urandom_range(3)) @(negedge clk);
      events = '0;
      slot_strobe = 1'b0;
      slot_accept = 1'b0;
      rst_n = 1'b1;

      // The waiting transfer completes after reset, without a wait state once ready
      #1;
      if (pready) fail("pready in the first cycle after reset");
      @(negedge clk);
      if (!pready || pslverr) fail("waiting transfer not served after reset");
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      check_reg(A_GUARD, 32'hDEAD);
      check_reg(A_STATUS, 32'h0);
      check_reg(A_IRQ_STATUS, 32'h0);
      check_reg(A_IRQ_ENABLE, 32'h0);
      check_reg(A_GUARD + ACTIVE, 32'h800);
      for (int c = 0; c < 8; c++) check_reg(A_COUNT + 12'(4 * c), 0);
      expect_eq("generation after reset", 64'(generation), 64'(0));
      write_reg(A_GUARD, 32'h800, 1'b0);
    end
    check_reset_values();
  endtask

  // PBCH descriptor word with every reserved bit set
  function automatic logic [31:0] pbch_desc_word(input bit valid, input int unsigned cce,
                                                 input int unsigned v, input bit reserved);
    logic [31:0] word;
    word = reserved ? 32'hFFFF_880E : 32'h0;
    word[0] = valid;
    word[10:4] = 7'(cce);
    word[14:12] = 3'(v);
    return word;
  endfunction

  function automatic logic [31:0] pbch_cfg_word(input int unsigned n_id, input int unsigned lmax,
                                                input bit reserved);
    logic [31:0] word;
    word = reserved ? 32'hFFFC_FC00 : 32'h0;
    word[9:0] = 10'(n_id);
    word[17:16] = 2'(lmax);
    return word;
  endfunction

  // PBCH fields: limits, read-back, commit, the PBCHS counter and the PBCH cause
  task automatic run_pbch();
    event_t none;
    event_t pbch_event;
    logic [31:0] data;
    bit err;
    logic [11:0] desc_addr;
    logic [31:0] patterns[4];
    patterns = '{32'hFFFF_FFFF, 32'hA5A5_5A5A, 32'h0000_0001, 32'h8000_0000};
    none = '0;
    pbch_event = '{pbch: 1'b1, default: 1'b0};

    // Reset values, the hole at 0x1CC and the end of the bank
    foreach (regmap[i]) begin
      if ((regmap[i].addr >= A_PBCH_CFG) && (regmap[i].addr < 12'h1E0)) begin
        apb(1'b0, regmap[i].addr, '0, 4'h0, data, err);
        expect_eq($sformatf("PBCH read error at %h", regmap[i].addr), 64'(err),
                  64'(regmap[i].addr == 12'h1CC));
        expect_eq($sformatf("PBCH reset value at %h", regmap[i].addr), 64'(data), 64'(0));
        apb(1'b0, regmap[i].addr + ACTIVE, '0, 4'h0, data, err);
        expect_eq($sformatf("PBCH active read error at %h", regmap[i].addr), 64'(err),
                  64'(regmap[i].addr == 12'h1CC));
        expect_eq($sformatf("PBCH active reset value at %h", regmap[i].addr), 64'(data), 64'(0));
      end
    end
    write_reg(12'h1CC, 32'h1, 1'b1);
    write_reg(12'h1E0, 32'h1, 1'b1);
    write_reg(12'h5CC, 32'h1, 1'b1);
    check_reg(A_PBCHS, 32'h0);
    check_reg(12'h004, VERSION);

    // N_ID up to 1007 and LMAX codes 0 to 2, reserved bits dropped
    write_reg(A_PBCH_CFG, pbch_cfg_word(1007, 1, 1'b0), 1'b0);
    check_reg(A_PBCH_CFG, 32'h0001_03EF);
    write_reg(A_PBCH_CFG, pbch_cfg_word(1008, 1, 1'b0), 1'b1);
    write_reg(A_PBCH_CFG, pbch_cfg_word(1023, 0, 1'b0), 1'b1);
    write_reg(A_PBCH_CFG, pbch_cfg_word(5, 3, 1'b0), 1'b1);
    write_reg(A_PBCH_CFG, pbch_cfg_word(1008, 3, 1'b0), 1'b1);
    check_reg(A_PBCH_CFG, 32'h0001_03EF);
    for (int lmax = 0; lmax < 3; lmax++) begin
      write_reg(A_PBCH_CFG, pbch_cfg_word(341 + lmax, lmax, 1'b1), 1'b0);
      check_reg(A_PBCH_CFG, pbch_cfg_word(341 + lmax, lmax, 1'b0));
    end
    write_reg(A_PBCH_CFG, pbch_cfg_word(0, 0, 1'b1), 1'b0);
    check_reg(A_PBCH_CFG, 32'h0);
    write_reg(A_PBCH_CFG, pbch_cfg_word(1007, 3, 1'b1), 1'b1);
    check_reg(A_PBCH_CFG, 32'h0);

    // Known mask and values take all 32 bits
    foreach (patterns[i]) begin
      data = patterns[i];
      write_reg(A_PBCH_KMASK, data, 1'b0);
      write_reg(A_PBCH_KVAL, ~data, 1'b0);
      check_reg(A_PBCH_KMASK, data);
      check_reg(A_PBCH_KVAL, ~data);
    end

    // Descriptor CCE up to 88, checked whether VALID is set or not, and V never refused
    for (int p = 0; p < NUM_PBCH; p++) begin
      desc_addr = A_PBCH_DESC0 + 12'(4 * p);
      write_reg(desc_addr, pbch_desc_word(1'b1, 88, 7 - p, 1'b1), 1'b0);
      check_reg(desc_addr, pbch_desc_word(1'b1, 88, 7 - p, 1'b0));
      write_reg(desc_addr, pbch_desc_word(1'b1, 89, 0, 1'b0), 1'b1);
      write_reg(desc_addr, pbch_desc_word(1'b0, 89, 0, 1'b0), 1'b1);
      write_reg(desc_addr, pbch_desc_word(1'b0, 127, 3, 1'b1), 1'b1);
      write_reg(desc_addr, pbch_desc_word(1'b0, 95, 0, 1'b0), 1'b1);
      check_reg(desc_addr, pbch_desc_word(1'b1, 88, 7 - p, 1'b0));
      write_reg(desc_addr, pbch_desc_word(1'b0, 0, 0, 1'b1), 1'b0);
      check_reg(desc_addr, 32'h0);
    end

    // Bit 2 of V is kept at L_max 4, whichever register is written last
    write_reg(A_PBCH_DESC0, pbch_desc_word(1'b1, 8, 7, 1'b0), 1'b0);
    write_reg(A_PBCH_CFG, pbch_cfg_word(3, 0, 1'b0), 1'b0);
    check_reg(A_PBCH_DESC0, pbch_desc_word(1'b1, 8, 7, 1'b0));
    write_reg(A_PBCH_DESC0 + 12'h4, pbch_desc_word(1'b1, 16, 5, 1'b0), 1'b0);
    check_reg(A_PBCH_DESC0 + 12'h4, pbch_desc_word(1'b1, 16, 5, 1'b0));

    // The active copies are read only and wait for the commit
    write_reg(A_PBCH_CFG + ACTIVE, pbch_cfg_word(3, 0, 1'b0), 1'b1);
    write_reg(A_PBCH_KMASK + ACTIVE, 32'h1, 1'b1);
    write_reg(A_PBCH_DESC0 + ACTIVE, pbch_desc_word(1'b1, 8, 7, 1'b0), 1'b1);
    check_reg(A_PBCH_CFG + ACTIVE, 32'h0);
    check_reg(A_PBCH_DESC0 + ACTIVE, 32'h0);
    expect_eq("active PBCH fields before commit", 64'({active.pbch, active.pbch_desc}), 64'(0));

    // Commit of every PBCH field
    write_reg(A_PBCH_CFG, pbch_cfg_word(1001, 2, 1'b0), 1'b0);
    write_reg(A_PBCH_KMASK, 32'h1E00_0000, 1'b0);
    write_reg(A_PBCH_KVAL, 32'h1200_00FF, 1'b0);
    write_reg(A_PBCH_DESC0 + 12'h8, pbch_desc_word(1'b0, 80, 6, 1'b0), 1'b0);
    write_reg(A_PBCH_DESC0 + 12'hC, pbch_desc_word(1'b1, 0, 2, 1'b0), 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_PBCH_CFG, pbch_cfg_word(2, 1, 1'b0), 1'b1);
    write_reg(A_PBCH_KMASK, 32'h0, 1'b1);
    write_reg(A_PBCH_KVAL, 32'h0, 1'b1);
    write_reg(A_PBCH_DESC0, 32'h0, 1'b1);
    expect_eq("active PBCH fields while pending", 64'({active.pbch, active.pbch_desc}), 64'(0));
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0001_0000);
    expect_eq("active N_ID", 64'(active.pbch.n_id), 64'(1001));
    expect_eq("active LMAX", 64'(active.pbch.lmax), 64'(LMAX_64));
    expect_eq("active known mask", 64'(active.pbch.known_mask), 64'(32'h1E00_0000));
    expect_eq("active known values", 64'(active.pbch.known_val), 64'(32'h1200_00FF));
    expect_eq("active PBCH_DESC0", 64'(active.pbch_desc[0]), 64'({1'b1, 7'd8, 3'd7}));
    expect_eq("active PBCH_DESC1", 64'(active.pbch_desc[1]), 64'({1'b1, 7'd16, 3'd5}));
    expect_eq("active PBCH_DESC2", 64'(active.pbch_desc[2]), 64'({1'b0, 7'd80, 3'd6}));
    expect_eq("active PBCH_DESC3", 64'(active.pbch_desc[3]), 64'({1'b1, 7'd0, 3'd2}));
    check_reg(A_PBCH_CFG + ACTIVE, pbch_cfg_word(1001, 2, 1'b0));
    check_reg(A_PBCH_KMASK + ACTIVE, 32'h1E00_0000);
    check_reg(A_PBCH_KVAL + ACTIVE, 32'h1200_00FF);
    check_reg(A_PBCH_DESC0 + ACTIVE, pbch_desc_word(1'b1, 8, 7, 1'b0));
    check_reg(A_PBCH_DESC0 + ACTIVE + 12'h4, pbch_desc_word(1'b1, 16, 5, 1'b0));
    check_reg(A_PBCH_DESC0 + ACTIVE + 12'h8, pbch_desc_word(1'b0, 80, 6, 1'b0));
    check_reg(A_PBCH_DESC0 + ACTIVE + 12'hC, pbch_desc_word(1'b1, 0, 2, 1'b0));
    check_reg(A_PBCH_CFG, pbch_cfg_word(1001, 2, 1'b0));
    check_reg(A_PBCH_DESC0, pbch_desc_word(1'b1, 8, 7, 1'b0));

    // An illegal PBCH value is refused with a commit pending and without one
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_PBCH_CFG, pbch_cfg_word(1008, 0, 1'b0), 1'b1);
    write_reg(A_CTRL, CANCEL, 1'b0);
    write_reg(A_PBCH_DESC0 + 12'h8, pbch_desc_word(1'b0, 100, 0, 1'b0), 1'b1);
    write_reg(A_PBCH_CFG, pbch_cfg_word(7, 0, 1'b0), 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0002_0000);
    check_reg(A_PBCH_CFG + ACTIVE, pbch_cfg_word(7, 0, 1'b0));
    check_reg(A_PBCH_DESC0 + ACTIVE + 12'h8, pbch_desc_word(1'b0, 80, 6, 1'b0));
    write_reg(A_IRQ_STATUS, 32'h3F, 1'b0);

    // PBCHS counts the event one cycle after IRQ_STATUS.PBCH is set
    check_around("PBCHS, event before setup", A_PBCHS, pbch_event, none, none, none, 32'd1);
    check_around("IRQ_STATUS, PBCH event in setup", A_IRQ_STATUS, none, pbch_event, none, none,
                 32'h20);
    write_reg(A_IRQ_STATUS, 32'h20, 1'b0);
    check_around("PBCHS, event in setup", A_PBCHS, none, pbch_event, none, none, 32'd2);
    check_around("PBCHS, event in wait", A_PBCHS, none, none, pbch_event, none, 32'd3);
    check_reg(A_PBCHS, 32'd4);
    check_reg(A_PBCHS, 32'd4);
    repeat (5) pulse(pbch_event);
    idle(1);
    check_reg(A_PBCHS, 32'd9);
    for (int c = 0; c < 7; c++) check_reg(A_COUNT + 12'(4 * c), 0);
    check_reg(A_ERR_STATUS, 32'h0);

    // The PBCH cause drives the line only when enabled, and a W1C clears it
    expect_eq("irq with PBCH not enabled", 64'(irq), 64'(0));
    write_reg(A_IRQ_ENABLE, 32'hFFFF_FFFF, 1'b0);
    check_reg(A_IRQ_ENABLE, 32'h3F);
    expect_eq("irq with PBCH enabled", 64'(irq), 64'(1));
    write_reg(A_IRQ_ENABLE, 32'h1F, 1'b0);
    expect_eq("irq with PBCH disabled", 64'(irq), 64'(0));
    write_reg(A_IRQ_ENABLE, 32'h20, 1'b0);
    write_reg(A_IRQ_STATUS, 32'h1F, 1'b0);
    check_reg(A_IRQ_STATUS, 32'h20);
    write_reg(A_IRQ_STATUS, 32'h20, 1'b0);
    check_reg(A_IRQ_STATUS, 32'h00);
    expect_eq("irq after the PBCH clear", 64'(irq), 64'(0));
    apb(1'b1, A_IRQ_STATUS, 32'h20, 4'hF, data, err, NONE, 1'b1, IN_ACCESS, pbch_event);
    check_reg(A_IRQ_STATUS, 32'h20);
    expect_eq("irq after PBCH set-wins", 64'(irq), 64'(1));
    events = pbch_event;
    #1;
    expect_eq("irq in the PBCH event cycle", 64'(irq), 64'(1));
    @(negedge clk);
    events = '0;
    write_reg(A_IRQ_STATUS, 32'h20, 1'b0);
    expect_eq("irq after the second PBCH clear", 64'(irq), 64'(0));
    check_reg(A_PBCHS, 32'd11);
  endtask

  // LIST codes 1 to 4 are written and read back, 0 and 5 to 7 are refused
  // and change nothing, and 16 paths take effect at the applying strobe
  task automatic run_list();
    check_reg(A_ID + 12'h004, VERSION);
    check_reg(A_CFG, 32'h3);
    check_reg(A_CFG + ACTIVE, 32'h3);
    expect_eq("active list code at reset", 64'(active.glob.list_code), 64'(LIST_8));

    // Legal codes with MU, ET_EN and every reserved bit set
    for (int code = 1; code <= 4; code++) begin
      write_reg(A_CFG, 32'hFFFF_FFF8 | 32'(code), 1'b0);
      check_reg(A_CFG, 32'h0000_1130 | 32'(code));
    end

    // Refused codes, alone and with the other fields set
    write_reg(A_CFG, 32'h0000_0024, 1'b0);
    foreach (ILLEGAL_LIST[i]) begin
      write_reg(A_CFG, ILLEGAL_LIST[i], 1'b1);
      write_reg(A_CFG, 32'h0000_0110 | ILLEGAL_LIST[i], 1'b1);
      write_reg(A_CFG, 32'hFFFF_FFF8 | ILLEGAL_LIST[i], 1'b1);
      check_reg(A_CFG, 32'h0000_0024);
    end
    check_reg(A_CFG + ACTIVE, 32'h3);
    check_reg(A_STATUS, 32'h0);
    expect_eq("active list code after refusals", 64'(active.glob.list_code), 64'(LIST_8));

    // Commit of 16 paths with its guard: not at an unaccepted strobe, at the accepted one
    write_reg(A_GUARD, 32'h0C00, 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_CFG, 32'h0000_0003, 1'b1);
    strobe(1'b0);
    expect_eq("list code after an unaccepted strobe", 64'(active.glob.list_code), 64'(LIST_8));
    check_reg(A_CFG + ACTIVE, 32'h3);
    slot_strobe = 1'b1;
    slot_accept = 1'b1;
    #1;
    expect_eq("list code in the strobe cycle", 64'(active.glob.list_code), 64'(LIST_8));
    @(posedge clk);
    #1;
    expect_eq("list code after the strobe", 64'(active.glob.list_code), 64'(LIST_16));
    expect_eq("guard after the strobe", 64'(active.glob.deadline_guard), 64'(16'h0C00));
    expect_eq("MU after the strobe", 64'(active.glob.mu), 64'(2));
    expect_eq("generation after the strobe", 64'(generation), 64'(1));
    @(negedge clk);
    slot_strobe = 1'b0;
    slot_accept = 1'b0;
    check_reg(A_CFG + ACTIVE, 32'h24);
    check_reg(A_GUARD + ACTIVE, 32'h0C00);
    check_reg(A_STATUS, 32'h0001_0000);

    // Refusals with 16 paths active, then back to 8 paths
    foreach (ILLEGAL_LIST[i]) write_reg(A_CFG, ILLEGAL_LIST[i], 1'b1);
    check_reg(A_CFG, 32'h24);
    write_reg(A_CFG, 32'h0000_0003, 1'b0);
    write_reg(A_GUARD, 32'h0800, 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    strobe(1'b1);
    expect_eq("list code back at 8", 64'(active.glob.list_code), 64'(LIST_8));
    check_reg(A_CFG + ACTIVE, 32'h3);
    check_reg(A_GUARD + ACTIVE, 32'h0800);
    check_reg(A_STATUS, 32'h0002_0000);

    // Every switch between two list sizes, each applied by its own commit
    foreach (LIST_WALK[i]) begin
      write_reg(A_CFG, LIST_WALK[i], 1'b0);
      write_reg(A_CTRL, COMMIT, 1'b0);
      strobe(1'b1);
      expect_eq("list code of the walk", 64'(active.glob.list_code), 64'(LIST_WALK[i]));
    end
    check_reg(A_STATUS, 32'h000E_0000);
    check_reg(A_ID + 12'h004, VERSION);
  endtask

  // UCI descriptor words with fields that differ from descriptor to descriptor
  function automatic logic [31:0] uci_low(int d, int salt);
    return {4'h0, 12'(d * 131 + salt), 15'h0, 1'((d + salt) % 2)};
  endfunction

  function automatic logic [31:0] uci_high(int d, int salt);
    return {5'h0, 11'(d * 61 + 2047 - salt), 2'h0, 14'(d * 509 + salt)};
  endfunction

  function automatic uci_desc_t uci_fields(logic [31:0] low, logic [31:0] high);
    uci_desc_t desc;
    desc.valid = low[0];
    desc.start = low[27:16];
    desc.e = high[13:0];
    desc.a = high[26:16];
    return desc;
  endfunction

  task automatic check_uci_table(input string what, input logic [11:0] base, input int salt);
    for (int d = 0; d < NUM_UCI; d++) begin
      check_reg(base + 12'(8 * d), uci_low(d, salt));
      check_reg(base + 12'(8 * d + 4), uci_high(d, salt));
    end
  endtask

  function automatic uci_bank_t uci_table(int salt);
    uci_bank_t table_value;
    for (int d = 0; d < NUM_UCI; d++)
    table_value[d] = uci_fields(uci_low(d, salt), uci_high(d, salt));
    return table_value;
  endfunction

  // UCI descriptor tables of the base-station build: read-back, commit,
  // refusals and the active copy on the port
  task automatic run_uci();
    logic [11:0] low;
    logic [31:0] data;
    bit err;
    if (!uci_build) fail("test uci needs +uci");
    check_reg(A_CAPS, CAPS_BASE_STATION);

    // Each word keeps its own fields only
    for (int d = 0; d < NUM_UCI; d++) begin
      low = A_UCI_LO0 + 12'(8 * d);
      write_reg(low, 32'hFFFF_FFFF, 1'b0);
      check_reg(low, UCI_LO_MASK);
      write_reg(low + 12'h004, 32'hFFFF_FFFF, 1'b0);
      check_reg(low + 12'h004, UCI_HI_MASK);
      check_reg(low + ACTIVE, 32'h0);
      write_reg(low, uci_low(d, 1), 1'b0);
      write_reg(low + 12'h004, uci_high(d, 1), 1'b0);
    end
    check_uci_table("shadow", A_UCI_LO0, 1);
    expect_eq("active UCI table before commit", 64'(active_uci != '0), 64'(0));

    // Refused while COMMIT_PENDING, also in the applying strobe cycle
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_UCI_LO0, 32'h0ABC_0001, 1'b1);
    write_reg(A_UCI_LO0 + 12'h0FC, 32'h0000_1234, 1'b1);
    write_reg(A_UCI_LO0 + 12'h010, 32'h0000_0001, 1'b1, IN_SETUP);
    check_reg(A_STATUS, 32'h0001_0000);
    check_uci_table("shadow after commit", A_UCI_LO0, 1);
    check_uci_table("active after commit", A_UCI_LO0 + ACTIVE, 1);
    if (active_uci !== uci_table(1)) fail("o_active_uci differs from the committed table");

    // The shadow bank keeps its contents and is edited again
    for (int d = 0; d < NUM_UCI; d++) begin
      write_reg(A_UCI_LO0 + 12'(8 * d), uci_low(d, 2), 1'b0);
      write_reg(A_UCI_LO0 + 12'(8 * d + 4), uci_high(d, 2), 1'b0);
    end
    check_uci_table("edited shadow", A_UCI_LO0, 2);
    check_uci_table("active before the next commit", A_UCI_LO0 + ACTIVE, 1);

    // The active copy is read only
    for (int d = 0; d < NUM_UCI; d += 7) begin
      write_reg(A_UCI_LO0 + ACTIVE + 12'(8 * d), 32'h0, 1'b1);
      write_reg(A_UCI_LO0 + ACTIVE + 12'(8 * d + 4), 32'hFFFF_FFFF, 1'b1);
    end
    check_uci_table("active after refused writes", A_UCI_LO0 + ACTIVE, 1);

    // Partial strobes and unaligned addresses are refused, reads included
    for (int strb = 0; strb < 15; strb++) begin
      apb(1'b1, A_UCI_LO0 + 12'h004, 32'h0, 4'(strb), data, err);
      expect_eq($sformatf("UCI write with PSTRB %h", strb), 64'(err), 64'(1));
    end
    for (int offset = 1; offset < 4; offset++) begin
      apb(1'b1, A_UCI_LO0 + 12'(offset), 32'h0, 4'hF, data, err);
      expect_eq("unaligned UCI write", 64'(err), 64'(1));
      apb(1'b0, A_UCI_LO0 + 12'h0F8 + 12'(offset), '0, 4'h0, data, err);
      expect_eq("unaligned UCI read", 64'({err, data}), 64'({1'b1, 32'h0}));
      apb(1'b0, A_UCI_LO0 + ACTIVE + 12'(offset), '0, 4'h0, data, err);
      expect_eq("unaligned active UCI read", 64'({err, data}), 64'({1'b1, 32'h0}));
      apb(1'b0, A_CAPS + 12'(offset), '0, 4'h0, data, err);
      expect_eq("unaligned CAPS read", 64'({err, data}), 64'({1'b1, 32'h0}));
    end
    check_uci_table("shadow after refused writes", A_UCI_LO0, 2);

    // CANCEL lets firmware edit again, and the next commit takes the edit
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_UCI_LO0 + 12'h004, 32'h0, 1'b1);
    write_reg(A_CTRL, CANCEL, 1'b0);
    write_reg(A_UCI_LO0 + 12'h004, uci_high(0, 3), 1'b0);
    write_reg(A_UCI_LO0 + 12'h004, uci_high(0, 2), 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    strobe(1'b0);
    check_uci_table("active after a dropped strobe", A_UCI_LO0 + ACTIVE, 1);
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0002_0000);
    check_uci_table("active after the second commit", A_UCI_LO0 + ACTIVE, 2);
    if (active_uci !== uci_table(2)) fail("o_active_uci differs from the second table");

    // CAPS and UCIS are read only
    write_reg(A_CAPS, 32'h0, 1'b1);
    write_reg(A_UCIS, 32'h5, 1'b1);
    check_reg(A_CAPS, CAPS_BASE_STATION);
    check_reg(A_UCIS, 32'h0);
  endtask

  // Interrupt cause UCI and the UCIS counter of the base-station build
  task automatic run_uci_irq();
    event_t ev;
    logic [31:0] data;
    bit err;
    if (!uci_build) fail("test uci_irq needs +uci");
    write_reg(A_IRQ_ENABLE, 32'hFFFF_FFFF, 1'b0);
    check_reg(A_IRQ_ENABLE, 32'h7F);
    write_reg(A_IRQ_ENABLE, 32'h40, 1'b0);

    // Each UCI event sets bit 6 and steps UCIS one cycle later
    ev = '{uci: 1'b1, default: 1'b0};
    events = ev;
    #1;
    expect_eq("irq in the UCI event cycle", 64'(irq), 64'(0));
    @(negedge clk);
    events = '0;
    expect_eq("irq after the UCI event", 64'(irq), 64'(1));
    check_reg(A_IRQ_STATUS, 32'h40);
    check_reg(A_UCIS, 32'h1);
    repeat (6) pulse(ev);
    pulse('{pbch: 1'b1, record: 1'b1, default: 1'b0});
    check_reg(A_UCIS, 32'h7);
    check_reg(A_COUNT + 12'h1C, 32'h1);
    check_reg(A_IRQ_STATUS, 32'h60);

    // W1C, with an event in the access phase winning over the clear
    apb(1'b1, A_IRQ_STATUS, 32'h60, 4'hF, data, err, NONE, 1'b1, IN_ACCESS, ev);
    expect_eq("W1C error", 64'(err), 64'(0));
    check_reg(A_IRQ_STATUS, 32'h40);
    write_reg(A_IRQ_STATUS, 32'h40, 1'b0);
    check_reg(A_IRQ_STATUS, 32'h00);
    expect_eq("irq after the clear", 64'(irq), 64'(0));
    check_reg(A_UCIS, 32'h8);

    // Bit 6 alone disabled leaves the line low
    write_reg(A_IRQ_ENABLE, 32'h3F, 1'b0);
    pulse(ev);
    expect_eq("irq with UCI disabled", 64'(irq), 64'(0));
    check_reg(A_IRQ_STATUS, 32'h40);

    // Back-to-back events count every cycle
    events = ev;
    repeat (20) @(negedge clk);
    events = '0;
    check_reg(A_UCIS, 32'd29);
  endtask

  // The phone build answers the UCI addresses and UCIS as unmapped, and its
  // CAPS has the SCREEN bit alone
  task automatic run_uci_phone();
    logic [31:0] data;
    bit err;
    logic [11:0] unmapped[8] = '{
        12'h200,
        12'h204,
        12'h2F8,
        12'h2FC,
        12'h600,
        12'h6FC,
        A_UCIS,
        12'h3F8
    };
    if (uci_build) fail("test uci_phone runs on the phone build");
    check_reg(A_CAPS, CAPS_PHONE);
    write_reg(A_CAPS, 32'hFFFF_FFFF, 1'b1);
    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], '0, 4'h0, data, err);
      expect_eq($sformatf("read of %h", unmapped[i]), 64'({err, data}), 64'({1'b1, 32'h0}));
      write_reg(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end

    // Bit 6 is reserved and the UCI event is ignored
    write_reg(A_IRQ_ENABLE, 32'hFFFF_FFFF, 1'b0);
    check_reg(A_IRQ_ENABLE, 32'h3F);
    repeat (3) pulse('{uci: 1'b1, default: 1'b0});
    check_reg(A_IRQ_STATUS, 32'h0);
    expect_eq("irq after UCI events", 64'(irq), 64'(0));
    write_reg(A_CTRL, COMMIT, 1'b0);
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0001_0000);
    check_reg(A_CAPS, CAPS_PHONE);
  endtask

  // Thresholds on the active port, index = AL code
  task automatic check_active_screen(input string what, input bit enable, input logic [31:0] thr0,
                                     input logic [31:0] thr1);
    expect_eq({what, ": active SCREEN_EN"}, 64'(active.glob.screen_en), 64'(enable));
    for (int level = 0; level < 4; level++) begin
      expect_eq($sformatf("%s: active threshold of AL code %0d", what, level),
                64'(active.glob.screen_thr[level]), 64'(thr0[8*level+:8]));
    end
    expect_eq({what, ": active threshold of AL 16"}, 64'(active.glob.screen_thr[4]),
              64'(thr1[7:0]));
  endtask

  // SC pre-screen fields: reset values, read-back, no value refused, refusal
  // while COMMIT_PENDING, commit, the read-only active copies, CAPS and VERSION
  task automatic run_screen();
    logic [31:0] data;
    bit err;
    logic [31:0] patterns[6];
    patterns = '{
        32'h0000_0000,
        32'hFFFF_FFFF,
        32'h0102_8040,
        32'h7F80_FE01,
        32'hA5C3_3C5A,
        32'h0000_00FF
    };

    // Identification of this release and the SCREEN capability in both builds
    check_reg(A_ID + 12'h004, VERSION);
    check_reg(A_CAPS, uci_build ? CAPS_BASE_STATION : CAPS_PHONE);
    write_reg(A_CAPS, 32'h0, 1'b1);
    check_reg(A_CAPS, uci_build ? CAPS_BASE_STATION : CAPS_PHONE);

    // Reset values in both banks and on the port
    check_reg(A_CFG, 32'h3);
    check_reg(A_SCREEN_THR0, THR0_RESET);
    check_reg(A_SCREEN_THR1, THR1_RESET);
    check_reg(A_CFG + ACTIVE, 32'h3);
    check_reg(A_SCREEN_THR0 + ACTIVE, THR0_RESET);
    check_reg(A_SCREEN_THR1 + ACTIVE, THR1_RESET);
    check_active_screen("reset", 1'b0, THR0_RESET, THR1_RESET);

    // Every value is taken, reserved bits of SCREEN_THR1 read 0
    foreach (patterns[i]) begin
      write_reg(A_SCREEN_THR0, patterns[i], 1'b0);
      write_reg(A_SCREEN_THR1, ~patterns[i], 1'b0);
      check_reg(A_SCREEN_THR0, patterns[i]);
      check_reg(A_SCREEN_THR1, 32'(~patterns[i] & 32'hFF));
    end
    for (int value = 0; value < 256; value += 17) begin
      write_reg(A_SCREEN_THR1, 32'(value), 1'b0);
      check_reg(A_SCREEN_THR1, 32'(value));
    end

    // SCREEN_EN beside the other CFG fields, and with a refused LIST code
    write_reg(A_CFG, 32'h0000_1003, 1'b0);
    check_reg(A_CFG, 32'h0000_1003);
    write_reg(A_CFG, 32'hFFFF_EFFA, 1'b0);
    check_reg(A_CFG, 32'h0000_0132);
    write_reg(A_CFG, 32'h0000_1000, 1'b1);
    write_reg(A_CFG, 32'h0000_1005, 1'b1);
    check_reg(A_CFG, 32'h0000_0132);

    // Partial strobes and unaligned addresses are refused
    for (int strb = 0; strb < 15; strb++) begin
      apb(1'b1, A_SCREEN_THR0, 32'h0, 4'(strb), data, err);
      expect_eq($sformatf("SCREEN_THR0 write with PSTRB %h", strb), 64'(err), 64'(1));
    end
    for (int offset = 1; offset < 4; offset++) begin
      apb(1'b1, A_SCREEN_THR1 + 12'(offset), 32'h0, 4'hF, data, err);
      expect_eq("unaligned SCREEN_THR1 write", 64'(err), 64'(1));
      apb(1'b0, A_SCREEN_THR0 + ACTIVE + 12'(offset), '0, 4'h0, data, err);
      expect_eq("unaligned active SCREEN_THR0 read", 64'({err, data}), 64'({1'b1, 32'h0}));
    end
    check_reg(A_SCREEN_THR0, patterns[5]);
    check_reg(A_SCREEN_THR1, 32'hFF);

    // The active copies are read only and wait for the commit
    write_reg(A_SCREEN_THR0 + ACTIVE, 32'h0, 1'b1);
    write_reg(A_SCREEN_THR1 + ACTIVE, 32'h0, 1'b1);
    write_reg(A_CFG + ACTIVE, 32'h0000_1003, 1'b1);
    check_reg(A_SCREEN_THR0 + ACTIVE, THR0_RESET);
    check_reg(A_SCREEN_THR1 + ACTIVE, THR1_RESET);
    check_reg(A_CFG + ACTIVE, 32'h3);
    check_active_screen("before commit", 1'b0, THR0_RESET, THR1_RESET);

    // Commit: refused while pending, also in the applying strobe cycle, and
    // kept by a strobe that drops its slot
    write_reg(A_CFG, 32'h0000_1003, 1'b0);
    write_reg(A_SCREEN_THR0, 32'h0410_2040, 1'b0);
    write_reg(A_SCREEN_THR1, 32'h0000_0080, 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_SCREEN_THR0, 32'h0, 1'b1);
    write_reg(A_SCREEN_THR1, 32'h0, 1'b1);
    write_reg(A_CFG, 32'h0000_0003, 1'b1);
    strobe(1'b0);
    check_active_screen("after a dropped strobe", 1'b0, THR0_RESET, THR1_RESET);
    write_reg(A_SCREEN_THR0, 32'h1111_1111, 1'b1, IN_ACCESS);
    check_reg(A_STATUS, 32'h0001_0000);
    check_reg(A_CFG, 32'h0000_1003);
    check_reg(A_SCREEN_THR0, 32'h0410_2040);
    check_reg(A_SCREEN_THR1, 32'h0000_0080);
    check_reg(A_CFG + ACTIVE, 32'h0000_1003);
    check_reg(A_SCREEN_THR0 + ACTIVE, 32'h0410_2040);
    check_reg(A_SCREEN_THR1 + ACTIVE, 32'h0000_0080);
    check_active_screen("after commit", 1'b1, 32'h0410_2040, 32'h0000_0080);

    // The shadow bank keeps its contents, and CANCEL lets firmware edit again
    write_reg(A_SCREEN_THR1, 32'h0000_0001, 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    write_reg(A_SCREEN_THR0, 32'h0, 1'b1);
    check_reg(A_STATUS, 32'h0001_0001);
    write_reg(A_CTRL, CANCEL, 1'b0);
    write_reg(A_CFG, 32'h0000_0003, 1'b0);
    write_reg(A_SCREEN_THR0, 32'h0000_0000, 1'b0);
    write_reg(A_CTRL, COMMIT, 1'b0);
    strobe(1'b1);
    check_reg(A_STATUS, 32'h0002_0000);
    check_reg(A_CFG + ACTIVE, 32'h3);
    check_reg(A_SCREEN_THR0 + ACTIVE, 32'h0);
    check_reg(A_SCREEN_THR1 + ACTIVE, 32'h1);
    check_active_screen("after the second commit", 1'b0, 32'h0, 32'h1);

    // Reset brings both banks back to their reset values
    do_reset(2);
    @(negedge clk);
    check_reg(A_CFG, 32'h3);
    check_reg(A_SCREEN_THR0, THR0_RESET);
    check_reg(A_SCREEN_THR1, THR1_RESET);
    check_reg(A_SCREEN_THR0 + ACTIVE, THR0_RESET);
    check_reg(A_SCREEN_THR1 + ACTIVE, THR1_RESET);
    check_active_screen("after reset", 1'b0, THR0_RESET, THR1_RESET);
    check_reg(A_CAPS, uci_build ? CAPS_BASE_STATION : CAPS_PHONE);
  endtask

  initial begin
    uci_build = $test$plusargs("uci");
    if (!$value$plusargs("test=%s", test)) test = "reset_values";
    compare_builds = !uci_build && (test != "uci_phone");
    suffix = uci_build ? "_uci" : "";
    if (!$value$plusargs("build=%s", build_dir)) build_dir = "build/regs";
    if (!$value$plusargs("test=%s", test)) test = "reset_values";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    cycle = 0;
    checks = 0;
    abort_pulses = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    slot_strobe = 1'b0;
    slot_accept = 1'b0;
    abort_busy = 1'b0;
    ctx_busy = '0;
    slot_seq = '0;
    events = '0;
    load_map();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test)
      "reset_values": check_reset_values();
      "writes": run_write_cases();
      "banks": run_bank_images();
      "commit": run_commit();
      "abort": run_abort();
      "irq": run_irq();
      "first_access": run_first_access();
      "reset_mid_traffic": run_reset_mid_traffic();
      "read_timing": run_read_timing();
      "read_reset": run_read_reset();
      "read_sweep": run_read_sweep();
      "refusal_timing": run_refusal_timing();
      "pbch": run_pbch();
      "list": run_list();
      "uci": run_uci();
      "uci_irq": run_uci_irq();
      "uci_phone": run_uci_phone();
      "screen": run_screen();
      default: fail({"unknown test ", test});
    endcase

    idle(5);
    $display("%0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
