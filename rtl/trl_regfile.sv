// Triplicated register file behind the register bus: address decode and refusals, the pending
// write committed at the crossing boundary, the configuration outputs and a pipelined read path.
module trl_regfile
  import trl_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
          trl_timing_if.unit  timing,
          trl_reg_if.slave    bus,
          trl_cfg_if.regs     cfg,
          trl_ctx_acc_if.regs ctx,
          trl_health_if.regs  health
);
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(CYCLES_PER_XING - 1);
  localparam int unsigned CELL_IDX_BITS = $clog2(NUM_CELLS);
  localparam int unsigned ADDR_MOD_BITS = 4;  // module field of the indexed addresses
  localparam int unsigned CODES_PER_TP = 3;
  localparam int unsigned TP_BITS = CODES_PER_TP * CODE_BITS;
  localparam int unsigned CAL_BITS = GAIN_BITS + PED_BITS;  // stored as {gain, pedestal}
  localparam logic [CAL_BITS-1:0] CAL_RESET = {GAIN_BITS'(512), PED_BITS'(0)};
  localparam int unsigned CAL_GAIN_LSB = 16;  // GAIN field of the CAL register
  localparam int unsigned ERR_FIELD_BITS = 8;
  localparam int unsigned ERR_CODE_BITS = REG_ADDR_BITS + ERR_FIELD_BITS;  // {address, code}
  localparam int unsigned RSP_STAGES = 3;  // request to response, cycles
  localparam int unsigned TP_IDX_BITS = $clog2(TEST_PATTERN_REGS);
  localparam int unsigned CAL_GAP_BITS = CAL_GAIN_LSB - PED_BITS;  // zero bits between the fields
  localparam int unsigned ERR_GAP_BITS = DATA_BITS - REG_ADDR_BITS - ERR_FIELD_BITS;
  localparam int unsigned MOD_STATE_STAGING_LSB = 16;
  localparam logic [DATA_BITS-1:0] BUILD_VALUE = {
    16'(LINK_BITS), 4'(0), 4'(NUM_LANES), 8'(NUM_MODULES)
  };

  typedef enum logic [3:0] {
    RK_RESERVED,
    RK_ID,
    RK_BUILD,
    RK_CTRL,
    RK_ORBIT_LEN,
    RK_BCR_VALUE,
    RK_TRAIN_LEN,
    RK_ERR_STATUS,
    RK_ERR_CODE,
    RK_FC_STATUS,
    RK_MOD_STATE,
    RK_TEST_PATTERN,
    RK_ALIGN_DELAY,
    RK_SHIFT_IN,
    RK_CAL,
    RK_HEALTH  // counters of trl_health
  } reg_kind_e;

  typedef struct packed {
    reg_kind_e                kind;
    logic [ADDR_MOD_BITS-1:0] mod_idx;  // ALIGN_DELAY, SHIFT_IN, CAL
    logic [CELL_IDX_BITS-1:0] index;    // TEST_PATTERN register, CAL cell
  } reg_sel_t;

  // Pending write: decoded target and raw write data.
  typedef struct packed {
    logic valid;
    reg_sel_t sel;
    logic [DATA_BITS-1:0] data;
  } pend_t;

  localparam int unsigned PEND_BITS = $bits(pend_t);

  // Reserved bits, unbuilt registers and modules or cells beyond the build decode as reserved.
  function automatic reg_sel_t decode_addr(input logic [REG_ADDR_BITS-1:0] addr,
                                           input logic health_hit);
    reg_sel_t sel;
    sel = '{kind: RK_RESERVED, mod_idx: '0, index: '0};
    if (addr[1:0] == 2'b00) begin
      if (addr == REG_ID) begin
        sel.kind = RK_ID;
      end else if (addr == REG_BUILD) begin
        sel.kind = RK_BUILD;
      end else if (addr == REG_CTRL) begin
        sel.kind = RK_CTRL;
      end else if (addr == REG_ORBIT_LEN) begin
        sel.kind = RK_ORBIT_LEN;
      end else if (addr == REG_BCR_VALUE) begin
        sel.kind = RK_BCR_VALUE;
      end else if (addr == REG_TRAIN_LEN) begin
        sel.kind = RK_TRAIN_LEN;
      end else if (addr == REG_ERR_CODE) begin
        sel.kind = RK_ERR_CODE;
      end else if (addr == REG_FC_STATUS) begin
        sel.kind = RK_FC_STATUS;
      end else if (addr == REG_MOD_STATE) begin
        sel.kind = RK_MOD_STATE;
      end else if (addr[15:6] == REG_TEST_PATTERN[15:6]) begin
        sel.kind  = RK_TEST_PATTERN;
        sel.index = CELL_IDX_BITS'(addr[5:2]);
      end else if ((addr[15:6] == REG_ALIGN_DELAY[15:6]) && (32'(addr[5:2]) < NUM_MODULES)) begin
        sel.kind    = RK_ALIGN_DELAY;
        sel.mod_idx = addr[5:2];
      end else if ((addr[15:6] == REG_SHIFT_IN[15:6]) && (32'(addr[5:2]) < NUM_MODULES)) begin
        sel.kind    = RK_SHIFT_IN;
        sel.mod_idx = addr[5:2];
      end else if ((addr[15:12] == REG_CAL[15:12]) && (32'(addr[11:8]) < NUM_MODULES)
                   && (32'(addr[7:2]) < NUM_CELLS)) begin
        sel.kind    = RK_CAL;
        sel.mod_idx = addr[11:8];
        sel.index   = addr[7:2];
      end else if (health_hit) begin
        sel.kind = (addr == REG_ERR_STATUS) ? RK_ERR_STATUS : RK_HEALTH;
      end
    end
    return sel;
  endfunction

  function automatic logic is_ro_kind(input reg_kind_e kind);
    return (kind == RK_ID) || (kind == RK_BUILD) || (kind == RK_FC_STATUS)
        || (kind == RK_MOD_STATE);
  endfunction

  function automatic logic sel_is(input reg_sel_t sel, input reg_kind_e kind,
                                  input int unsigned mod_idx, input int unsigned index);
    return (sel.kind == kind) && (32'(sel.mod_idx) == mod_idx) && (32'(sel.index) == index);
  endfunction

  // ---------------------------------------------------------------- request decision (cycle 0)
  reg_sel_t                      req_sel;
  logic     [ERR_FIELD_BITS-1:0] req_err;
  logic                          req_refused;
  logic                          wr_accept;
  logic                          locked;
  logic                          was_locked_q;  // locked in the previous cycle
  logic                          was_locked_mm;
  logic                          at_last_phase;
  logic                          commit;
  logic                          busy;
  pend_t                         pend_q;
  pend_t                         pend_d;
  logic                          pend_en;
  logic                          pend_mm;
  logic     [ ERR_CODE_BITS-1:0] err_code_q;
  logic     [ ERR_CODE_BITS-1:0] err_code_d;
  logic                          err_code_en;
  logic                          err_code_mm;

  assign locked         = timing.locked;
  assign at_last_phase  = locked && (timing.phase == LAST_PHASE);
  // Busy while an accepted write has not committed: a second write in one crossing, or a write
  // in the crossing after a phase-9 write. No limit before the lock.
  assign busy           = was_locked_q && pend_q.valid;

  assign health.rd_addr = bus.req_addr;
  assign req_sel        = decode_addr(bus.req_addr, health.rd_hit);

  always_comb begin
    req_err = ERR_NONE;
    if (req_sel.kind == RK_RESERVED) begin
      req_err = bus.req_write ? ERR_RESERVED_ADDR : ERR_READ_RESERVED;
    end else if (bus.req_write) begin
      if (is_ro_kind(req_sel.kind)) begin
        req_err = ERR_READ_ONLY;
      end else if ((req_sel.kind == RK_ALIGN_DELAY)
                   && !ctx.quarantined[req_sel.mod_idx[MODULE_IDX_BITS-1:0]]) begin
        req_err = ERR_ALIGN_ACTIVE;
      end else if (busy) begin
        req_err = ERR_WRITE_BUSY;
      end
    end
  end

  assign req_refused = bus.req_valid && (req_err != ERR_NONE);
  assign wr_accept   = bus.req_valid && bus.req_write && (req_err == ERR_NONE);

  trl_tmr_reg #(
      .WIDTH(1)
  ) u_was_locked (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (locked),
      .q_o       (was_locked_q),
      .mismatch_o(was_locked_mm)
  );

  // ERR_CODE keeps the first refusal; any accepted write to it clears it.
  always_comb begin
    err_code_en = 1'b0;
    err_code_d  = '0;
    if (wr_accept && (req_sel.kind == RK_ERR_CODE)) begin
      err_code_en = 1'b1;
    end else if (req_refused && (err_code_q == '0)) begin
      err_code_en = 1'b1;
      err_code_d  = {bus.req_addr, req_err};
    end
  end

  trl_tmr_reg #(
      .WIDTH(ERR_CODE_BITS)
  ) u_err_code (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (err_code_en),
      .d_i       (err_code_d),
      .q_o       (err_code_q),
      .mismatch_o(err_code_mm)
  );

  // Counter clear and ERR_STATUS write-1-to-clear act at once.
  assign health.clr = wr_accept && (req_sel.kind == RK_HEALTH);
  assign health.err_status_clr = (wr_accept && (req_sel.kind == RK_ERR_STATUS)) ?
      bus.req_wdata[ERR_STATUS_BITS-1:0] : '0;
  assign health.i2c_err = 1'b0;  // no I2C engine yet

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      health.reg_err <= 1'b0;
    end else begin
      health.reg_err <= req_refused;
    end
  end

  // ---------------------------------------------------------------- pending write
  // Every accepted write holds the single entry until the next phase 9 ends: that of its own
  // crossing, or of the next one when requested on phase 9. Only configuration is stored then;
  // ERR_CODE, ERR_STATUS and counter writes have acted at once and only hold the entry, so that
  // WRITE_BUSY applies to every write. Before the lock a write commits on the next cycle, and one
  // left from the cycle before the locking cycle commits on it.
  assign commit = pend_q.valid && (!was_locked_q || at_last_phase);

  always_comb begin
    pend_en = 1'b0;
    pend_d  = pend_q;
    if (wr_accept) begin
      pend_en = 1'b1;
      pend_d  = '{valid: 1'b1, sel: req_sel, data: bus.req_wdata};
    end else if (commit) begin
      pend_en = 1'b1;
      pend_d  = '0;
    end
  end

  trl_tmr_reg #(
      .WIDTH(PEND_BITS)
  ) u_pend (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (pend_en),
      .d_i       (pend_d),
      .q_o       (pend_q),
      .mismatch_o(pend_mm)
  );

  // ---------------------------------------------------------------- storage
  logic                                                        ctrl_q;
  logic [          BC_BITS-1:0]                                orbit_len_q;
  logic [          BC_BITS-1:0]                                bcr_value_q;
  logic [   TRAIN_LEN_BITS-1:0]                                train_len_q;
  logic [TEST_PATTERN_REGS-1:0][   TP_BITS-1:0]                test_pattern_q;
  logic [      NUM_MODULES-1:0][ALIGN_BITS-1:0]                align_delay_q;
  logic [      NUM_MODULES-1:0][SHIFT_BITS-1:0]                shift_in_q;
  logic [      NUM_MODULES-1:0][ NUM_CELLS-1:0][ CAL_BITS-1:0] cal_q;
  logic [      NUM_MODULES-1:0][ NUM_CELLS-1:0][ PED_BITS-1:0] pedestal;
  logic [      NUM_MODULES-1:0][ NUM_CELLS-1:0][GAIN_BITS-1:0] gain;

  logic                                                        ctrl_mm;
  logic                                                        orbit_len_mm;
  logic                                                        bcr_value_mm;
  logic                                                        train_len_mm;
  logic [TEST_PATTERN_REGS-1:0]                                test_pattern_mm;
  logic [      NUM_MODULES-1:0]                                align_delay_mm;
  logic [      NUM_MODULES-1:0]                                shift_in_mm;
  logic [      NUM_MODULES-1:0][ NUM_CELLS-1:0]                cal_mm;
  logic [         CAL_BITS-1:0]                                cal_wdata;

  assign cal_wdata = {pend_q.data[CAL_GAIN_LSB+:GAIN_BITS], pend_q.data[PED_BITS-1:0]};

  trl_regfile_field #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .commit_i  (commit && sel_is(pend_q.sel, RK_CTRL, 0, 0)),
      .data_i    (pend_q.data[0]),
      .q_o       (ctrl_q),
      .mismatch_o(ctrl_mm)
  );

  trl_regfile_field #(
      .WIDTH      (BC_BITS),
      .RESET_VALUE(BC_BITS'(ORBIT_LEN_RESET))
  ) u_orbit_len (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .commit_i  (commit && sel_is(pend_q.sel, RK_ORBIT_LEN, 0, 0)),
      .data_i    (pend_q.data[BC_BITS-1:0]),
      .q_o       (orbit_len_q),
      .mismatch_o(orbit_len_mm)
  );

  trl_regfile_field #(
      .WIDTH      (BC_BITS),
      .RESET_VALUE('0)
  ) u_bcr_value (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .commit_i  (commit && sel_is(pend_q.sel, RK_BCR_VALUE, 0, 0)),
      .data_i    (pend_q.data[BC_BITS-1:0]),
      .q_o       (bcr_value_q),
      .mismatch_o(bcr_value_mm)
  );

  trl_regfile_field #(
      .WIDTH      (TRAIN_LEN_BITS),
      .RESET_VALUE(TRAIN_LEN_BITS'(TRAIN_LEN_RESET))
  ) u_train_len (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .commit_i  (commit && sel_is(pend_q.sel, RK_TRAIN_LEN, 0, 0)),
      .data_i    (pend_q.data[TRAIN_LEN_BITS-1:0]),
      .q_o       (train_len_q),
      .mismatch_o(train_len_mm)
  );

  for (genvar k = 0; k < TEST_PATTERN_REGS; k++) begin : g_test_pattern
    trl_regfile_field #(
        .WIDTH      (TP_BITS),
        .RESET_VALUE('0)
    ) u_reg (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .commit_i  (commit && sel_is(pend_q.sel, RK_TEST_PATTERN, 0, k)),
        .data_i    (pend_q.data[TP_BITS-1:0]),
        .q_o       (test_pattern_q[k]),
        .mismatch_o(test_pattern_mm[k])
    );
  end

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_module
    trl_regfile_field #(
        .WIDTH      (ALIGN_BITS),
        .RESET_VALUE('0)
    ) u_align_delay (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .commit_i  (commit && sel_is(pend_q.sel, RK_ALIGN_DELAY, m, 0)),
        .data_i    (pend_q.data[ALIGN_BITS-1:0]),
        .q_o       (align_delay_q[m]),
        .mismatch_o(align_delay_mm[m])
    );

    trl_regfile_field #(
        .WIDTH      (SHIFT_BITS),
        .RESET_VALUE('0)
    ) u_shift_in (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .commit_i  (commit && sel_is(pend_q.sel, RK_SHIFT_IN, m, 0)),
        .data_i    (pend_q.data[SHIFT_BITS-1:0]),
        .q_o       (shift_in_q[m]),
        .mismatch_o(shift_in_mm[m])
    );

    for (genvar c = 0; c < NUM_CELLS; c++) begin : g_cell
      trl_regfile_field #(
          .WIDTH      (CAL_BITS),
          .RESET_VALUE(CAL_RESET)
      ) u_cal (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .commit_i  (commit && sel_is(pend_q.sel, RK_CAL, m, c)),
          .data_i    (cal_wdata),
          .q_o       (cal_q[m][c]),
          .mismatch_o(cal_mm[m][c])
      );

      assign pedestal[m][c] = cal_q[m][c][PED_BITS-1:0];
      assign gain[m][c]     = cal_q[m][c][CAL_BITS-1-:GAIN_BITS];
    end
  end

  // ---------------------------------------------------------------- configuration outputs
  assign cfg.report_corrected = ctrl_q;
  assign cfg.orbit_len        = orbit_len_q;
  assign cfg.bcr_value        = bcr_value_q;
  assign cfg.train_len        = train_len_q;
  assign cfg.test_pattern     = test_pattern_q;  // register k holds codes 3k..3k+2, LSB first
  assign cfg.align_delay      = align_delay_q;
  assign cfg.shift_in         = shift_in_q;
  assign cfg.pedestal         = pedestal;
  assign cfg.gain             = gain;

  // ---------------------------------------------------------------- context access hook
  // No context register exists yet; CTX_CMD, CTX_STATUS, STAGE_CRC and the windows decode as
  // reserved. They will be forwarded here and answered by trl_ctx.
  assign ctx.req_valid        = 1'b0;
  assign ctx.req_write        = 1'b0;
  assign ctx.req_addr         = '0;
  assign ctx.req_wdata        = '0;

  // ---------------------------------------------------------------- read pipeline
  // Cycle 0 decides and samples the health data, cycle 1 selects per module (CAL) and among the
  // small registers, cycle 2 selects the module; the response is valid in cycle 3.
  typedef struct packed {
    logic                      write;
    reg_sel_t                  sel;
    logic [ERR_FIELD_BITS-1:0] err;
    logic [DATA_BITS-1:0]      data;   // health read data in stage A, selected data in stage B
  } rd_stage_t;

  logic      [ RSP_STAGES-1:0]               stage_valid_q;
  logic                                      stage_valid_mm;
  rd_stage_t                                 stage_a_q;
  rd_stage_t                                 stage_b_q;
  rd_stage_t                                 stage_b_d;
  logic      [NUM_MODULES-1:0][CAL_BITS-1:0] cal_row_q;
  logic      [NUM_MODULES-1:0][CAL_BITS-1:0] cal_row_d;
  logic      [   CAL_BITS-1:0]               cal_word;
  logic      [  DATA_BITS-1:0]               rdata_d;

  trl_tmr_reg #(
      .WIDTH(RSP_STAGES)
  ) u_stage_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ({stage_valid_q[RSP_STAGES-2:0], bus.req_valid}),
      .q_o       (stage_valid_q),
      .mismatch_o(stage_valid_mm)
  );

  // Stage A.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_a_q <= '0;
    end else if (bus.req_valid) begin
      stage_a_q.write <= bus.req_write;
      stage_a_q.sel   <= req_sel;
      stage_a_q.err   <= req_err;
      stage_a_q.data  <= health.rd_data;
    end
  end

  // Stage B: 48-to-1 CAL select per module, and the small registers.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      cal_row_d[m] = '0;
      for (int unsigned c = 0; c < NUM_CELLS; c++) begin
        if (stage_a_q.sel.index == CELL_IDX_BITS'(c)) begin
          cal_row_d[m] = cal_q[m][c];
        end
      end
    end
  end

  always_comb begin
    stage_b_d      = stage_a_q;
    stage_b_d.data = '0;
    unique case (stage_a_q.sel.kind)
      RK_ID:                    stage_b_d.data = ID_VALUE;
      RK_BUILD:                 stage_b_d.data = BUILD_VALUE;
      RK_CTRL:                  stage_b_d.data = DATA_BITS'(ctrl_q);
      RK_ORBIT_LEN:             stage_b_d.data = DATA_BITS'(orbit_len_q);
      RK_BCR_VALUE:             stage_b_d.data = DATA_BITS'(bcr_value_q);
      RK_TRAIN_LEN:             stage_b_d.data = DATA_BITS'(train_len_q);
      RK_ERR_CODE: begin
        stage_b_d.data = {
          err_code_q[ERR_CODE_BITS-1-:REG_ADDR_BITS],
          ERR_GAP_BITS'(0),
          err_code_q[ERR_FIELD_BITS-1:0]
        };
      end
      RK_FC_STATUS:             stage_b_d.data = DATA_BITS'(timing.locked);
      RK_MOD_STATE: begin
        stage_b_d.data = (DATA_BITS'(ctx.sel_staging) << MOD_STATE_STAGING_LSB) | DATA_BITS'(ctx.quarantined);
      end
      RK_TEST_PATTERN: begin
        stage_b_d.data = DATA_BITS'(test_pattern_q[stage_a_q.sel.index[TP_IDX_BITS-1:0]]);
      end
      RK_ALIGN_DELAY: begin
        stage_b_d.data = DATA_BITS'(align_delay_q[stage_a_q.sel.mod_idx[MODULE_IDX_BITS-1:0]]);
      end
      RK_SHIFT_IN: begin
        stage_b_d.data = DATA_BITS'(shift_in_q[stage_a_q.sel.mod_idx[MODULE_IDX_BITS-1:0]]);
      end
      RK_ERR_STATUS, RK_HEALTH: stage_b_d.data = stage_a_q.data;
      default:                  stage_b_d.data = '0;  // reserved and CAL
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_b_q <= '0;
      cal_row_q <= '0;
    end else if (stage_valid_q[0]) begin
      stage_b_q <= stage_b_d;
      cal_row_q <= cal_row_d;
    end
  end

  // Stage C: module select and response.
  assign cal_word = cal_row_q[stage_b_q.sel.mod_idx[MODULE_IDX_BITS-1:0]];

  always_comb begin
    rdata_d = stage_b_q.data;
    if (stage_b_q.sel.kind == RK_CAL) begin
      rdata_d = DATA_BITS'({
        cal_word[CAL_BITS-1-:GAIN_BITS], CAL_GAP_BITS'(0), cal_word[PED_BITS-1:0]
      });
    end
    if (stage_b_q.write || (stage_b_q.err != ERR_NONE)) begin
      rdata_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bus.rsp_ok    <= 1'b0;
      bus.rsp_err   <= '0;
      bus.rsp_rdata <= '0;
    end else if (stage_valid_q[1]) begin
      bus.rsp_ok    <= stage_b_q.err == ERR_NONE;
      bus.rsp_err   <= stage_b_q.err;
      bus.rsp_rdata <= rdata_d;
    end
  end

  assign bus.rsp_valid = stage_valid_q[RSP_STAGES-1];

  // ---------------------------------------------------------------- voter mismatch
  // Two-stage OR tree over every triplicated register.
  logic [NUM_MODULES-1:0] module_mm_q;
  logic                   misc_mm_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      module_mm_q          <= '0;
      misc_mm_q            <= 1'b0;
      health.mismatch_regs <= 1'b0;
    end else begin
      for (int unsigned m = 0; m < NUM_MODULES; m++) begin
        module_mm_q[m] <= (|cal_mm[m]) || align_delay_mm[m] || shift_in_mm[m];
      end
      misc_mm_q <= ctrl_mm || orbit_len_mm || bcr_value_mm || train_len_mm
          || (|test_pattern_mm) || err_code_mm || was_locked_mm || pend_mm
          || stage_valid_mm;
      health.mismatch_regs <= (|module_mm_q) || misc_mm_q;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Context responses: no context register is forwarded yet. Timing: only lock and phase used.
  logic unused_inputs;
  assign unused_inputs = ^{ctx.rsp_valid, ctx.rsp_ok, ctx.rsp_err, ctx.rsp_rdata,
                           timing.xing_start, timing.xing_slot, timing.evt, health.err_status};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Exactly one response per request, within 4 cycles (the master waits for it).
  localparam int unsigned RSP_MAX = 4;
  logic       outstanding_q;
  logic [2:0] age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      age_q         <= '0;
    end else if (bus.req_valid) begin
      outstanding_q <= 1'b1;
      age_q         <= 3'd1;
    end else if (bus.rsp_valid) begin
      outstanding_q <= 1'b0;
      age_q         <= '0;
    end else if (outstanding_q) begin
      age_q <= age_q + 3'd1;
    end
  end

  a_req_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus.req_valid |-> !outstanding_q || bus.rsp_valid);
  a_rsp_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus.rsp_valid |-> outstanding_q);
  a_rsp_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q && !bus.rsp_valid |-> age_q < 3'(RSP_MAX));

  // A refused write loads nothing and clears nothing.
  a_refused_write_inert :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_refused && bus.req_write |-> !health.clr && (health.err_status_clr == '0)
      && !(err_code_en && (err_code_d == '0)) && !(pend_en && pend_d.valid && !pend_q.valid));

  // The same on the pending entry, from flop snapshots, so that the check does not depend on how
  // the simulator samples forced inputs.
  logic  refused_q;
  logic  commit_q;
  pend_t pend_prev_q;

  always_ff @(posedge clk_i) begin
    refused_q   <= req_refused && bus.req_write;
    commit_q    <= commit;
    pend_prev_q <= pend_q;
  end

  a_refused_write_keeps_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refused_q && !commit_q |-> (pend_q.valid == pend_prev_q.valid)
      && (pend_q.sel == pend_prev_q.sel) && (pend_q.data == pend_prev_q.data));
  a_refused_write_at_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused_q && commit_q |-> !pend_q.valid);

  // The pending write is never overwritten before it commits.
  a_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_accept |-> !pend_q.valid || commit);
`endif
endmodule
