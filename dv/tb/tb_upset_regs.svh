// Upsets in one copy of every triplicated register of the slow-control unit, trl_health and the clear
// FSM: flip and peek blocks per instance (Test access names; generate indices must be constant), the
// regs_upset and clear_upset tests, and the flip trace that test_upset_wide uses.

// Register addresses (16 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Register classes: the regs_upset list first, then the other upset_wide targets (peek only).
typedef enum int {
  RU_WAS_LOCKED,
  RU_ERR_CODE,
  RU_PEND,
  RU_CMD_COMMIT,
  RU_CTRL,
  RU_ORBIT_LEN,
  RU_BCR_VALUE,
  RU_TRAIN_LEN,
  RU_TEST_PATTERN,
  RU_ALIGN_DELAY,
  RU_SHIFT_IN,
  RU_CAL,
  RU_CTX_RD,
  RU_STAGE_VALID,
  RU_TGT_CTL,
  RU_TGT_WDOG,
  RU_TGT_ERR,
  RU_TGT_SCL_FILT,
  RU_TGT_SDA_FILT,
  RU_H_ASYNC,
  RU_H_WDOG_LAST,
  RU_H_CNT,
  RU_H_ERR_STATUS,
  RU_X_QUARANTINE,  // first class regs_upset does not flip
  RU_X_SEL_STAGING,
  RU_X_COMMIT_TARGET,
  RU_X_FC_PHASE,
  RU_X_FC_EVT,
  RU_X_MAC_XMETA,
  RU_X_FMT_S1_XMETA,
  RU_X_FMT_S2_XMETA,
  RU_X_PACK_CAP_FLAGS,
  RU_X_ALLOC_START,
  RU_X_ALLOC_DEFICIT,
  RU_C_STATE,  // clear FSM (clear_upset)
  RU_C_JOB,
  RU_C_REPORT,
  RU_C_ROW,
  RU_C_WDOG,
  RU_C_DRAIN,
  RU_CLASSES
} ru_class_e;

// g_cnt instances, one per counter of the register map: FRAME_ERR_CNT per module, CORR_CNT and
// UNCORR_CNT per bank, FC_CODE_ERR, FC_PHASE_ERR, TRAIN_DROP, VOTER_MISMATCH, WDOG_TRIP.
localparam int RU_HEALTH_CNTS = NUM_MODULES + 2 * NUM_BANKS + 5;
localparam int RU_VAL_BITS = 256;  // peek width; wider registers are compared on these bits

function automatic int ru_class_count(input int c);
  case (c)
    RU_TEST_PATTERN: return TEST_PATTERN_REGS;
    RU_ALIGN_DELAY, RU_SHIFT_IN: return NUM_MODULES;
    RU_CAL: return NUM_MODULES * NUM_CELLS;
    RU_H_CNT: return RU_HEALTH_CNTS;
    RU_X_MAC_XMETA: return UPSET_XMETA;
    default: return 1;
  endcase
endfunction

function automatic int ru_class_base(input int c);
  int base;
  base = 0;
  for (int i = 0; i < c; i++) base += ru_class_count(i);
  return base;
endfunction

localparam int RU_FLIP_CLASSES = RU_X_QUARANTINE;
localparam int RU_REGS = ru_class_base(RU_CLASSES);
localparam int RU_FLIP_REGS = ru_class_base(RU_FLIP_CLASSES);
localparam int RU_TEST_PATTERN_BASE = ru_class_base(RU_TEST_PATTERN);
localparam int RU_ALIGN_BASE = ru_class_base(RU_ALIGN_DELAY);
localparam int RU_SHIFT_BASE = ru_class_base(RU_SHIFT_IN);
localparam int RU_CAL_BASE = ru_class_base(RU_CAL);
localparam int RU_CNT_BASE = ru_class_base(RU_H_CNT);
localparam int RU_XMETA_BASE = ru_class_base(RU_X_MAC_XMETA);

function automatic string ru_class_name(input int c);
  case (c)
    RU_WAS_LOCKED:       return "u_i2c.u_regfile.u_was_locked";
    RU_ERR_CODE:         return "u_i2c.u_regfile.u_err_code";
    RU_PEND:             return "u_i2c.u_regfile.u_pend";
    RU_CMD_COMMIT:       return "u_i2c.u_regfile.u_cmd_commit";
    RU_CTRL:             return "u_i2c.u_regfile.u_ctrl.u_reg";
    RU_ORBIT_LEN:        return "u_i2c.u_regfile.u_orbit_len.u_reg";
    RU_BCR_VALUE:        return "u_i2c.u_regfile.u_bcr_value.u_reg";
    RU_TRAIN_LEN:        return "u_i2c.u_regfile.u_train_len.u_reg";
    RU_TEST_PATTERN:     return "u_i2c.u_regfile.g_test_pattern[k].u_reg.u_reg";
    RU_ALIGN_DELAY:      return "u_i2c.u_regfile.g_module[m].u_align_delay.u_reg";
    RU_SHIFT_IN:         return "u_i2c.u_regfile.g_module[m].u_shift_in.u_reg";
    RU_CAL:              return "u_i2c.u_regfile.g_module[m].g_cell[c].u_cal.u_reg";
    RU_CTX_RD:           return "u_i2c.u_regfile.u_ctx_rd";
    RU_STAGE_VALID:      return "u_i2c.u_regfile.u_stage_valid";
    RU_TGT_CTL:          return "u_i2c.u_target.u_ctl";
    RU_TGT_WDOG:         return "u_i2c.u_target.u_wdog";
    RU_TGT_ERR:          return "u_i2c.u_target.u_err";
    RU_TGT_SCL_FILT:     return "u_i2c.u_target.u_scl.u_filt";
    RU_TGT_SDA_FILT:     return "u_i2c.u_target.u_sda.u_filt";
    RU_H_ASYNC:          return "u_health.u_async";
    RU_H_WDOG_LAST:      return "u_health.u_wdog_last";
    RU_H_CNT:            return "u_health.g_cnt[i].u_cnt";
    RU_H_ERR_STATUS:     return "u_health.u_err_status";
    RU_X_QUARANTINE:     return "u_ctx.u_quarantine";
    RU_X_SEL_STAGING:    return "u_ctx.u_sel_staging";
    RU_X_COMMIT_TARGET:  return "u_ctx.u_commit_target";
    RU_X_FC_PHASE:       return "u_fc.u_phase";
    RU_X_FC_EVT:         return "u_fc.u_evt";
    RU_X_MAC_XMETA:      return "u_mac.g_xmeta[i].u_xmeta";
    RU_X_FMT_S1_XMETA:   return "u_fmt.u_s1_xmeta";
    RU_X_FMT_S2_XMETA:   return "u_fmt.u_s2_xmeta";
    RU_X_PACK_CAP_FLAGS: return "u_pack.u_cap_flags";
    RU_X_ALLOC_START:    return "u_pack.u_alloc.u_start";
    RU_X_ALLOC_DEFICIT:  return "u_pack.u_alloc.u_deficit";
    RU_C_STATE:          return "u_ctx.u_clear.u_state";
    RU_C_JOB:            return "u_ctx.u_clear.u_job";
    RU_C_REPORT:         return "u_ctx.u_clear.u_report";
    RU_C_ROW:            return "u_ctx.u_clear.u_row";
    RU_C_WDOG:           return "u_ctx.u_clear.u_wdog";
    RU_C_DRAIN:          return "u_ctx.u_clear.u_drain";
    default:             return "?";
  endcase
endfunction

function automatic int ru_class_of(input int id);
  for (int c = RU_CLASSES - 1; c >= 0; c--) if (id >= ru_class_base(c)) return c;
  return 0;
endfunction

// Instance name with its indices, e.g. "u_i2c.u_regfile.g_module[2].g_cell[17].u_cal.u_reg".
function automatic string ru_name(input int id);
  int c;
  int k;
  c = ru_class_of(id);
  k = id - ru_class_base(c);
  case (c)
    RU_TEST_PATTERN:
    return $sformatf("u_i2c.u_regfile.g_test_pattern[%0d].u_reg.u_reg", k);
    RU_ALIGN_DELAY: return $sformatf("u_i2c.u_regfile.g_module[%0d].u_align_delay.u_reg", k);
    RU_SHIFT_IN: return $sformatf("u_i2c.u_regfile.g_module[%0d].u_shift_in.u_reg", k);
    RU_CAL:
    return $sformatf(
        "u_i2c.u_regfile.g_module[%0d].g_cell[%0d].u_cal.u_reg", k / NUM_CELLS, k % NUM_CELLS
    );
    RU_H_CNT: return $sformatf("u_health.g_cnt[%0d].u_cnt", k);
    RU_X_MAC_XMETA: return $sformatf("u_mac.g_xmeta[%0d].u_xmeta", k);
    default: return ru_class_name(c);
  endcase
endfunction

// ---------------------------------------------------------------- flip and peek blocks
logic [RU_VAL_BITS-1:0] ru_val     [RU_REGS][TMR_COPIES];  // copy_q[i] of every instance
int                     ru_width   [RU_REGS];
int                     ru_flip_reg = -1;
int                     ru_flip_copy = 0;
int                     ru_flip_bit = 0;
int                     ru_flip_id = 0;

// flip: the instance takes part in regs_upset (else peek only)
`define RU_REG(id, reg_path, flip) \
  if (flip) begin : g_flip \
    always @(ru_flip_id) if (ru_flip_reg == (id)) `TB_FLIP(reg_path, ru_flip_copy, ru_flip_bit); \
  end \
  assign ru_width[id] = $bits(reg_path.copy_q[0]); \
  assign ru_val[id][0] = RU_VAL_BITS'(reg_path.copy_q[0]); \
  assign ru_val[id][1] = RU_VAL_BITS'(reg_path.copy_q[1]); \
  assign ru_val[id][2] = RU_VAL_BITS'(reg_path.copy_q[2]);

`ifndef TB_TOP_NETLIST  // the whole top is its netlist: no copy to flip or peek
if (1) begin : g_ru_regfile
  `RU_REG(ru_class_base(RU_WAS_LOCKED), dut.u_i2c.u_regfile.u_was_locked, 1)
end
if (1) begin : g_ru_err_code
  `RU_REG(ru_class_base(RU_ERR_CODE), dut.u_i2c.u_regfile.u_err_code, 1)
end
if (1) begin : g_ru_pend
  `RU_REG(ru_class_base(RU_PEND), dut.u_i2c.u_regfile.u_pend, 1)
end
if (1) begin : g_ru_cmd_commit
  `RU_REG(ru_class_base(RU_CMD_COMMIT), dut.u_i2c.u_regfile.u_cmd_commit, 1)
end
if (1) begin : g_ru_ctrl
  `RU_REG(ru_class_base(RU_CTRL), dut.u_i2c.u_regfile.u_ctrl.u_reg, 1)
end
if (1) begin : g_ru_orbit_len
  `RU_REG(ru_class_base(RU_ORBIT_LEN), dut.u_i2c.u_regfile.u_orbit_len.u_reg, 1)
end
if (1) begin : g_ru_bcr_value
  `RU_REG(ru_class_base(RU_BCR_VALUE), dut.u_i2c.u_regfile.u_bcr_value.u_reg, 1)
end
if (1) begin : g_ru_train_len
  `RU_REG(ru_class_base(RU_TRAIN_LEN), dut.u_i2c.u_regfile.u_train_len.u_reg, 1)
end
for (genvar k = 0; k < TEST_PATTERN_REGS; k++) begin : g_ru_test_pattern
  `RU_REG(RU_TEST_PATTERN_BASE + k, dut.u_i2c.u_regfile.g_test_pattern[k].u_reg.u_reg, 1)
end
for (genvar m = 0; m < NUM_MODULES; m++) begin : g_ru_module
  if (1) begin : g_align
    `RU_REG(RU_ALIGN_BASE + m, dut.u_i2c.u_regfile.g_module[m].u_align_delay.u_reg, 1)
  end
  if (1) begin : g_shift
    `RU_REG(RU_SHIFT_BASE + m, dut.u_i2c.u_regfile.g_module[m].u_shift_in.u_reg, 1)
  end
  for (genvar c = 0; c < NUM_CELLS; c++) begin : g_cell
    `RU_REG(RU_CAL_BASE + NUM_CELLS * m + c, dut.u_i2c.u_regfile.g_module[m].g_cell[c].u_cal.u_reg,
            1)
  end
end
if (1) begin : g_ru_ctx_rd
  `RU_REG(ru_class_base(RU_CTX_RD), dut.u_i2c.u_regfile.u_ctx_rd, 1)
end
if (1) begin : g_ru_stage_valid
  `RU_REG(ru_class_base(RU_STAGE_VALID), dut.u_i2c.u_regfile.u_stage_valid, 1)
end
if (1) begin : g_ru_tgt_ctl
  `RU_REG(ru_class_base(RU_TGT_CTL), dut.u_i2c.u_target.u_ctl, 1)
end
if (1) begin : g_ru_tgt_wdog
  `RU_REG(ru_class_base(RU_TGT_WDOG), dut.u_i2c.u_target.u_wdog, 1)
end
if (1) begin : g_ru_tgt_err
  `RU_REG(ru_class_base(RU_TGT_ERR), dut.u_i2c.u_target.u_err, 1)
end
if (1) begin : g_ru_tgt_scl
  `RU_REG(ru_class_base(RU_TGT_SCL_FILT), dut.u_i2c.u_target.u_scl.u_filt, 1)
end
if (1) begin : g_ru_tgt_sda
  `RU_REG(ru_class_base(RU_TGT_SDA_FILT), dut.u_i2c.u_target.u_sda.u_filt, 1)
end
if (1) begin : g_ru_h_async
  `RU_REG(ru_class_base(RU_H_ASYNC), dut.u_health.u_async, 1)
end
if (1) begin : g_ru_h_wdog_last
  `RU_REG(ru_class_base(RU_H_WDOG_LAST), dut.u_health.u_wdog_last, 1)
end
for (genvar i = 0; i < RU_HEALTH_CNTS; i++) begin : g_ru_h_cnt
  `RU_REG(RU_CNT_BASE + i, dut.u_health.g_cnt[i].u_cnt, 1)
end
if (1) begin : g_ru_h_err_status
  `RU_REG(ru_class_base(RU_H_ERR_STATUS), dut.u_health.u_err_status, 1)
end
// upset_wide targets outside the list: peek only, flipped by upset_copy
if (1) begin : g_ru_x_quarantine
  `RU_REG(ru_class_base(RU_X_QUARANTINE), dut.u_ctx.u_quarantine, 0)
end
if (1) begin : g_ru_x_sel_staging
  `RU_REG(ru_class_base(RU_X_SEL_STAGING), dut.u_ctx.u_sel_staging, 0)
end
if (1) begin : g_ru_x_commit_target
  `RU_REG(ru_class_base(RU_X_COMMIT_TARGET), dut.u_ctx.u_commit_target, 0)
end
`ifndef TB_FC_NETLIST
if (1) begin : g_ru_x_fc_phase
  `RU_REG(ru_class_base(RU_X_FC_PHASE), dut.u_fc.u_phase, 0)
end
if (1) begin : g_ru_x_fc_evt
  `RU_REG(ru_class_base(RU_X_FC_EVT), dut.u_fc.u_evt, 0)
end
`endif
for (genvar i = 0; i < UPSET_XMETA; i++) begin : g_ru_x_xmeta
  `RU_REG(RU_XMETA_BASE + i, dut.u_mac.g_xmeta[i].u_xmeta, 0)
end
if (1) begin : g_ru_x_s1_xmeta
  `RU_REG(ru_class_base(RU_X_FMT_S1_XMETA), dut.u_fmt.u_s1_xmeta, 0)
end
if (1) begin : g_ru_x_s2_xmeta
  `RU_REG(ru_class_base(RU_X_FMT_S2_XMETA), dut.u_fmt.u_s2_xmeta, 0)
end
if (1) begin : g_ru_x_cap_flags
  `RU_REG(ru_class_base(RU_X_PACK_CAP_FLAGS), dut.u_pack.u_cap_flags, 0)
end
if (1) begin : g_ru_x_alloc_start
  `RU_REG(ru_class_base(RU_X_ALLOC_START), dut.u_pack.u_alloc.u_start, 0)
end
if (1) begin : g_ru_x_alloc_deficit
  `RU_REG(ru_class_base(RU_X_ALLOC_DEFICIT), dut.u_pack.u_alloc.u_deficit, 0)
end
// clear FSM: flipped by clear_upset only
if (1) begin : g_ru_c_state
  `RU_REG(ru_class_base(RU_C_STATE), dut.u_ctx.u_clear.u_state, 1)
end
if (1) begin : g_ru_c_job
  `RU_REG(ru_class_base(RU_C_JOB), dut.u_ctx.u_clear.u_job, 1)
end
if (1) begin : g_ru_c_report
  `RU_REG(ru_class_base(RU_C_REPORT), dut.u_ctx.u_clear.u_report, 1)
end
if (1) begin : g_ru_c_row
  `RU_REG(ru_class_base(RU_C_ROW), dut.u_ctx.u_clear.u_row, 1)
end
if (1) begin : g_ru_c_wdog
  `RU_REG(ru_class_base(RU_C_WDOG), dut.u_ctx.u_clear.u_wdog, 1)
end
if (1) begin : g_ru_c_drain
  `RU_REG(ru_class_base(RU_C_DRAIN), dut.u_ctx.u_clear.u_drain, 1)
end
`endif
`undef RU_REG

// ---------------------------------------------------------------- flip bookkeeping
// A flip is made on the cycle being driven last (cycle - 1), so it is in the copy during that
// cycle; the next edge either corrects it (the copies read the old value) or loads the register
// (write or count in that cycle: the copies read a new value).
typedef struct {
  int     id;
  int     copy;
  int     bit_idx;
  longint at_cycle;  // cycle the flipped copy is in
  int     at_xing;
  int     at_phase;
  logic [RU_VAL_BITS-1:0] old_value;
} ru_flip_t;

ru_flip_t ru_pending[$];  // flips waiting for the edge that ends their cycle
int ru_n_corrected = 0;
int ru_n_loaded = 0;
int ru_n_uncorrected = 0;
bit ru_log;  // +UPSET_LOG: one line per flip, per load of a flipped register and per count step
initial ru_log = $test$plusargs("UPSET_LOG");
int ru_voter_cnt = -1;  // g_cnt instance of VOTER_MISMATCH_CNT, found by ru_find_voter_cnt
logic [RU_VAL_BITS-1:0] ru_cnt_last[RU_HEALTH_CNTS];  // voted value at the last edge
initial for (int i = 0; i < RU_HEALTH_CNTS; i++) ru_cnt_last[i] = '0;  // counters reset to 0
longint ru_last_flip_cycle = -1;
int ru_last_flip_id = -1;
longint ru_voter_steps[$];  // cycles whose ending edge stepped VOTER_MISMATCH_CNT (backdoor)

function automatic bit ru_agree(input int id);
  return ru_val[id][0] == ru_val[id][1] && ru_val[id][1] == ru_val[id][2];
endfunction

function automatic logic [RU_VAL_BITS-1:0] ru_mask(input int id);
  return (ru_width[id] >= RU_VAL_BITS) ? '1 : (RU_VAL_BITS'(1) << ru_width[id]) - 1;
endfunction

// Record a flip already scheduled (upset_copy or ru_flip) on instance id.
function automatic void ru_note_flip(input int id, input int copy, input int bit_idx);
  ru_flip_t f;
  int prev;
  f.id = id;
  f.copy = copy;
  f.bit_idx = bit_idx % ru_width[id];
  f.at_cycle = cycle - 1;
  f.at_xing = (phase == 0) ? xing - 1 : xing;
  f.at_phase = (phase == 0) ? CYCLES_PER_XING - 1 : phase - 1;
  f.old_value = ru_val[id][(copy+1)%TMR_COPIES];
  if (!ru_agree(id))
    fail($sformatf("%s copies differ before a flip: %h %h %h", ru_name(id), ru_val[id][0],
                   ru_val[id][1], ru_val[id][2]));
  if (ru_log) begin
    prev = (ru_last_flip_cycle < 0) ? -1 : int'(f.at_cycle - ru_last_flip_cycle);
    $display("UPLOG flip cycle %0d (%0d, %0d) %s copy %0d bit %0d, %0d cycles after %s",
             f.at_cycle, f.at_xing, f.at_phase, ru_name(id), copy, f.bit_idx, prev,
             (ru_last_flip_id < 0) ? "none" : ru_name(ru_last_flip_id));
  end
  ru_last_flip_cycle = f.at_cycle;
  ru_last_flip_id = id;
  ru_pending.push_back(f);
endfunction

// Flip one bit of one copy of instance id (regs_upset list) on the cycle being driven last.
function automatic void ru_flip(input int id, input int copy, input int bit_idx);
  ru_flip_unnoted(id, copy, bit_idx);
  ru_note_flip(id, copy % TMR_COPIES, bit_idx);
endfunction

// upset_copy's flips of registers these blocks also flip; its callers note their own.
function automatic void ru_flip_unnoted(input int id, input int copy, input int bit_idx);
  ru_flip_reg = id;
  ru_flip_copy = copy % TMR_COPIES;
  ru_flip_bit = bit_idx;
  ru_flip_id++;
endfunction

// upset_wide targets (upset_target_e and upset_copy's index) as instances here.
function automatic int ru_upset_id(input int target, input int index);
  int cal_cell;
  case (index % UPSET_CAL_CELLS)  // the cells of the CAL block in tb_top
    0: cal_cell = 0;
    1: cal_cell = 17;
    2: cal_cell = 30;
    default: cal_cell = 47;
  endcase
  case (target)
    UP_QUARANTINE: return ru_class_base(RU_X_QUARANTINE);
    UP_SEL_STAGING: return ru_class_base(RU_X_SEL_STAGING);
    UP_COMMIT_TARGET: return ru_class_base(RU_X_COMMIT_TARGET);
    UP_FC_PHASE: return ru_class_base(RU_X_FC_PHASE);
    UP_FC_EVT: return ru_class_base(RU_X_FC_EVT);
    UP_MAC_XMETA: return RU_XMETA_BASE + index % UPSET_XMETA;
    UP_FMT_S1_XMETA: return ru_class_base(RU_X_FMT_S1_XMETA);
    UP_FMT_S2_XMETA: return ru_class_base(RU_X_FMT_S2_XMETA);
    UP_PACK_CAP_FLAGS: return ru_class_base(RU_X_PACK_CAP_FLAGS);
    UP_ALLOC_START: return ru_class_base(RU_X_ALLOC_START);
    UP_ALLOC_DEFICIT: return ru_class_base(RU_X_ALLOC_DEFICIT);
    UP_CTRL: return ru_class_base(RU_CTRL);
    UP_ORBIT_LEN: return ru_class_base(RU_ORBIT_LEN);
    UP_CAL:
    return RU_CAL_BASE + NUM_CELLS * ((index / UPSET_CAL_CELLS) % NUM_MODULES) + cal_cell;
    default: return RU_CNT_BASE + index % UPSET_HEALTH_CNT;
  endcase
endfunction

// After each edge: flips whose cycle it ended are corrected or loaded; VOTER_MISMATCH_CNT steps.
always @(cycle_done) begin
  while (ru_pending.size() != 0 && cycle > ru_pending[0].at_cycle + 1) begin
    ru_flip_t f;
    f = ru_pending.pop_front();
    if (!ru_agree(f.id)) begin
      ru_n_uncorrected++;
      fail($sformatf("%s copy %0d bit %0d flipped in (%0d, %0d): copies differ after the edge (%h %h %h)",
                     ru_name(f.id), f.copy, f.bit_idx, f.at_xing, f.at_phase, ru_val[f.id][0],
                     ru_val[f.id][1], ru_val[f.id][2]));
    end else if (((ru_val[f.id][0] ^ f.old_value) & ru_mask(f.id)) == 0) begin
      ru_n_corrected++;
    end else begin
      ru_n_loaded++;
      if (ru_log)
        $display("UPLOG loaded cycle %0d %s: %h -> %h", f.at_cycle, ru_name(f.id), f.old_value,
                 ru_val[f.id][0]);
    end
  end
  for (int i = 0; i < RU_HEALTH_CNTS; i++) begin
    if (ru_agree(RU_CNT_BASE + i) && ru_val[RU_CNT_BASE+i][0] != ru_cnt_last[i]) begin
      ru_cnt_last[i] = ru_val[RU_CNT_BASE+i][0];
      if (i == ru_voter_cnt) ru_voter_steps.push_back(cycle - 1);
      if (ru_log)
        $display("UPLOG count cycle %0d g_cnt[%0d] %0d, %0d cycles after the last flip", cycle - 1,
                 i, ru_cnt_last[i], cycle - 1 - ru_last_flip_cycle);
    end
  end
end

// The g_cnt instance that reads as VOTER_MISMATCH_CNT: the only one whose value is n (n > 1 chosen
// so that no other counter holds it), or -1.
function automatic int ru_find_voter_cnt(input int unsigned n);
  int found;
  found = -1;
  for (int i = 0; i < RU_HEALTH_CNTS; i++) begin
    if (ru_val[RU_CNT_BASE+i][0] == RU_VAL_BITS'(n)) begin
      if (found >= 0) return -1;
      found = i;
    end
  end
  return found;
endfunction

// Any instance: the regs_upset list through its own blocks, the other upset_wide targets through
// upset_copy.
function automatic void ru_flip_any(input int id, input int copy, input int bit_idx);
  int c;
  c = ru_class_of(id);
  if (id < RU_FLIP_REGS) begin
    ru_flip(id, copy, bit_idx);
    return;
  end
  case (c)
    RU_X_QUARANTINE: upset_copy(UP_QUARANTINE, copy, bit_idx);
    RU_X_SEL_STAGING: upset_copy(UP_SEL_STAGING, copy, bit_idx);
    RU_X_COMMIT_TARGET: upset_copy(UP_COMMIT_TARGET, copy, bit_idx);
    RU_X_FC_PHASE: upset_copy(UP_FC_PHASE, copy, bit_idx);
    RU_X_FC_EVT: upset_copy(UP_FC_EVT, copy, bit_idx);
    RU_X_MAC_XMETA: upset_copy(UP_MAC_XMETA, copy, bit_idx, id - RU_XMETA_BASE);
    RU_X_FMT_S1_XMETA: upset_copy(UP_FMT_S1_XMETA, copy, bit_idx);
    RU_X_FMT_S2_XMETA: upset_copy(UP_FMT_S2_XMETA, copy, bit_idx);
    RU_X_PACK_CAP_FLAGS: upset_copy(UP_PACK_CAP_FLAGS, copy, bit_idx);
    RU_X_ALLOC_START: upset_copy(UP_ALLOC_START, copy, bit_idx);
    default: upset_copy(UP_ALLOC_DEFICIT, copy, bit_idx);
  endcase
  ru_note_flip(id, copy % TMR_COPIES, bit_idx);
endfunction

task automatic ru_bus_idle();
  /*verilator no_inline_task*/
  while (reg_q.size() != 0 || reg_cur != null) tick();
endtask

// Leaves (xing, phase) as the next cycle to drive, so that a flip now is in cycle
// (x, p) = (land_xing, land_phase).
task automatic ru_run_to_land(input int land_xing, input int land_phase);
  /*verilator no_inline_task*/
  if (land_phase == CYCLES_PER_XING - 1) run_to(land_xing + 1, 0);
  else run_to(land_xing, land_phase + 1);
endtask

task automatic ru_read_voter(output int unsigned v);
  /*verilator no_inline_task*/
  int unsigned model_v;
  reg_read_unchecked(REG_VOTER_MISMATCH_CNT, v, model_v);
endtask

// ---------------------------------------------------------------- diagnosis (+RU_DIAG)
// How VOTER_MISMATCH_CNT counts flips: the edge that steps it after one flip per unit, two flips
// d cycles apart, a flip in the commit cycle of a write to the same register and a flip of the
// counter in the cycle it steps. Prints DIAG lines; fails nothing by itself.
task automatic ru_diag_step(input string what, input int unsigned count_before, input int flips);
  /*verilator no_inline_task*/
  int unsigned v;
  run_xings(2);
  ru_bus_idle();
  ru_read_voter(v);
  $display("DIAG %s: %0d flips, VOTER_MISMATCH_CNT +%0d", what, flips, v - count_before);
endtask

task automatic ru_diag();
  /*verilator no_inline_task*/
  int unsigned v;
  int unit_ids[$];
  int steps_before;
  int id_a;
  int id_b;
  int x;
  reg_op op;
  unit_ids = {
      ru_class_base(RU_CTRL),
      RU_CAL_BASE + 5,
      RU_TEST_PATTERN_BASE + 3,
      ru_class_base(RU_PEND),
      ru_class_base(RU_TGT_CTL),
      ru_class_base(RU_TGT_SCL_FILT),
      RU_CNT_BASE + 0,
      ru_class_base(RU_H_ERR_STATUS),
      ru_class_base(RU_X_QUARANTINE),
      ru_class_base(RU_X_FC_PHASE),
      ru_class_base(RU_X_ALLOC_DEFICIT),
      RU_XMETA_BASE + 1,
      ru_class_base(RU_X_FMT_S1_XMETA)
  };
  // find the counter: six spaced flips of CTRL
  for (int i = 0; i < 6; i++) begin
    run_xings(1);
    ru_run_to_land(xing, 2);
    ru_flip(ru_class_base(RU_CTRL), i, 0);
  end
  run_xings(2);
  ru_read_voter(v);
  ru_voter_cnt = ru_find_voter_cnt(v);
  $display("DIAG VOTER_MISMATCH_CNT %0d after 6 flips, g_cnt[%0d]", v, ru_voter_cnt);
  if (ru_voter_cnt < 0) return;
  // one flip per unit: the edge that steps the counter, in cycles after the flip's cycle
  foreach (unit_ids[a]) begin
    for (int k = 0; k < 3; k++) begin
      run_xings(1);
      ru_read_voter(v);
      ru_run_to_land(xing + 1, 2 + 3 * k);
      steps_before = ru_voter_steps.size();
      ru_flip_any(unit_ids[a], k, k);
      run_xings(2);
      $display("DIAG single %s phase %0d: %0d steps, first %0d cycles after the flip", ru_name(
               unit_ids[a]), 2 + 3 * k, ru_voter_steps.size() - steps_before,
               (ru_voter_steps.size() > steps_before) ?
               int'(ru_voter_steps[steps_before] - ru_last_flip_cycle) : -1);
      ru_diag_step($sformatf("single %s", ru_name(unit_ids[a])), v, 1);
    end
  end
  // two flips d cycles apart, every pair of units
  for (int d = 1; d <= 4; d++) begin
    foreach (unit_ids[a]) begin
      foreach (unit_ids[b]) begin
        if (a == b) continue;
        id_a = unit_ids[a];
        id_b = unit_ids[b];
        run_xings(1);
        ru_read_voter(v);
        ru_run_to_land(xing + 1, 1);
        ru_flip_any(id_a, a, 1);
        repeat (d) tick();
        ru_flip_any(id_b, b, 1);
        ru_diag_step($sformatf("pair %s then %s %0d cycles later", ru_name(id_a), ru_name(id_b), d),
                     v, 2);
      end
    end
  end
  // a flip in the commit cycle (end of phase 9) of a write to the same register, and one cycle before
  for (int k = 0; k < 2; k++) begin
    for (int j = 0; j < 5; j++) begin
      int addr;
      int id;
      int unsigned data;
      case (j)
        0: begin
          addr = REG_CTRL;
          id = ru_class_base(RU_CTRL);
          data = lcg_range(rng, 0, 1);
        end
        1: begin
          addr = REG_ORBIT_LEN;
          id = ru_class_base(RU_ORBIT_LEN);
          data = lcg_range(rng, 3000, 3563);
        end
        2: begin
          addr = REG_TEST_PATTERN + 4 * 3;
          id = RU_TEST_PATTERN_BASE + 3;
          data = lcg_next(rng);
        end
        3: begin
          addr = REG_CAL + 4 * 5;
          id = RU_CAL_BASE + 5;
          data = 32'(lcg_range(rng, 0, 31));
          data |= 32'(lcg_range(rng, 256, 1023)) << 16;
        end
        default: begin
          addr = REG_SHIFT_IN + 4;
          id = RU_SHIFT_BASE + 1;
          data = lcg_range(rng, 0, 3);
        end
      endcase
      run_xings(1);
      ru_read_voter(v);
      x = xing + 1;
      op = reg_at(x, 3, 1, addr, data, 0);
      ru_run_to_land(x, (k == 0) ? 9 : 8);
      ru_flip(id, j, j);
      ru_diag_step($sformatf("%s flipped in phase %0d of its write's commit crossing (write at %0d, %0d)",
                             ru_name(id), (k == 0) ? 9 : 8, op.req_xing, op.req_phase), v, 1);
    end
  end
  // the counter flipped in the cycle whose edge steps it for an earlier flip, and around it
  for (int off = -1; off <= 2; off++) begin
    run_xings(1);
    ru_read_voter(v);
    ru_run_to_land(xing + 1, 1);
    steps_before = ru_voter_steps.size();
    ru_flip(ru_class_base(RU_CTRL), 0, 0);
    tick();
    while (ru_voter_steps.size() == steps_before) tick();
    // the step's cycle is behind us; land the next flip relative to it
    x = int'(ru_voter_steps[steps_before] - ru_last_flip_cycle);  // cycles flip -> step
    ru_diag_step("CTRL alone (the reference step)", v, 1);
    run_xings(1);
    ru_read_voter(v);
    ru_run_to_land(xing + 1, 1);
    ru_flip(ru_class_base(RU_CTRL), 1, 0);
    repeat (x + off) tick();
    ru_flip(RU_CNT_BASE + ru_voter_cnt, 2, 3);
    ru_diag_step($sformatf("CTRL, then the counter %0d cycles later (its step %0d cycles after CTRL)",
                           x + off, x), v, 2);
  end
  $display("DIAG flips corrected %0d, loaded %0d, left uncorrected %0d", ru_n_corrected,
           ru_n_loaded, ru_n_uncorrected);
endtask

// ---------------------------------------------------------------- regs_upset
// One bit of one copy of one register of the list at a time, under traffic and configuration
// writes, landing on a random phase but never in the commit cycle (end of phase 9) of a write;
// other loads in the flip's cycle (write buffer, counts) are seen from the copies and counted.
// Checks: every frame (scoreboard), no copy left different after the edge, VOTER_MISMATCH_CNT one
// up per flip (read a crossing after each), alarm_o high throughout once the first mismatch is
// counted, ERR_STATUS besides VOTER as the model, every CAL cell and the sweep as the model.
bit ru_alarm_watch = 0;
longint ru_alarm_cycles = 0;

always @(cycle_done) begin
  if (ru_alarm_watch) begin
    ru_alarm_cycles++;
    if (alarm !== 1'b1) fail("alarm_o dropped during the upsets (ERR_STATUS.VOTER is sticky)");
  end
end

// Flips of instance id: every bit, but one per CAL cell (over a module's cells every bit) and
// four per counter (every bit over four counters).
int ru_plan_q[$];  // id * 1024 + bit

function automatic void ru_plan(input int id);
  int c;
  int k;
  int w;
  c = ru_class_of(id);
  k = id - ru_class_base(c);
  w = ru_width[id];
  if (c == RU_CAL) ru_plan_q.push_back(id * 1024 + (k % NUM_CELLS + 5 * (k / NUM_CELLS)) % w);
  else if (c == RU_H_CNT)
    for (int j = 0; j < 4; j++) ru_plan_q.push_back(id * 1024 + (4 * k + j) % w);
  else for (int b = 0; b < w; b++) ru_plan_q.push_back(id * 1024 + b);
endfunction

task automatic test_regs_upset();
  /*verilator no_inline_task*/
  int swap;
  int j;
  int n_class[RU_FLIP_CLASSES];
  int n_copy[TMR_COPIES];
  int n_flips;
  int n_phase[CYCLES_PER_XING];
  int n_moved;  // flips moved off a write's commit cycle
  int n_one_step;
  int id;
  int bit_idx;
  int copy;
  int land;
  int x;
  int steps_before;
  int loaded_before;
  int unsigned v;
  int unsigned model_v;
  int unsigned expected;
  reg_op op;
  // configuration away from its reset values; every module quarantined since reset
  for (int m = 0; m < NUM_MODULES; m++) set_align(m, lcg_range(rng, 0, 15));
  reg_write(REG_TRAIN_LEN, lcg_range(rng, 2, 8), 0);
  reg_write(REG_ORBIT_LEN, lcg_range(rng, 100, 3563), 0);
  reg_write(REG_BCR_VALUE, lcg_range(rng, 0, 19), 0);
  for (int i = 0; i < 12; i++) random_config_write(-1);
  ru_bus_idle();
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.02, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.05;
  set_state(random_mask(20), '0);
  for (int i = 0; i < RU_FLIP_REGS; i++) begin
    if (ru_width[i] > RU_VAL_BITS)
      $display("NOTE %s is %0d bits: copies compared on bits 0..%0d", ru_name(i), ru_width[i],
               RU_VAL_BITS - 1);
    ru_plan(i);
  end
  for (int i = ru_plan_q.size() - 1; i > 0; i--) begin  // register order at random
    j = lcg_range(rng, 0, i);
    swap = ru_plan_q[i];
    ru_plan_q[i] = ru_plan_q[j];
    ru_plan_q[j] = swap;
  end
  for (int c = 0; c < RU_FLIP_CLASSES; c++) n_class[c] = 0;
  for (int i = 0; i < TMR_COPIES; i++) n_copy[i] = 0;
  for (int p = 0; p < CYCLES_PER_XING; p++) n_phase[p] = 0;
  n_flips = 0;
  n_moved = 0;
  n_one_step = 0;
  expected = 0;
  foreach (ru_plan_q[i]) begin
    id = ru_plan_q[i] / 1024;
    bit_idx = ru_plan_q[i] % 1024;
    copy = lcg_range(rng, 0, TMR_COPIES - 1);
    if (reg_q.size() == 0 && lcg_range(rng, 0, 7) == 0) random_config_write(xing + 1);
    x = xing + 1;
    land = lcg_range(rng, 0, CYCLES_PER_XING - 1);
    ru_run_to_land(x, land);
    // a write committing at the end of this crossing loads its register on this edge
    if (land == CYCLES_PER_XING - 1 && write_commit_xing.exists(x)) begin
      tick();
      x++;
      land = 0;
      n_moved++;
    end
    steps_before = ru_voter_steps.size();
    loaded_before = ru_n_loaded;
    ru_flip(id, copy, bit_idx);
    n_flips++;
    n_class[ru_class_of(id)]++;
    n_copy[copy]++;
    n_phase[land]++;
    expected++;
    // read a crossing after the flip: VOTER_MISMATCH_CNT one up
    op = reg_at(x + 1, land, 0, REG_VOTER_MISMATCH_CNT, 0, 0);
    op.no_check = 1;
    reg_wait_done(op);
    v = op.rsp_rdata;
    if (v != expected) begin
      fail($sformatf(
           "VOTER_MISMATCH_CNT %0d after %0d flips: %s copy %0d bit %0d in (%0d, %0d)%s",
           v,
           n_flips,
           ru_name(id),
           copy,
           bit_idx,
           x,
           land,
           (ru_n_loaded != loaded_before) ? ", loaded in that cycle" : ""
           ));
      expected = v;  // one report per miss
    end
    if (n_flips == 1) begin
      if (alarm !== 1'b1) fail("alarm_o low a crossing after the first voter mismatch");
      ru_alarm_watch = 1;
    end
    if (ru_voter_cnt < 0 && v >= 8) ru_voter_cnt = ru_find_voter_cnt(v);
    else if (ru_voter_cnt >= 0 && ru_voter_steps.size() == steps_before + 1) n_one_step++;
  end
  ru_bus_idle();
  run_xings(2);
  ru_read_voter(v);
  for (int c = 0; c < RU_FLIP_CLASSES; c++) begin
    if (n_class[c] != 0)
      $display("FIGURE regs_upset %s: %0d flips over %0d instances, %0d bits wide%s", ru_class_name(
               c), n_class[c], ru_class_count(c), ru_width[ru_class_base(c)],
               (ru_class_count(c) > 1) ? " (instance 0)" : "");
  end
  $display(
      "FIGURE regs_upset: %0d single-copy flips (copies %0d/%0d/%0d), VOTER_MISMATCH_CNT %0d (expected %0d)",
      n_flips, n_copy[0], n_copy[1], n_copy[2], v, n_flips);
  $display(
      "FIGURE regs_upset: corrected on the next edge %0d, loaded on it (write buffer or count) %0d, left different %0d, moved off a write's commit cycle %0d",
      ru_n_corrected, ru_n_loaded, ru_n_uncorrected, n_moved);
  $display("FIGURE regs_upset: flip phases 0..9: %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
           n_phase[0], n_phase[1], n_phase[2], n_phase[3], n_phase[4], n_phase[5], n_phase[6],
           n_phase[7], n_phase[8], n_phase[9]);
  $display("FIGURE regs_upset: backdoor g_cnt[%0d] stepped once for %0d flips; alarm_o high %0d cycles",
           ru_voter_cnt, n_one_step, ru_alarm_cycles);
  if (v != n_flips) fail($sformatf("VOTER_MISMATCH_CNT %0d, %0d flips", v, n_flips));
  reg_read_unchecked(REG_ERR_STATUS, v, model_v);
  if (!v[ERRS_VOTER]) fail($sformatf("ERR_STATUS %02h without VOTER after upsets", v));
  if ((v & ~(32'h1 << ERRS_VOTER)) != model_v)
    fail($sformatf("ERR_STATUS %02h, the model %02h besides VOTER", v, model_v));
  // every CAL cell against the model (the sweep reads one per module)
  for (int m = 0; m < NUM_MODULES; m++)
  for (int c = 0; c < NUM_CELLS; c++) reg_read(REG_CAL + 256 * m + 4 * c, v, 0);
  // clear what the model does not know, so the end-of-test sweep compares the rest
  ru_alarm_watch = 0;
  reg_write(REG_VOTER_MISMATCH_CNT, 0, 0);
  reg_write(REG_ERR_STATUS, 32'h1 << ERRS_VOTER, 0);
  run_xings(2);
  reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
  reg_read(REG_ERR_STATUS, v, 0);
endtask

task automatic run_regs_upset();
  /*verilator no_inline_task*/
  start(-1, 3, FC_BCR);
  if ($test$plusargs("RU_DIAG")) begin
    set_traffic(TR_MIX, 0.4, 0.0);
    set_fc_rates(0.02, 0.05, 0.0, 0.0);
    fc_p_link_reset = 0.0;
    set_state(random_mask(20), '0);
    ru_diag();
    $display("RESULT FAIL test=regs_upset seed=%0d: diagnosis run", seed);
    $finish;
  end
  test_regs_upset();
  finish_test();
endtask
// ---------------------------------------------------------------- clear_upset
// One bit of one copy of a clear FSM register (trl_top.u_ctx.u_clear) at a time under traffic,
// every bit three times: engine idle, in a staging clear's run, in a module clear's wait or run.
// Checks: every frame (scoreboard), no copy left different after the edge, VOTER_MISMATCH_CNT one
// up per flip (read a crossing after each), every clear done with CTX_STATUS as the model.
localparam int RU_CLEAR_BASE = ru_class_base(RU_C_STATE);
localparam int RU_CLEAR_END = ru_class_base(RU_CLASSES);

task automatic test_clear_upset();
  /*verilator no_inline_task*/
  int plan[$];  // (id * 1024 + bit) * 4 + kind
  int n_kind[3];
  int n_class[RU_CLASSES];
  int n_flips;
  int id;
  int bit_idx;
  int copy;
  int kind;
  int land;
  int x;
  int k;
  int m;
  int j;
  int swap;
  int n_busy;
  int unsigned v;
  int unsigned model_v;
  string where;
  reg_op op;
  set_state('0, '0);
  for (int i = RU_CLEAR_BASE; i < RU_CLEAR_END; i++) begin
    for (int b = 0; b < ru_width[i]; b++) begin
      for (int kd = 0; kd < 3; kd++) plan.push_back((i * 1024 + b) * 4 + kd);
    end
  end
  for (int i = plan.size() - 1; i > 0; i--) begin
    j = lcg_range(rng, 0, i);
    swap = plan[i];
    plan[i] = plan[j];
    plan[j] = swap;
  end
  for (int c = 0; c < RU_CLASSES; c++) n_class[c] = 0;
  for (int i = 0; i < 3; i++) n_kind[i] = 0;
  n_flips = 0;
  foreach (plan[i]) begin
    id = plan[i] / 4096;
    bit_idx = (plan[i] / 4) % 1024;
    kind = plan[i] % 4;
    copy = lcg_range(rng, 0, TMR_COPIES - 1);
    k = -1;
    m = -1;
    case (kind)
      0: x = xing + 1;
      1: begin  // staging clear: rows 0..9 from the step edge ending (k + 1, 0)
        ctx_cmd_at(xing + 1, 3, CTX_OP_CLEAR, STAGING_BANK, 0, op);
        k = step_of(op);
        x = k + 1;
      end
      default: begin  // module clear: waits about 4 crossings for its frames, then runs
        m = lcg_range(rng, 0, NUM_MODULES - 1);
        ctx_cmd_at(xing + 1, 3, CTX_OP_QUARANTINE, m, 0, op);
        ctx_cmd_at(step_of(op) + 2, 3, CTX_OP_CLEAR, m, 0, op);
        k = step_of(op);
        x = k + 1 + lcg_range(rng, 0, 4);
      end
    endcase
    // a staging clear writes rows 1..9 in phases 1..9: land in the run
    land = (kind == 1) ? lcg_range(rng, 1, CYCLES_PER_XING - 1) : lcg_range(rng, 0, CYCLES_PER_XING - 1);
    ru_run_to_land(x, land);
    ru_flip(id, copy, bit_idx);
    n_flips++;
    n_kind[kind]++;
    n_class[ru_class_of(id)]++;
    op = reg_at(x + 1, land, 0, REG_VOTER_MISMATCH_CNT, 0, 0);
    op.no_check = 1;
    reg_wait_done(op);
    v = op.rsp_rdata;
    if (v != n_flips) begin
      where = "module clear";
      if (kind == 0) where = "engine idle";
      else if (kind == 1) where = "staging clear";
      fail($sformatf("VOTER_MISMATCH_CNT %0d after %0d flips: %s copy %0d bit %0d in (%0d, %0d), %s",
                     v, n_flips, ru_name(id), copy, bit_idx, x, land, where));
      n_flips = v;  // one report per miss
    end
    if (k >= 0) poll_clear_done(k, 10, v, n_busy);
    if (m >= 0) begin
      reload_bank(m);
      release_module(m);
    end
  end
  run_xings(2);
  ru_read_voter(v);
  for (int c = RU_C_STATE; c < RU_CLASSES; c++)
    $display("FIGURE clear_upset %s: %0d flips, %0d bits wide", ru_class_name(c), n_class[c],
             ru_width[ru_class_base(c)]);
  $display("FIGURE clear_upset: %0d single-copy flips (idle %0d, staging clear %0d, module clear %0d), VOTER_MISMATCH_CNT %0d",
           plan.size(), n_kind[0], n_kind[1], n_kind[2], v);
  $display("FIGURE clear_upset: corrected on the next edge %0d, loaded on it %0d, left different %0d",
           ru_n_corrected, ru_n_loaded, ru_n_uncorrected);
  if (v != plan.size()) fail($sformatf("VOTER_MISMATCH_CNT %0d, %0d flips", v, plan.size()));
  reg_read_unchecked(REG_ERR_STATUS, v, model_v);
  if (!v[ERRS_VOTER]) fail($sformatf("ERR_STATUS %02h without VOTER after upsets", v));
  if ((v & ~(32'h1 << ERRS_VOTER)) != model_v)
    fail($sformatf("ERR_STATUS %02h, the model %02h besides VOTER", v, model_v));
  // clear what the model does not know, so the end-of-test sweep compares the rest
  reg_write(REG_VOTER_MISMATCH_CNT, 0, 0);
  reg_write(REG_ERR_STATUS, 32'h1 << ERRS_VOTER, 0);
  run_xings(2);
  reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
  reg_read(REG_ERR_STATUS, v, 0);
endtask

task automatic run_clear_upset();
  /*verilator no_inline_task*/
  mod_state_by_model = 1;  // QUARANTINE commands change module state
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  ctx_start(-1);
  test_clear_upset();
  finish_test();
endtask
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
