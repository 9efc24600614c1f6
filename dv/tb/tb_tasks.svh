// Test building blocks: reset and lock, backdoors, register access, traffic set-up, end of test.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
task automatic run_xings(input int n);
  /*verilator no_inline_task*/
  int stop;
  stop = xing + n;
  while (xing < stop) tick();
endtask

// Returns with (x, p) as the next cycle to be driven.
task automatic run_to(input int x, input int p);
  /*verilator no_inline_task*/
  while (xing < x || (xing == x && phase < p)) tick();
endtask

// Reset from whatever state, wait for the bank clear, then stay unlocked.
// garbage: random bank contents and state copies written while the reset is held (ctx_reset).
task automatic bring_up(input bit garbage = 0);
  /*verilator no_inline_task*/
  while (i2c_busy || i2c_q.size() != 0) tick();  // no reset inside a transfer on the pins
  u_i2c_ctrl.checks_on = 0;
  rst_n = 1'b0;
  read_cmp(1);  // reads still waiting for their compare, before the model forgets them
  trl_model_reset(NUM_MODULES);
  fc_class_at.delete();
  locked   = 0;
  lock_req = 0;
  reg_q.delete();
  if (reg_cur != null) begin
    reg_cur.done = 1;
    reg_cur.dropped = 1;
    reg_cur = null;
  end
  i2c_expect_q.delete();
  mon_cur = null;
  i2c_rise_cycle = -1;
  next_write_xing = 0;
  fc_sched.delete();
  fc_off_sched.delete();
  fc_off_code.delete();
  fc_noise_sched.delete();
  fc_off_all = 0;
  sched_quar.delete();
  sched_sel.delete();
  impulse_at.delete();
  st_quar = '1;
  st_sel = '0;
  commit_target = -1;
  for (int m = 0; m < NUM_MODULES; m++) begin
    align_delay[m] = 0;
    miss_count[m]  = 0;
    lat_pending[m].delete();
  end
  n_fc_invalid  = 0;
  n_fc_offphase = 0;
  relock_allowed = 0;
  relock_trip_xing = -1;
  n_train_seen  = 0;
  repeat (lcg_range(rng, 4, 9)) tick();
  if (garbage) ctx_garbage();
  $asserton;  // off from time 0 until the first reset has reached every flop
  rst_n = 1'b1;
  tick();
  u_i2c_ctrl.checks_on = 1;
`ifdef TB_TOP_NETLIST
  // clear_done is inside the netlist: the specification's 12 cycles after the internal reset,
  // which ends 2 cycles (the synchronizers) after rst_ni (Context store, after reset)
  repeat (2 + 12) tick();
`else
  for (int k = 0; dut.u_ctx.clear_done !== 1'b1; k++) begin
    if (k > 200) begin
      $display("RESULT FAIL test=%s seed=%0d: clear_done not seen 200 cycles after reset",
               test_name, seed);
      $finish;
    end
    tick();
  end
`endif
  repeat (lcg_range(rng, 0, 12)) tick();
endtask

// The bench's crossing-indexed plans belong to the old count.
function automatic void phase_drop_plans();
  fc_sched.delete();
  fc_off_sched.delete();
  fc_off_code.delete();
  fc_noise_sched.delete();
  fc_off_cur = -1;
  fc_noise_cur = -1;
  fc_unlocked_noise = 0;
  fc_class_at.delete();
  impulse_at.delete();
  bc_seen.delete();
  write_commit_xing.delete();
  next_write_xing = 0;
  for (int m = 0; m < NUM_MODULES; m++) lat_pending[m].delete();
endfunction

task automatic lock(input int code);
  /*verilator no_inline_task*/
  lock_code = code;
  lock_req  = 1;
  tick();
endtask

// Context backdoor: every codeword of bank b, and the same data words to the model. The deposit
// lands in the cycle before (xing, phase), as a flip's does; the model is told that cycle.
task automatic bank_load(input int b, input int unsigned img[CTX_IMAGE_WORDS]);
  /*verilator no_inline_task*/
  for (int i = 0; i < CTX_IMAGE_WORDS; i++) begin
    bd_image[i] = {7'(trl_model_secded_check(img[i])), img[i]};
  end
  bd_bank = b;
  bd_flip = 0;
  bd_req_id++;
  if (locked)
    trl_model_bank_load_at((phase == 0) ? xing - 1 : xing,
                           (phase == 0) ? CYCLES_PER_XING - 1 : phase - 1, b, img);
  else trl_model_bank_load(b, img);
  for (int i = 0; i < CTX_IMAGE_WORDS; i++) bank_img[b][i] = img[i];
  tick();
endtask

// Flip codeword bits of one word. The deposit lands in the cycle before (xing, phase), the one
// driven last (the read at its end sees it); the model is told that cycle.
task automatic bank_flip(input int b, input int word, input logic [CODEWORD_BITS-1:0] mask);
  /*verilator no_inline_task*/
  int x;
  int p;
  x = (phase == 0) ? xing - 1 : xing;
  p = (phase == 0) ? CYCLES_PER_XING - 1 : phase - 1;
  bd_bank = b;
  bd_word = 8'(word);
  bd_mask = mask;
  bd_flip = 1;
  bd_req_id++;
  if (locked) trl_model_bank_flip_at(x, p, b, word, 64'(mask));
  else trl_model_bank_flip(0, b, word, 64'(mask));
  tick();
endtask

// Own banks from the rule of the profile; profile -1 picks SIGNED or POSITIVE per bank.
task automatic load_contexts(input int profile, input int max_threshold);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  longint unsigned state;
  ctx_profile_e p;
  for (int b = 0; b < NUM_BANKS; b++) begin
    state = seed_state(seed, 32'h1000 + b);
    p = (profile < 0) ? ctx_profile_e'(lcg_range(state, 0, 1)) : ctx_profile_e'(profile);
    gen_context(state, p, lcg_range(state, 0, max_threshold));
    pack_context(img);
    bank_load(b, img);
  end
endtask

// Commit-target backdoor: all three copies of {valid, module}, -1 names none; the model gets it
// for aligned crossing xing on. Callers drain the frames of the old and the new target first.
task automatic set_commit_target(input int m);
  /*verilator no_inline_task*/
  logic [MODULE_IDX_BITS:0] v;
  v = (m < 0) ? '0 : {1'b1, MODULE_IDX_BITS'(m)};
  dut_write_commit_target(longint'(v));  // tb_dut_write.svh
  trl_model_commit_target(xing, m);
  commit_target = m;
  tick();
endtask

// Single-event upsets: one bit of one copy of a triplicated register (Test access), flipped on
// the cycle being driven; the voter corrects it on the next edge. The model is not told.
typedef enum int {
  UP_QUARANTINE,
  UP_SEL_STAGING,
  UP_COMMIT_TARGET,
  UP_FC_PHASE,
  UP_FC_EVT,
  UP_MAC_XMETA,
  UP_FMT_S1_XMETA,
  UP_FMT_S2_XMETA,
  UP_PACK_CAP_FLAGS,
  UP_ALLOC_START,
  UP_ALLOC_DEFICIT,
  UP_CTRL,
  UP_ORBIT_LEN,
  UP_CAL,
  UP_HEALTH_CNT,
  UP_TARGETS
} upset_target_e;

localparam int UPSET_XMETA = 4;  // u_mac.g_xmeta[0..3]
localparam int UPSET_HEALTH_CNT = 8;  // u_health.g_cnt[0..7]

function automatic string upset_name(input upset_target_e t);
  case (t)
    UP_QUARANTINE:     return "u_ctx.u_quarantine";
    UP_SEL_STAGING:    return "u_ctx.u_sel_staging";
    UP_COMMIT_TARGET:  return "u_ctx.u_commit_target";
    UP_FC_PHASE:       return "u_fc.u_phase";
    UP_FC_EVT:         return "u_fc.u_evt";
    UP_MAC_XMETA:      return "u_mac.g_xmeta[0..3].u_xmeta";
    UP_FMT_S1_XMETA:   return "u_fmt.u_s1_xmeta";
    UP_FMT_S2_XMETA:   return "u_fmt.u_s2_xmeta";
    UP_PACK_CAP_FLAGS: return "u_pack.u_cap_flags";
    UP_ALLOC_START:    return "u_pack.u_alloc.u_start";
    UP_ALLOC_DEFICIT:  return "u_pack.u_alloc.u_deficit";
    UP_CTRL:           return "u_i2c.u_regfile.u_ctrl.u_reg";
    UP_ORBIT_LEN:      return "u_i2c.u_regfile.u_orbit_len.u_reg";
    UP_CAL:            return "u_i2c.u_regfile.g_module[m].g_cell[0,17,30,47].u_cal.u_reg";
    UP_HEALTH_CNT:     return "u_health.g_cnt[0..7].u_cnt";
    default:           return "?";
  endcase
endfunction

// Flip one bit of one copy of target t; index picks the instance of an array (xmeta, CAL, counter);
// bit_idx wraps at the register width. Made by the DUT-write block (tb_dut_write.svh), or by
// upset_wide's flip blocks where those write the copies too (one writer each: tb_dut_write.svh).
function automatic void upset_copy(input upset_target_e t, input int copy, input int bit_idx,
                                   input int index = 0);
  if (t == UP_CTRL || t == UP_ORBIT_LEN || t == UP_HEALTH_CNT) begin
    ru_flip_unnoted(ru_upset_id(int'(t), index), copy, bit_idx);  // tb_upset_regs.svh
  end else if (t == UP_CAL) begin  // module index / UPSET_CAL_CELLS, cell index % UPSET_CAL_CELLS
    upset_cal_module = (index / UPSET_CAL_CELLS) % NUM_MODULES;
    upset_cal_pick = index % UPSET_CAL_CELLS;
    upset_cal_copy = copy % 3;
    upset_cal_bit = bit_idx;
    upset_cal_id++;
  end else dut_write_upset(int'(t), copy, bit_idx, index);
endfunction

// Module state from crossing xing + 1 (phase STATE_PHASE); returns once it is in force.
task automatic set_state(input logic [NUM_MODULES-1:0] q, input logic [NUM_MODULES-1:0] s);
  /*verilator no_inline_task*/
  int at;
  at = xing + 1;
  sched_quar[at] = q;
  sched_sel[at] = s;
  run_to(at, STATE_PHASE + 1);
endtask

function automatic reg_op reg_at(input int at_xing, input int at_phase, input bit write,
                                 input int addr, input int unsigned data, input int expect_code);
  reg_op op;
  op = new;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.at_xing = at_xing;
  op.at_phase = at_phase;
  op.expect_code = expect_code;
  op.backdoor = reg_path == PATH_BACKDOOR || at_xing >= 0;  // a timed access needs the backdoor
  reg_q.push_back(op);
  return op;
endfunction

task automatic reg_wait_done(input reg_op op);
  /*verilator no_inline_task*/
  while (!op.done) tick();
endtask

task automatic reg_write(input int addr, input int unsigned data, input int expect_code = -1);
  /*verilator no_inline_task*/
  reg_op op;
  op = reg_at(-1, 0, 1, addr, data, expect_code);
  reg_wait_done(op);
endtask

task automatic reg_read(input int addr, output int unsigned data, input int expect_code = -1);
  /*verilator no_inline_task*/
  reg_op op;
  op = reg_at(-1, 0, 0, addr, 0, expect_code);
  reg_wait_done(op);
  data = op.rsp_rdata;
endtask

// Auto-increment blocks: consecutive words in one I2C transfer (one access each on the backdoor).
task automatic reg_write_block(input int addr, input int unsigned data[$],
                               input int expect_code = -1);
  /*verilator no_inline_task*/
  reg_op op;
  foreach (data[k]) begin
    op = reg_at(-1, 0, 1, addr + 4 * k, data[k], expect_code);
    op.chain = k != 0;
  end
  reg_wait_done(op);
endtask

task automatic reg_read_block(input int addr, input int n, output int unsigned data[$],
                              input int expect_code = -1);
  /*verilator no_inline_task*/
  reg_op ops[$];
  data = {};
  for (int k = 0; k < n; k++) begin
    ops.push_back(reg_at(-1, 0, 0, addr + 4 * k, 0, expect_code));
    ops[k].chain = k != 0;
  end
  foreach (ops[k]) begin
    reg_wait_done(ops[k]);
    data.push_back(ops[k].rsp_rdata);
  end
endtask

// A test's own transfer on the pins (partial words, held SCL): waits until every queued access
// is done, then keeps the worker and the backdoor off the bus until i2c_raw_end.
task automatic i2c_raw_begin();
  /*verilator no_inline_task*/
  while (reg_q.size() != 0 || !bus_free()) tick();
  i2c_busy = 1;
  bd_force = 0;
endtask

task automatic i2c_raw_end();
  /*verilator no_inline_task*/
  i2c_check_expect("test's own transfer");
  i2c_busy = 0;
endtask

// A read whose data the model cannot know (voter counts after upsets): ok and code still checked.
task automatic reg_read_unchecked(input int addr, output int unsigned data,
                                  output int unsigned model_data);
  /*verilator no_inline_task*/
  reg_op op;
  op = reg_at(-1, 0, 0, addr, 0, 0);
  op.no_check = 1;
  reg_wait_done(op);
  data = op.rsp_rdata;
  model_data = op.model_rdata;
endtask

task automatic set_align(input int m, input int delay);
  /*verilator no_inline_task*/
  reg_write(REG_ALIGN_DELAY + 4 * m, delay, 0);
  align_delay[m] = delay;
endtask

// ALIGN_DELAY of modules 0.. in one block (one transfer on the pins).
task automatic set_align_all(input int unsigned delays[$]);
  /*verilator no_inline_task*/
  reg_write_block(REG_ALIGN_DELAY, delays, 0);
  foreach (delays[m]) align_delay[m] = int'(delays[m]);
endtask

task automatic set_traffic(input traffic_e mode, input real occ, input real miss);
  /*verilator no_inline_task*/
  for (int m = 0; m < NUM_MODULES; m++) begin
    tr_mode[m] = mode;
    tr_occ[m]  = occ;
    tr_miss[m] = miss;
  end
endtask

task automatic set_fc_rates(input real p_none, input real p_cmd, input real p_invalid,
                            input real p_offphase);
  /*verilator no_inline_task*/
  fc_p_none = p_none;
  fc_p_cmd = p_cmd;
  fc_p_invalid = p_invalid;
  fc_p_offphase = p_offphase;
endtask

// Read every defined register and compare with the model (done in quiet crossings). Through the
// backdoor on every path: about 50 reads would take 100,000 crossings on the pins.
task automatic reg_sweep();
  /*verilator no_inline_task*/
  int unsigned v;
  int unsigned status;
  reg_path_e path;
  path = reg_path;
  reg_path = PATH_BACKDOOR;
  reg_read(REG_ID, v, 0);
  if (v != ID_VALUE) fail($sformatf("ID reads %08h", v));
  reg_read(REG_BUILD, v, 0);
  if (v != (NUM_MODULES | (NUM_LANES << 8) | (LINK_BITS << 16)))
    fail($sformatf("BUILD reads %08h", v));
  reg_read(REG_CTRL, v, 0);
  reg_read(REG_ORBIT_LEN, v, 0);
  reg_read(REG_BCR_VALUE, v, 0);
  reg_read(REG_TRAIN_LEN, v, 0);
  reg_read(REG_ERR_CODE, v, 0);
  reg_read(REG_FC_STATUS, v, 0);
  if (v != 1) fail($sformatf("FC_STATUS reads %08h after the lock", v));
  reg_read(REG_MOD_STATE, v, 0);
  if (!mod_state_by_model && v != (32'(st_quar) | (32'(st_sel) << 16)))
    fail($sformatf("MOD_STATE reads %08h, backdoor state q %h s %h", v, st_quar, st_sel));
  for (int k = 0; k < TEST_PATTERN_REGS; k++) reg_read(REG_TEST_PATTERN + 4 * k, v, 0);
  for (int m = 0; m < NUM_MODULES; m++) begin
    reg_read(REG_ALIGN_DELAY + 4 * m, v, 0);
    if (v != align_delay[m])
      fail($sformatf("ALIGN_DELAY[%0d] reads %0d, written %0d", m, v, align_delay[m]));
    reg_read(REG_SHIFT_IN + 4 * m, v, 0);
    reg_read(REG_FRAME_ERR_CNT + 4 * m, v, 0);
    reg_read(REG_CAL + 256 * m + 4 * (m % NUM_CELLS), v, 0);
  end
  reg_read(REG_CTX_STATUS, v, 0);
  reg_read(REG_STAGE_CRC, v, 0);
  for (int b = 0; b <= NUM_MODULES; b++) begin
    reg_read(REG_CORR_CNT + 4 * b, v, 0);
    reg_read(REG_UNCORR_CNT + 4 * b, v, 0);
  end
  reg_read(REG_WDOG_TRIP_CNT, v, 0);
  reg_read(REG_WDOG_LAST, v, 0);
  reg_read(REG_FC_CODE_ERR_CNT, v, 0);
  reg_read(REG_FC_PHASE_ERR_CNT, v, 0);
  reg_read(REG_TRAIN_DROP_CNT, v, 0);
  reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
  reg_read(REG_ERR_STATUS, status, 0);
  tick();
  if (alarm !== (status[ERR_STATUS_BITS-1:0] != 0))
    fail($sformatf("alarm_o %b with ERR_STATUS %02h", alarm, status));
  reg_path = path;
endtask

// Quiet crossings (no missing beats, IDLE only), register sweep, drain, result.
task automatic finish_test(input bit sweep = 1);
  /*verilator no_inline_task*/
  finishing = 1;
  if (locked && rst_n) begin
    for (int m = 0; m < NUM_MODULES; m++) tr_miss[m] = 0.0;
    set_fc_rates(0.0, 0.0, 0.0, 0.0);
    run_xings(3);
`ifndef TB_TOP_NETLIST  // the sweep reads through the register-bus backdoor
    if (sweep) reg_sweep();
`endif
    run_xings(LATENCY_XINGS + 1);
  end
  while (!bus_free()) tick();
  errors += u_i2c_ctrl.errors;  // the controller's protocol and timing checks
  if (n_i2c_words != 0 || u_i2c_ctrl.n_bytes != 0)
    $display("FIGURE i2c: %0d bytes on the pins, pin-to-bus latency %0d..%0d cycles over %0d written words with a hold point, SCL held %0d cycles for %0d placed writes; %s",
             u_i2c_ctrl.n_bytes, i2c_req_lat_min, i2c_req_lat_max, n_i2c_words,
             u_i2c_ctrl.n_hold_cycles, n_i2c_held, u_i2c_ctrl.timing_report());
  $display("FIGURE frames checked %0d, frame mismatches %0d", frames_checked, frame_mismatches);
  $display("FIGURE register reads compared on part of their bits %0d, writes held for the model's settle rule %0d cycles",
           n_read_masked, n_settle_waits);
  cover_print();
  $display("RESULT %s test=%s seed=%0d errors=%0d frames=%0d", (errors == 0) ? "PASS" : "FAIL",
           test_name, seed, errors, frames_checked);
  $finish;
endtask
/* verilator lint_on WIDTHEXPAND */
