// Cover points of the register file
module cmr_regs_cover
  import cmr_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_psel,
    input logic             i_penable,
    input logic             i_pwrite,
    input logic      [11:0] i_paddr,
    input logic      [31:0] i_pwdata,
    input logic             i_pready,
    input logic             i_pslverr,
    input logic             i_slot_strobe,
    input logic             i_slot_accept,
    input logic             i_pending,
    input logic             i_abort_req,
    input logic      [ 1:0] i_ctx_busy,
    input logic      [ 5:0] i_irq_set,
    input logic      [ 3:0] i_err_set,
    input logic      [ 2:0] i_active_list,
    input logic      [ 2:0] i_shadow_list,
    input glob_cfg_t        i_active_glob,
    input glob_cfg_t        i_shadow_glob
);

  localparam logic [11:0] CTRL = 12'h008;
  localparam logic [11:0] IRQ_STATUS = 12'h010;
  localparam logic [11:0] ERR_STATUS = 12'h01C;
  localparam logic [11:0] SHADOW_FIRST = 12'h040;
  localparam logic [11:0] SHADOW_LAST = 12'h1DC;
  localparam logic [11:0] PBCH_CFG = 12'h1C0;
  localparam logic [11:0] CFG = 12'h040;
  localparam logic [11:0] SCREEN_THR0 = 12'h058;
  localparam logic [11:0] SCREEN_THR1 = 12'h05C;
  localparam logic [11:0] PBCH_DESC_FIRST = 12'h1D0;
  localparam logic [11:0] PBCH_DESC_LAST = 12'h1DC;
  localparam int unsigned NID_MAX = 1007;
  localparam int unsigned PBCH_CCE_MAX = 88;

  // LIST codes
  localparam logic [2:0] L2 = 3'd1;
  localparam logic [2:0] L4 = 3'd2;
  localparam logic [2:0] L8 = 3'd3;
  localparam logic [2:0] L16 = 3'd4;

  // Completed accesses
  logic access;
  logic write_ok;
  logic ctrl_write;
  logic commit;
  logic cancel;
  logic apply;
  logic shadow_write;

  assign access = i_psel && i_penable && i_pready;
  assign write_ok = access && i_pwrite && !i_pslverr;
  assign ctrl_write = write_ok && (i_paddr == CTRL);
  assign commit = ctrl_write && i_pwdata[0];
  assign cancel = ctrl_write && i_pwdata[1];
  assign apply = i_slot_strobe && i_slot_accept && i_pending;
  assign shadow_write = write_ok && (i_paddr >= SHADOW_FIRST) && (i_paddr <= SHADOW_LAST);

  // PBCH field refusals, completed with PSLVERR
  logic pbch_cfg_write;
  logic pbch_desc_write;

  assign pbch_cfg_write = access && i_pwrite && (i_paddr == PBCH_CFG);
  assign pbch_desc_write = access && i_pwrite && (i_paddr >= PBCH_DESC_FIRST) &&
      (i_paddr <= PBCH_DESC_LAST) && (i_paddr[1:0] == 2'b00);

  cp_commit_in_strobe_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit && i_slot_strobe);

  cp_commit_at_applying_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit && apply);

  cp_commit_at_strobe_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit && i_slot_strobe && !i_pending);

  cp_cancel_at_applying_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cancel && apply);

  cp_commit_and_cancel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    access && i_pwrite && (i_paddr == CTRL) && (i_pwdata[1:0] == 2'b11));

  cp_shadow_write_at_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_write && i_slot_strobe && !i_pending);

  cp_abort_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_req && (i_ctx_busy == '0));

  cp_w1c_with_irq_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    write_ok && (i_paddr == IRQ_STATUS) && ((i_pwdata[4:0] & i_irq_set) != '0));

  cp_w1c_with_err_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    write_ok && (i_paddr == ERR_STATUS) && ((i_pwdata[3:0] & i_err_set) != '0));

  cp_pbch_nid_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_cfg_write && i_pslverr && !i_pending && (i_pwdata[9:0] > 10'(NID_MAX)) && (i_pwdata[17:16] != 2'd3));

  cp_pbch_nid_max_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_cfg_write && !i_pslverr && (i_pwdata[9:0] == 10'(NID_MAX)));

  cp_pbch_lmax_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_cfg_write && i_pslverr && !i_pending && (i_pwdata[17:16] == 2'd3) && (i_pwdata[9:0] <= 10'(NID_MAX)));

  cp_pbch_cce_refused_valid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_desc_write && i_pslverr && !i_pending && i_pwdata[0] && (i_pwdata[10:4] > 7'(PBCH_CCE_MAX)));

  cp_pbch_cce_refused_invalid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_desc_write && i_pslverr && !i_pending && !i_pwdata[0] && (i_pwdata[10:4] > 7'(PBCH_CCE_MAX)));

  cp_pbch_cce_max_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pbch_desc_write && !i_pslverr && (i_pwdata[10:4] == 7'(PBCH_CCE_MAX)));

  cp_pbch_irq_w1c :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    write_ok && (i_paddr == IRQ_STATUS) && i_pwdata[5] && i_irq_set[5]);

  // Screen fields: refused while pending, and changed by an applied commit
  logic screen_write;

  assign screen_write = access && i_pwrite && ((i_paddr == SCREEN_THR0) ||
      (i_paddr == SCREEN_THR1) || ((i_paddr == CFG) && i_pwdata[12]));

  cp_screen_refused_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) screen_write && i_pslverr && i_pending);

  cp_screen_threshold_zero_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    screen_write && !i_pslverr && (i_paddr == SCREEN_THR1) && (i_pwdata[7:0] == 8'd0));

  cp_screen_on_by_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apply && !i_active_glob.screen_en && i_shadow_glob.screen_en);

  cp_screen_off_by_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apply && i_active_glob.screen_en && !i_shadow_glob.screen_en);

  cp_screen_thresholds_by_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apply && (i_active_glob.screen_thr != i_shadow_glob.screen_thr));

  // List size switched by an applied commit, every pair of sizes
  logic list_switch;

  assign list_switch = apply && (i_active_list != i_shadow_list);

  cp_list_2_to_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L2) && (i_shadow_list == L4));

  cp_list_2_to_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L2) && (i_shadow_list == L8));

  cp_list_2_to_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L2) && (i_shadow_list == L16));

  cp_list_4_to_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L4) && (i_shadow_list == L2));

  cp_list_4_to_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L4) && (i_shadow_list == L8));

  cp_list_4_to_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L4) && (i_shadow_list == L16));

  cp_list_8_to_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L8) && (i_shadow_list == L2));

  cp_list_8_to_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L8) && (i_shadow_list == L4));

  cp_list_8_to_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L8) && (i_shadow_list == L16));

  cp_list_16_to_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L16) && (i_shadow_list == L2));

  cp_list_16_to_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L16) && (i_shadow_list == L4));

  cp_list_16_to_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    list_switch && (i_active_list == L16) && (i_shadow_list == L8));

endmodule

bind cmr_regs cmr_regs_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_psel       (i_psel),
    .i_penable    (i_penable),
    .i_pwrite     (i_pwrite),
    .i_paddr      (i_paddr),
    .i_pwdata     (i_pwdata),
    .i_pready     (o_pready),
    .i_pslverr    (o_pslverr),
    .i_slot_strobe(i_slot_strobe),
    .i_slot_accept(i_slot_accept),
    .i_pending    (pending_r),
    .i_abort_req  (o_abort_req),
    .i_ctx_busy   (i_ctx_busy),
    .i_irq_set    (irq_set),
    .i_err_set    (err_set),
    .i_active_list(active_r.glob.list_code),
    .i_shadow_list(shadow_r.glob.list_code),
    .i_active_glob(active_r.glob),
    .i_shadow_glob(shadow_r.glob)
);
