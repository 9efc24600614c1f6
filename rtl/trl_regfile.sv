// Triplicated register file behind the register bus: address decode and refusals, the pending
// write committed at the crossing boundary, the configuration outputs, the context registers and
// windows forwarded to trl_ctx; the read pipeline's datapath is trl_regfile_read.
module trl_regfile
  import trl_pkg::*;
  import trl_regfile_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input tmr_rst_t                               rst_tmr_ni,       // one per TMR copy
          trl_timing_if.unit                      timing,
          trl_reg_if.slave                        bus,
          trl_cfg_if.regs                         cfg,
          trl_ctx_acc_if.regs                     ctx,
          trl_health_if.regs                      health,
    // I2C target's own errors (partial word, time-out): not bus requests
    input logic                                   i2c_err_i,
    input logic               [              7:0] i2c_code_i,
    input logic               [REG_ADDR_BITS-1:0] i2c_addr_i,
    input logic                                   i2c_wdog_trip_i,
    input logic                                   i2c_mismatch_i
);
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(CYCLES_PER_XING - 1);
  localparam logic [CAL_BITS-1:0] CAL_RESET = {GAIN_BITS'(512), PED_BITS'(0)};
  localparam int unsigned CTX_AGE_BITS = $clog2(CTX_RSP_MAX + 1);
  localparam int unsigned CTX_WIN_BANKS_MAX = 12;  // address room of CTX_WIN: 0x4000..0x6FFF
  localparam logic [REG_ADDR_BITS-1:0] CTX_WIN_STRIDE = 16'h0400;
  localparam logic [REG_ADDR_BITS-1:0] CTX_WIN_LIMIT = REG_CTX_WIN
      + REG_ADDR_BITS'(CTX_WIN_BANKS_MAX) * CTX_WIN_STRIDE;
  localparam int unsigned STAGE_WIN_LSB = 10;  // STAGE_WIN: 0x7C00..0x7FFF

  // Pending write: decoded target, address (for trl_ctx) and raw write data.
  typedef struct packed {
    logic                     valid;
    reg_sel_t                 sel;
    logic [REG_ADDR_BITS-1:0] addr;
    logic [DATA_BITS-1:0]     data;
  } pend_t;

  localparam int unsigned PEND_BITS = $bits(pend_t);

  // CTX_CMD, CTX_STATUS, STAGE_CRC and the window regions; trl_ctx decodes banks and words in them.
  function automatic logic is_ctx_addr(input logic [REG_ADDR_BITS-1:0] addr);
    return (addr[1:0] == 2'b00) && ((addr == REG_CTX_CMD) || (addr == REG_CTX_STATUS)
        || (addr == REG_STAGE_CRC) || ((addr >= REG_CTX_WIN) && (addr < CTX_WIN_LIMIT))
        || (addr[REG_ADDR_BITS-1:STAGE_WIN_LSB] == REG_STAGE_WIN[REG_ADDR_BITS-1:STAGE_WIN_LSB]));
  endfunction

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
      end else if (is_ctx_addr(addr)) begin
        sel.kind = RK_CTX;
      end else if (addr == REG_WDOG_LAST) begin
        sel.kind = RK_WDOG_LAST;
      end else if (health_hit) begin
        // every counter index of trl_health, CORR_CNT and UNCORR_CNT [N] (staging) included
        sel.kind = (addr == REG_ERR_STATUS) ? RK_ERR_STATUS : RK_HEALTH;
      end
    end
    return sel;
  endfunction

  function automatic logic is_ro_kind(input reg_kind_e kind);
    return (kind == RK_ID) || (kind == RK_BUILD) || (kind == RK_FC_STATUS)
        || (kind == RK_MOD_STATE) || (kind == RK_WDOG_LAST);
  endfunction

  function automatic logic sel_is(input reg_sel_t sel, input reg_kind_e kind,
                                  input int unsigned mod_idx, input int unsigned index);
    return (sel.kind == kind) && (32'(sel.mod_idx) == mod_idx) && (32'(sel.index) == index);
  endfunction

  // ---------------------------------------------------------------- request decision (cycle 0)
  typedef struct packed {
    logic                     valid;
    logic [ADDR_MOD_BITS-1:0] module_idx;
  } cmd_commit_t;

  localparam int unsigned CMD_COMMIT_BITS = $bits(cmd_commit_t);

  reg_sel_t                         req_sel;
  logic                             ctx_hit;  // request to a context address
  logic        [ERR_FIELD_BITS-1:0] own_err;  // the register file's own refusal
  logic        [ERR_FIELD_BITS-1:0] ctx_err;  // trl_ctx's refusal of a context write
  logic        [ERR_FIELD_BITS-1:0] req_err;
  logic        [   NUM_MODULES-1:0] align_allowed;
  cmd_commit_t                      cmd_commit_q;
  cmd_commit_t                      cmd_commit_d;
  logic                             cmd_commit_en;
  logic                             cmd_commit_mm;
  logic                             ctx_rd_refused;  // context read answered refused (or late)
  logic        [ERR_FIELD_BITS-1:0] ctx_rd_err;
  logic        [ REG_ADDR_BITS-1:0] ctx_rd_addr;
  logic                             async_valid;
  logic                             req_refused;
  logic                             wr_accept;
  logic                             locked;
  logic                             was_locked_q;  // locked in the previous cycle
  logic                             was_locked_mm;
  logic                             at_last_phase;
  logic                             commit;
  logic                             busy;
  pend_t                            pend_q;
  pend_t                            pend_d;
  logic                             pend_en;
  logic                             pend_mm;
  logic        [ ERR_CODE_BITS-1:0] err_code_q;
  logic        [ ERR_CODE_BITS-1:0] err_code_d;
  logic                             err_code_en;
  logic                             err_code_mm;

  assign locked         = timing.locked;
  assign at_last_phase  = locked && (timing.phase == LAST_PHASE);
  // Busy while an accepted write has not committed: a second write in one crossing, or a write
  // in the crossing after a phase-9 write. No limit before the lock.
  assign busy           = locked && pend_q.valid;

  assign health.rd_addr = bus.req_addr;
  assign req_sel        = decode_addr(bus.req_addr, health.rd_hit);
  assign ctx_hit        = is_ctx_addr(bus.req_addr);

  // A COMMIT delivered to trl_ctx at the end of phase 9 is applied at the step, the end of the next
  // phase 0, so align_ok does not show it in that cycle; an ALIGN_DELAY write accepted then would
  // be in force after the commit entered CHECKING. The delivered COMMIT refuses it until the step.
  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_align_allowed
    assign align_allowed[m] = ctx.align_ok[m]
        && !(cmd_commit_q.valid && (32'(cmd_commit_q.module_idx) == m));
  end

  always_comb begin
    own_err = ERR_NONE;
    if (req_sel.kind == RK_RESERVED) begin
      own_err = bus.req_write ? ERR_RESERVED_ADDR : ERR_READ_RESERVED;
    end else if (bus.req_write) begin
      if (is_ro_kind(req_sel.kind) || (bus.req_addr == REG_CTX_STATUS)) begin
        own_err = ERR_READ_ONLY;
      end else if ((req_sel.kind == RK_ALIGN_DELAY)
                   && !align_allowed[req_sel.mod_idx[MODULE_IDX_BITS-1:0]]) begin
        own_err = ERR_ALIGN_ACTIVE;
      end else if (busy) begin
        own_err = ERR_WRITE_BUSY;
      end
    end
  end

  // When several refusals apply, the lowest code is given.
  assign ctx_err = (ctx_hit && bus.req_write) ? ctx.wr_err : ERR_NONE;
  assign req_err = (own_err == ERR_NONE) ? ctx_err :
      ((ctx_err == ERR_NONE) || (own_err < ctx_err)) ? own_err : ctx_err;

  assign req_refused = bus.req_valid && (req_err != ERR_NONE);
  assign wr_accept = bus.req_valid && bus.req_write && (req_err == ERR_NONE);

  assign ctx.req_valid = bus.req_valid && ctx_hit;
  assign ctx.req_write = bus.req_write;
  assign ctx.req_addr = bus.req_addr;
  assign ctx.req_wdata = bus.req_wdata;
  assign ctx.wr_accept = wr_accept && ctx_hit;

  trl_tmr_reg #(
      .WIDTH(1)
  ) u_was_locked (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (locked),
      .q_o       (was_locked_q),
      .mismatch_o(was_locked_mm)
  );

  // ERR_CODE keeps the first error: a refusal of this cycle's request, a refused context read, else
  // an asynchronous error of trl_health (commit result, watchdog). Any accepted write clears it; an
  // asynchronous error in the cycle of the clear is kept.
  assign async_valid = health.async_err && (health.async_code != ERR_NONE);

  always_comb begin
    err_code_en = 1'b0;
    err_code_d  = '0;
    if (req_refused && (err_code_q == '0)) begin
      err_code_en = 1'b1;
      err_code_d  = {bus.req_addr, req_err};
    end else if (ctx_rd_refused && (err_code_q == '0)) begin
      err_code_en = 1'b1;
      err_code_d  = {ctx_rd_addr, ctx_rd_err};
    end else if (i2c_err_i && (err_code_q == '0)) begin
      // the target never requests in the cycle it reports, so no bus refusal competes
      err_code_en = 1'b1;
      err_code_d  = {i2c_addr_i, i2c_code_i};
    end else if (wr_accept && (req_sel.kind == RK_ERR_CODE)) begin
      err_code_en = 1'b1;
      err_code_d  = async_valid ? {health.async_addr, health.async_code} : '0;
    end else if (async_valid && (err_code_q == '0)) begin
      err_code_en = 1'b1;
      err_code_d  = {health.async_addr, health.async_code};
    end
  end

  trl_tmr_reg #(
      .WIDTH(ERR_CODE_BITS)
  ) u_err_code (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (err_code_en),
      .d_i       (err_code_d),
      .q_o       (err_code_q),
      .mismatch_o(err_code_mm)
  );

  // Counter clear and ERR_STATUS write-1-to-clear act at once.
  assign health.clr = wr_accept && (req_sel.kind == RK_HEALTH);
  assign health.err_status_clr = (wr_accept && (req_sel.kind == RK_ERR_STATUS)) ?
      bus.req_wdata[ERR_STATUS_BITS-1:0] : '0;
  assign health.i2c_err = i2c_err_i;
  assign health.wdog_trip_i2c = i2c_wdog_trip_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      health.reg_err <= 1'b0;
    end else begin
      health.reg_err <= req_refused || ctx_rd_refused;
    end
  end

  // ---------------------------------------------------------------- pending write
  // Every accepted write holds the single entry until the next phase 9 ends: that of its own
  // crossing, or of the next one when requested on phase 9. Only configuration is stored then;
  // ERR_CODE, ERR_STATUS and counter writes have acted at once and only hold the entry, so that
  // WRITE_BUSY applies to every write. While unlocked (before the lock, after a phase trip) a
  // write commits on the next cycle; one accepted on the locking cycle, at the end of its phase 9.
  assign commit = pend_q.valid && (!locked || at_last_phase);

  always_comb begin
    pend_en = 1'b0;
    pend_d  = pend_q;
    if (wr_accept) begin
      pend_en = 1'b1;
      pend_d  = '{valid: 1'b1, sel: req_sel, addr: bus.req_addr, data: bus.req_wdata};
    end else if (commit) begin
      pend_en = 1'b1;
      pend_d  = '0;
    end
  end

  trl_tmr_reg #(
      .WIDTH(PEND_BITS)
  ) u_pend (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (pend_en),
      .d_i       (pend_d),
      .q_o       (pend_q),
      .mismatch_o(pend_mm)
  );

  // The context write is delivered to trl_ctx on the cycle its entry commits.
  assign ctx.wr_commit = commit && (pend_q.sel.kind == RK_CTX);
  assign ctx.wr_addr   = pend_q.addr;
  assign ctx.wr_data   = pend_q.data;

  // Delivered COMMIT m, until the step that applies it (after the lock; ALIGN_DELAY guard above).
  always_comb begin
    cmd_commit_en = 1'b0;
    cmd_commit_d  = '0;
    if (ctx.wr_commit && (pend_q.addr == REG_CTX_CMD)
        && (pend_q.data[CTX_OP_BITS-1:0] == CTX_OP_COMMIT)) begin
      cmd_commit_en = 1'b1;
      cmd_commit_d  = '{valid: 1'b1, module_idx: pend_q.data[CTX_ARG_LSB+:CTX_ARG_BITS]};
    end else if (cmd_commit_q.valid && timing.xing_start && was_locked_q) begin
      cmd_commit_en = 1'b1;
    end
  end

  trl_tmr_reg #(
      .WIDTH(CMD_COMMIT_BITS)
  ) u_cmd_commit (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (cmd_commit_en),
      .d_i       (cmd_commit_d),
      .q_o       (cmd_commit_q),
      .mismatch_o(cmd_commit_mm)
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
      .rst_ni    (rst_tmr_ni),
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
      .rst_ni    (rst_tmr_ni),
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
      .rst_ni    (rst_tmr_ni),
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
      .rst_ni    (rst_tmr_ni),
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
        .rst_ni    (rst_tmr_ni),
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
        .rst_ni    (rst_tmr_ni),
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
        .rst_ni    (rst_tmr_ni),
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
          .rst_ni    (rst_tmr_ni),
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

  // ---------------------------------------------------------------- context reads
  // A context read waits for trl_ctx's response (within CTX_RSP_MAX cycles) and answers the bus
  // the cycle after. Should none come, the read is answered as reserved, so the bus never hangs.
  typedef struct packed {
    logic                     valid;
    logic [CTX_AGE_BITS-1:0]  age;    // cycles since the request
    logic [REG_ADDR_BITS-1:0] addr;
  } ctx_rd_t;

  localparam int unsigned CTX_RD_BITS = $bits(ctx_rd_t);

  ctx_rd_t ctx_rd_q;
  ctx_rd_t ctx_rd_d;
  logic    ctx_rd_mm;
  logic    ctx_rd_start;
  logic    ctx_rsp_take;
  logic    ctx_rsp_late;
  logic    ctx_done;

  assign ctx_rd_start = bus.req_valid && !bus.req_write && ctx_hit;
  assign ctx_rsp_take = ctx_rd_q.valid && ctx.rsp_valid;
  assign ctx_rsp_late = ctx_rd_q.valid && !ctx.rsp_valid
      && (ctx_rd_q.age == CTX_AGE_BITS'(CTX_RSP_MAX));
  assign ctx_done = ctx_rsp_take || ctx_rsp_late;
  assign ctx_rd_refused = ctx_rsp_late || (ctx_rsp_take && !ctx.rsp_ok);
  assign ctx_rd_err = ctx_rsp_take ? ctx.rsp_err : ERR_READ_RESERVED;
  assign ctx_rd_addr = ctx_rd_q.addr;

  always_comb begin
    ctx_rd_d = ctx_rd_q;
    if (ctx_rd_start) begin
      ctx_rd_d = '{valid: 1'b1, age: CTX_AGE_BITS'(1), addr: bus.req_addr};
    end else if (ctx_done) begin
      ctx_rd_d = '0;
    end else if (ctx_rd_q.valid) begin
      ctx_rd_d.age = ctx_rd_q.age + CTX_AGE_BITS'(1);
    end
  end

  trl_tmr_reg #(
      .WIDTH(CTX_RD_BITS)
  ) u_ctx_rd (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ctx_rd_d),
      .q_o       (ctx_rd_q),
      .mismatch_o(ctx_rd_mm)
  );

  // ---------------------------------------------------------------- read pipeline
  // Request to response in RSP_STAGES cycles; context reads leave the pipeline and re-enter it at
  // its last stage. The stage valid bits are triplicated here, the datapath is trl_regfile_read.
  logic [RSP_STAGES-1:0] stage_valid_q;
  logic [RSP_STAGES-1:0] stage_valid_d;
  logic                  stage_valid_mm;

  assign stage_valid_d = {
    stage_valid_q[RSP_STAGES-2] || ctx_done,
    stage_valid_q[RSP_STAGES-3:0],
    bus.req_valid && !ctx_rd_start
  };

  trl_tmr_reg #(
      .WIDTH(RSP_STAGES)
  ) u_stage_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (stage_valid_d),
      .q_o       (stage_valid_q),
      .mismatch_o(stage_valid_mm)
  );

  trl_regfile_read u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (bus.req_valid),
      .req_write_i     (bus.req_write),
      .req_sel_i       (req_sel),
      .req_err_i       (req_err),
      .health_rd_data_i(health.rd_data),
      .stage_a_valid_i (stage_valid_q[0]),
      .stage_b_valid_i (stage_valid_q[1]),
      .ctx_done_i      (ctx_done),
      .ctx_refused_i   (ctx_rd_refused),
      .ctx_err_i       (ctx_rd_err),
      .ctx_rdata_i     (ctx.rsp_rdata),
      .ctrl_i          (ctrl_q),
      .orbit_len_i     (orbit_len_q),
      .bcr_value_i     (bcr_value_q),
      .train_len_i     (train_len_q),
      .err_code_i      (err_code_q),
      .locked_i        (timing.locked),
      .quarantined_i   (ctx.quarantined),
      .sel_staging_i   (ctx.sel_staging),
      .test_pattern_i  (test_pattern_q),
      .align_delay_i   (align_delay_q),
      .shift_in_i      (shift_in_q),
      .cal_i           (cal_q),
      .rsp_ok_o        (bus.rsp_ok),
      .rsp_err_o       (bus.rsp_err),
      .rsp_rdata_o     (bus.rsp_rdata)
  );

  assign bus.rsp_valid = stage_valid_q[RSP_STAGES-1];

  // ---------------------------------------------------------------- voter mismatch
  // Two-stage OR tree over every triplicated register. The I2C target's report is registered in
  // the target, so it joins at the second stage: both reach trl_health two cycles after the
  // copies differ (trl_health aligns the units' reports on this latency).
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
          || stage_valid_mm || ctx_rd_mm || cmd_commit_mm;
      health.mismatch_regs <= (|module_mm_q) || misc_mm_q || i2c_mismatch_i;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Timing: lock, phase and crossing start used. ERR_STATUS is read through rd_data.
  logic unused_inputs;
  assign unused_inputs = ^{timing.xing_slot, timing.evt, timing.bc_zero_next, health.err_status};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
