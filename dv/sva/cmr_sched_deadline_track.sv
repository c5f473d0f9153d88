// Reference deadline of the two slot contexts, for the scheduler checker and its proof
module cmr_sched_deadline_track
  import cmr_pkg::*;
#(
    parameter int unsigned LEFT_W = CPMS_W
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_slot_strobe,
    input  logic            i_slot_accept,
    input  logic            i_open_ctx,
    input  logic      [1:0] i_open,
    input  logic      [1:0] i_ctx_free,
    input  glob_cfg_t       i_glob,
    output logic      [1:0] o_late,
    output logic      [1:0] o_expired
);

  // Deadline of each slot from the interface rule: loaded at the next strobe
  // from the slot time of the bank after its commit and the guard that the
  // slot took when it opened, expired from s + 2 + max(V, 0), cleared at the
  // release
  logic prev_open_r;
  logic prev_ctx_r;
  logic load_r;
  logic load_ctx_r;
  logic opened_r;
  logic opened_ctx_r;
  logic [1:0][GUARD_W-1:0] guard_r;
  logic [1:0] armed_r;
  logic [1:0][LEFT_W-1:0] left_r;
  logic signed [CPMS_W+1:0] value;

  assign value = $signed(
      {2'b00, i_glob.cycles_per_ms >> i_glob.mu}
  ) - $signed(
      {{(CPMS_W + 2 - GUARD_W) {1'b0}}, guard_r[load_ctx_r]}
  );

  // Guard of each opened slot, from the bank after its own strobe's commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_r <= 1'b0;
      opened_ctx_r <= 1'b0;
      guard_r <= '0;
    end else begin
      opened_r <= i_slot_strobe && i_slot_accept;
      if (i_slot_strobe && i_slot_accept) opened_ctx_r <= i_open_ctx;
      if (opened_r) guard_r[opened_ctx_r] <= i_glob.deadline_guard;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_open_r <= 1'b0;
      prev_ctx_r <= 1'b0;
      load_r <= 1'b0;
      load_ctx_r <= 1'b0;
      armed_r <= '0;
      left_r <= '0;
    end else begin
      load_r <= 1'b0;
      if (i_slot_strobe) begin
        load_r <= prev_open_r;
        load_ctx_r <= prev_ctx_r;
        prev_open_r <= i_slot_accept;
        if (i_slot_accept) prev_ctx_r <= i_open_ctx;
      end
      for (int c = 0; c < 2; c++) begin
        if (i_ctx_free[c]) begin
          armed_r[c] <= 1'b0;
        end else if (load_r && (load_ctx_r == 1'(c))) begin
          armed_r[c] <= i_open[c];
          left_r[c]  <= (value < 1) ? '0 : LEFT_W'(value);
        end else if (armed_r[c] && (left_r[c] != '0)) begin
          left_r[c] <= left_r[c] - LEFT_W'(1);
        end
      end
    end
  end

  // A job prepared in cycle t reads its soft bits from t + 1, so preparing is
  // late from the cycle before the expiry on
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      o_late[c] = (armed_r[c] && (left_r[c] <= LEFT_W'(1))) ||
                  (load_r && (load_ctx_r == 1'(c)) && (value < 1));
      o_expired[c] = armed_r[c] && (left_r[c] == '0);
    end
  end

endmodule
