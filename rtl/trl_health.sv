// Health monitor: saturating event counters, ERR_STATUS sticky bits and the alarm output, all
// triplicated; read and cleared by the register file through trl_health_if.
module trl_health
  import trl_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
           trl_health_if.health health,
    output logic                alarm_o
);
  // Counter slots: FRAME_ERR_CNT[0..N-1], then the four single counters.
  localparam int unsigned CNT_FC_CODE = NUM_MODULES;
  localparam int unsigned CNT_FC_PHASE = NUM_MODULES + 1;
  localparam int unsigned CNT_TRAIN_DROP = NUM_MODULES + 2;
  localparam int unsigned CNT_VOTER = NUM_MODULES + 3;
  localparam int unsigned NUM_CNT = NUM_MODULES + 4;
  localparam logic [CNT_BITS-1:0] CNT_MAX = '1;

  function automatic logic [REG_ADDR_BITS-1:0] cnt_addr(input int unsigned slot);
    if (slot < NUM_MODULES) begin
      return REG_FRAME_ERR_CNT + REG_ADDR_BITS'(4 * slot);
    end
    case (slot - NUM_MODULES)
      0: return REG_FC_CODE_ERR_CNT;
      1: return REG_FC_PHASE_ERR_CNT;
      2: return REG_TRAIN_DROP_CNT;
      default: return REG_VOTER_MISMATCH_CNT;
    endcase
  endfunction

  // Events registered once (they arrive from across the die), masked until the bank clear is done.
  logic [        NUM_CNT-1:0]               cnt_event_q;
  logic [ERR_STATUS_BITS-1:0]               err_set_q;
  logic                                     own_mismatch;
  logic                                     any_mismatch;

  logic [        NUM_CNT-1:0][CNT_BITS-1:0] cnt_q;
  logic [        NUM_CNT-1:0][CNT_BITS-1:0] cnt_d;
  logic [        NUM_CNT-1:0]               cnt_clr;
  logic [        NUM_CNT-1:0]               cnt_mm;
  logic [ERR_STATUS_BITS-1:0]               err_status_q;
  logic [ERR_STATUS_BITS-1:0]               err_status_d;
  logic                                     err_status_mm;

  assign own_mismatch = (|cnt_mm) || err_status_mm;
  assign any_mismatch = health.mismatch_fc || health.mismatch_in || health.mismatch_mac
      || health.mismatch_fmt || health.mismatch_ctx || health.mismatch_pack || health.mismatch_regs || own_mismatch;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_event_q <= '0;
      err_set_q   <= '0;
    end else begin
      if (health.ctx_ready) begin
        cnt_event_q[NUM_MODULES-1:0] <= health.frame_err;
        cnt_event_q[CNT_FC_CODE]     <= health.fc_code_err;
        cnt_event_q[CNT_FC_PHASE]    <= health.fc_phase_err;
        cnt_event_q[CNT_TRAIN_DROP]  <= health.train_drop;
        cnt_event_q[CNT_VOTER]       <= any_mismatch;

        err_set_q[ERRS_REG]          <= health.reg_err;
        err_set_q[ERRS_FC]           <= health.fc_code_err || health.fc_phase_err;
        err_set_q[ERRS_FRAME]        <= |health.frame_err;
        err_set_q[ERRS_VOTER]        <= any_mismatch;
        err_set_q[ERRS_UNCORR]       <= |health.ctx_uncorr;
        err_set_q[ERRS_COMMIT]       <= health.commit_err;
        err_set_q[ERRS_WDOG]         <= health.wdog_trip;
        err_set_q[ERRS_I2C]          <= health.i2c_err;
      end else begin
        cnt_event_q <= '0;
        err_set_q   <= '0;
      end
    end
  end

  // ---------------------------------------------------------------- counters
  // A clear and an event in the same cycle leave 1: the event is not lost.
  for (genvar i = 0; i < NUM_CNT; i++) begin : g_cnt
    assign cnt_clr[i] = health.clr && (health.rd_addr == cnt_addr(i));

    always_comb begin
      if (cnt_clr[i]) begin
        cnt_d[i] = CNT_BITS'(cnt_event_q[i]);
      end else if (cnt_event_q[i] && (cnt_q[i] != CNT_MAX)) begin
        cnt_d[i] = cnt_q[i] + CNT_BITS'(1);
      end else begin
        cnt_d[i] = cnt_q[i];
      end
    end

    trl_tmr_reg #(
        .WIDTH(CNT_BITS)
    ) u_cnt (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (1'b1),
        .d_i       (cnt_d[i]),
        .q_o       (cnt_q[i]),
        .mismatch_o(cnt_mm[i])
    );
  end

  // ---------------------------------------------------------------- ERR_STATUS and alarm
  // Write 1 to clear; a new event in the cycle of the clear keeps its bit.
  assign err_status_d = (err_status_q & ~health.err_status_clr) | err_set_q;

  trl_tmr_reg #(
      .WIDTH(ERR_STATUS_BITS)
  ) u_err_status (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (err_status_d),
      .q_o       (err_status_q),
      .mismatch_o(err_status_mm)
  );

  assign health.err_status = err_status_q;

  // The port is driven from a flop; it follows ERR_STATUS by one cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alarm_o <= 1'b0;
    end else begin
      alarm_o <= |err_status_q;
    end
  end

  // ---------------------------------------------------------------- register read
  always_comb begin
    health.rd_hit  = 1'b0;
    health.rd_data = '0;
    if (health.rd_addr == REG_ERR_STATUS) begin
      health.rd_hit  = 1'b1;
      health.rd_data = DATA_BITS'(err_status_q);
    end
    for (int unsigned i = 0; i < NUM_CNT; i++) begin
      if (health.rd_addr == cnt_addr(i)) begin
        health.rd_hit  = 1'b1;
        health.rd_data = DATA_BITS'(cnt_q[i]);
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // CORR_CNT and WDOG_LAST are not yet built.
  logic unused_inputs;
  assign unused_inputs = ^{health.ctx_corr, health.wdog_fsm};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  for (genvar i = 0; i < NUM_CNT; i++) begin : g_cnt_check
    a_cnt_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (cnt_q[i] == CNT_MAX) && !cnt_clr[i] |=> cnt_q[i] == CNT_MAX);
  end
  a_masked_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !health.ctx_ready |=> (cnt_event_q == '0) && (err_set_q == '0));
`endif
endmodule
