// Test building blocks: reset and lock, backdoors, register access, traffic set-up, end of test.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
task automatic run_xings(input int n);
  int stop;
  stop = xing + n;
  while (xing < stop) tick();
endtask

// Returns with (x, p) as the next cycle to be driven.
task automatic run_to(input int x, input int p);
  while (xing < x || (xing == x && phase < p)) tick();
endtask

// Reset from whatever state, wait for the bank clear, then stay unlocked.
task automatic bring_up();
  rst_n = 1'b0;
  trl_model_reset(NUM_MODULES);
  locked   = 0;
  lock_req = 0;
  reg_q.delete();
  if (reg_cur != null) begin
    reg_cur.done = 1;
    reg_cur.dropped = 1;
    reg_cur = null;
  end
  next_write_xing = 0;
  fc_sched.delete();
  fc_off_sched.delete();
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
  n_train_seen  = 0;
  repeat (lcg_range(rng, 4, 9)) tick();
  $asserton;  // off from time 0 until the first reset has reached every flop
  rst_n = 1'b1;
  tick();
  for (int k = 0; dut.u_ctx.clear_done !== 1'b1; k++) begin
    if (k > 200) begin
      $display("RESULT FAIL test=%s seed=%0d: clear_done not seen 200 cycles after reset",
               test_name, seed);
      $finish;
    end
    tick();
  end
  repeat (lcg_range(rng, 0, 12)) tick();
endtask

task automatic lock(input int code);
  lock_code = code;
  lock_req  = 1;
  tick();
endtask

// Context backdoor: every codeword of bank b, and the same data words to the model.
task automatic bank_load(input int b, input int unsigned img[CTX_IMAGE_WORDS]);
  for (int i = 0; i < CTX_IMAGE_WORDS; i++) begin
    bd_image[i] = {7'(trl_model_secded_check(img[i])), img[i]};
  end
  bd_bank = b;
  bd_flip = 0;
  bd_req_id++;
  trl_model_bank_load(b, img);
  tick();
endtask

// Flip codeword bits of one word; the model applies it from aligned crossing xing on.
task automatic bank_flip(input int b, input int word, input logic [CODEWORD_BITS-1:0] mask);
  bd_bank = b;
  bd_word = 8'(word);
  bd_mask = mask;
  bd_flip = 1;
  bd_req_id++;
  trl_model_bank_flip(xing, b, word, 64'(mask));
  tick();
endtask

// Own banks from the rule of the profile; profile -1 picks SIGNED or POSITIVE per bank.
task automatic load_contexts(input int profile, input int max_threshold);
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
  logic [MODULE_IDX_BITS:0] v;
  v = (m < 0) ? '0 : {1'b1, MODULE_IDX_BITS'(m)};
  for (int i = 0; i < 3; i++) dut.u_ctx.u_commit_target.copy_q[i] <= v;
  trl_model_commit_target(xing, m);
  commit_target = m;
  tick();
endtask

// Single-event upset: one bit of one copy of a triplicated register (Test access names), flipped
// on the cycle being driven; the voter corrects it on the next edge. The model is not told.
function automatic void upset_copy(input int inst, input int copy, input int bit_idx);
  logic [NUM_MODULES-1:0] mod_mask;
  logic [MODULE_IDX_BITS:0] target_mask;
  logic [1:0] c;
  c = 2'(copy % 3);
  mod_mask = NUM_MODULES'(1) << bit_idx;
  target_mask = (MODULE_IDX_BITS + 1)'(1) << bit_idx;
  if (inst == 0) begin
    dut.u_ctx.u_quarantine.copy_q[c] <= dut.u_ctx.u_quarantine.copy_q[c] ^ mod_mask;
  end else if (inst == 1) begin
    dut.u_ctx.u_sel_staging.copy_q[c] <= dut.u_ctx.u_sel_staging.copy_q[c] ^ mod_mask;
  end else begin
    dut.u_ctx.u_commit_target.copy_q[c] <= dut.u_ctx.u_commit_target.copy_q[c] ^ target_mask;
  end
endfunction

// Module state from crossing xing + 1 (phase STATE_PHASE); returns once it is in force.
task automatic set_state(input logic [NUM_MODULES-1:0] q, input logic [NUM_MODULES-1:0] s);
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
  reg_q.push_back(op);
  return op;
endfunction

task automatic reg_wait_done(input reg_op op);
  while (!op.done) tick();
endtask

task automatic reg_write(input int addr, input int unsigned data, input int expect_code = -1);
  reg_op op;
  op = reg_at(-1, 0, 1, addr, data, expect_code);
  reg_wait_done(op);
endtask

task automatic reg_read(input int addr, output int unsigned data, input int expect_code = -1);
  reg_op op;
  op = reg_at(-1, 0, 0, addr, 0, expect_code);
  reg_wait_done(op);
  data = op.rsp_rdata;
endtask

// A read whose data the model cannot know (voter counts after upsets): ok and code still checked.
task automatic reg_read_unchecked(input int addr, output int unsigned data,
                                  output int unsigned model_data);
  reg_op op;
  op = reg_at(-1, 0, 0, addr, 0, 0);
  op.no_check = 1;
  reg_wait_done(op);
  data = op.rsp_rdata;
  model_data = op.model_rdata;
endtask

task automatic set_align(input int m, input int delay);
  reg_write(REG_ALIGN_DELAY + 4 * m, delay, 0);
  align_delay[m] = delay;
endtask

task automatic set_traffic(input traffic_e mode, input real occ, input real miss);
  for (int m = 0; m < NUM_MODULES; m++) begin
    tr_mode[m] = mode;
    tr_occ[m]  = occ;
    tr_miss[m] = miss;
  end
endtask

task automatic set_fc_rates(input real p_none, input real p_cmd, input real p_invalid,
                            input real p_offphase);
  fc_p_none = p_none;
  fc_p_cmd = p_cmd;
  fc_p_invalid = p_invalid;
  fc_p_offphase = p_offphase;
endtask

// Read every defined register and compare with the model (done in quiet crossings).
task automatic reg_sweep();
  int unsigned v;
  int unsigned status;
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
  if (v != (32'(st_quar) | (32'(st_sel) << 16)))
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
  reg_read(REG_FC_CODE_ERR_CNT, v, 0);
  reg_read(REG_FC_PHASE_ERR_CNT, v, 0);
  reg_read(REG_TRAIN_DROP_CNT, v, 0);
  reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
  reg_read(REG_ERR_STATUS, status, 0);
  tick();
  if (alarm !== (status[ERR_STATUS_BITS-1:0] != 0))
    fail($sformatf("alarm_o %b with ERR_STATUS %02h", alarm, status));
endtask

// Quiet crossings (no missing beats, IDLE only), register sweep, drain, result.
task automatic finish_test(input bit sweep = 1);
  finishing = 1;
  if (locked && rst_n) begin
    for (int m = 0; m < NUM_MODULES; m++) tr_miss[m] = 0.0;
    set_fc_rates(0.0, 0.0, 0.0, 0.0);
    run_xings(3);
    if (sweep) reg_sweep();
    run_xings(LATENCY_XINGS + 1);
  end
  $display("FIGURE frames checked %0d, frame mismatches %0d", frames_checked, frame_mismatches);
  $display("RESULT %s test=%s seed=%0d errors=%0d frames=%0d", (errors == 0) ? "PASS" : "FAIL",
           test_name, seed, errors, frames_checked);
  $finish;
endtask
/* verilator lint_on WIDTHEXPAND */
