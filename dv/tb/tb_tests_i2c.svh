// Top-level tests through the I2C pins (slow control): register map, partial words, spikes,
// configuration under traffic, the operators' context calls, the target's watchdog.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int I2C_WDOG_CYCLES = 1 << 20;
localparam int I2C_WDOG_SLACK = 64;  // cycles: synchronizer, filter and registers

int i2c_accesses = 16;  // i2c_config: +I2C_ACCESSES=n

// Bring-up as for every test (banks by backdoor, lock), then the I2C path for every untimed access.
task automatic i2c_start(input int profile);
  /*verilator no_inline_task*/
  start(profile, 2, FC_IDLE);
  reg_path = PATH_I2C;
endtask

// ERR_CODE and ERR_STATUS after an event of the target itself (partial word, time-out), against
// the model, which the bench tells of the event from the pins; code, address and the I2C (and
// WDOG) bits also against the specification. ERR_CODE is then cleared so the next event is
// captured; ERR_STATUS stays set, in the model too.
task automatic i2c_event_check(input int code, input int addr, input bit wdog, input string what);
  /*verilator no_inline_task*/
  int unsigned v;
  reg_read(REG_ERR_CODE, v, 0);
  if (v != {16'(addr), 8'h00, 8'(code)})
    fail($sformatf("%s: ERR_CODE %08h, expected %04h at [31:16] and %02h", what, v, addr, code));
  reg_read(REG_ERR_STATUS, v, 0);
  if (!v[ERRS_I2C]) fail($sformatf("%s: ERR_STATUS %02h without I2C", what, v));
  if (wdog && !v[ERRS_WDOG]) fail($sformatf("%s: ERR_STATUS %02h without WDOG", what, v));
  $display("FIGURE %s: ERR_CODE %04h/%02h, ERR_STATUS %02h (both against the model)", what, addr,
           code, v);
  reg_write(REG_ERR_CODE, 0, 0);
endtask

// ---------------------------------------------------------------- register map
// Every register of the map once through the pins, arrays at their ends; blocks by
// auto-increment (about 480 bytes on the pins). Expected values and codes from the model.
task automatic test_i2c_regs();
  /*verilator no_inline_task*/
  int unsigned v;
  int unsigned blk[$];
  int unsigned wr[$];
  int x;
  // reset values, ID to MOD_STATE in one read
  reg_read_block(REG_ID, 10, blk, 0);
  if (blk[0] != ID_VALUE) fail($sformatf("ID reads %08h through I2C", blk[0]));
  if (blk[1] != (NUM_MODULES | (NUM_LANES << 8) | (LINK_BITS << 16)))
    fail($sformatf("BUILD reads %08h through I2C", blk[1]));
  if (blk[8] != 1) fail($sformatf("FC_STATUS reads %08h after the lock", blk[8]));
  // CTRL .. TRAIN_LEN with every reserved bit set, read back
  wr = {32'hFFFF_FFFF, 32'hFFFF_F000 | 32'(lcg_range(rng, 20, 3564)),
        32'hFFFF_F000 | 32'(lcg_range(rng, 0, 19)), 32'hFFFF_FF00 | 32'(lcg_range(rng, 0, 31))};
  reg_write_block(REG_CTRL, wr, 0);
  reg_read_block(REG_CTRL, 4, blk, 0);
  if (blk[0] != 1) fail($sformatf("CTRL reads %08h", blk[0]));
  // read-only ID and BUILD: both NACKed, the first captured in ERR_CODE; RC clear
  reg_write_block(REG_ID, {32'h1234, 32'h0}, ERR_READ_ONLY);
  reg_read(REG_ERR_CODE, v, 0);
  if (v != {REG_ID, 8'h00, ERR_READ_ONLY}) fail($sformatf("ERR_CODE %08h after the ID write", v));
  reg_write(REG_WDOG_LAST, 0, ERR_READ_ONLY);
  reg_write(REG_ERR_CODE, 32'hFFFF_FFFF, 0);
  // reserved and unaligned: writes NACKed (first capture 0x0028), reads 0 recorded
  reg_write(16'h0028, 0, ERR_RESERVED_ADDR);
  reg_write(16'h0009, 0, ERR_RESERVED_ADDR);
  reg_read_block(16'h0030, 2, blk, ERR_READ_RESERVED);
  if (blk[0] != 0 || blk[1] != 0) fail($sformatf("reserved reads %08h %08h", blk[0], blk[1]));
  reg_read_block(REG_ERR_STATUS, 2, blk, 0);  // ERR_STATUS, ERR_CODE
  if (!blk[0][ERRS_REG]) fail($sformatf("ERR_STATUS %02h without REG after refusals", blk[0]));
  if (blk[1] != {16'h0028, 8'h00, ERR_RESERVED_ADDR})
    fail($sformatf("ERR_CODE %08h after a reserved write", blk[1]));
  // ERR_STATUS W1C, ERR_CODE RC; a reserved read captured next
  reg_write_block(REG_ERR_STATUS, {32'h1 << ERRS_REG, 32'h0}, 0);
  reg_read(16'h0042, v, ERR_READ_RESERVED);  // unaligned pointer
  reg_read_block(REG_ERR_STATUS, 2, blk, 0);
  if (blk[1] != {16'h0042, 8'h00, ERR_READ_RESERVED})
    fail($sformatf("ERR_CODE %08h after an unaligned read", blk[1]));
  reg_write(REG_ERR_CODE, 0, 0);
  // TEST_PATTERN at its end, ALIGN_DELAY of every module (all quarantined), SHIFT_IN, CAL ends
  wr = {lcg_next(rng), lcg_next(rng), 32'hFFFF_FFFF};
  reg_write_block(REG_TEST_PATTERN + 4 * (TEST_PATTERN_REGS - 3), wr, 0);
  reg_read_block(REG_TEST_PATTERN + 4 * (TEST_PATTERN_REGS - 3), 3, blk, 0);
  if (blk[2] != 32'h07FF_FFFF) fail($sformatf("TEST_PATTERN[15] reads %08h", blk[2]));
  wr = {};
  for (int m = 0; m < NUM_MODULES; m++) wr.push_back(32'hFFFF_FFF0 | 32'(lcg_range(rng, 0, 15)));
  reg_write_block(REG_ALIGN_DELAY, wr, 0);
  for (int m = 0; m < NUM_MODULES; m++) align_delay[m] = int'(wr[m] & 15);
  reg_read_block(REG_ALIGN_DELAY, NUM_MODULES, blk, 0);
  x = REG_SHIFT_IN + 4 * (NUM_MODULES - 1);
  reg_write(x, 32'hFFFF_FFF2, 0);
  reg_read(x, v, 0);
  if (v != 2) fail($sformatf("SHIFT_IN[%0d] reads %08h", NUM_MODULES - 1, v));
  reg_write(REG_CAL, 32'hFFFF_FFFF, 0);
  reg_read(REG_CAL, v, 0);
  if (v != 32'h03FF_03FF) fail($sformatf("CAL[0][0] reads %08h", v));
  x = REG_CAL + 256 * (NUM_MODULES - 1) + 4 * (NUM_CELLS - 1);
  reg_write_block(x, {32'h01FF_0002, 32'h0}, -1);  // the cell, then cell 48: RESERVED_ADDR
  reg_read(x, v, 0);
  // ALIGN_DELAY of an active module: NACK, ALIGN_ACTIVE with its address
  set_state(ALL_MODULES & ~1, '0);
  run_xings(2);
  reg_write(REG_ALIGN_DELAY, 5, ERR_ALIGN_ACTIVE);
  reg_read_block(REG_ERR_CODE, 3, blk, 0);  // ERR_CODE, FC_STATUS, MOD_STATE
  if (blk[0] != {REG_CAL + 256 * (NUM_MODULES - 1) + 4 * NUM_CELLS, 8'h00, ERR_RESERVED_ADDR})
    fail($sformatf("ERR_CODE %08h: the CAL cell 48 refusal not kept", blk[0]));
  if (blk[2] != (32'(st_quar) | (32'(st_sel) << 16))) fail($sformatf("MOD_STATE %08h", blk[2]));
  reg_write(REG_ERR_CODE, 0, 0);
  // context registers in IDLE: writes NACKed with their codes, reads
  reg_write(REG_CTX_CMD, 0, ERR_CMD_REFUSED);
  reg_read(REG_ERR_CODE, v, 0);
  if (v != {REG_CTX_CMD, 8'h00, ERR_CMD_REFUSED}) fail($sformatf("ERR_CODE %08h after CTX_CMD 0", v));
  reg_write(REG_STAGE_CRC, 0, ERR_STAGE_CLOSED);
  reg_write(REG_STAGE_WIN + 4 * (CTX_IMAGE_WORDS - 1), 0, ERR_STAGE_CLOSED);
  reg_write(REG_CTX_WIN + 1024 * (NUM_MODULES - 1) + 4 * (CTX_IMAGE_WORDS - 1), 0, ERR_BANK_ACTIVE);
  reg_read_block(REG_CTX_CMD, 3, blk, 0);  // CTX_CMD reads 0, CTX_STATUS, STAGE_CRC
  if (blk[0] != 0) fail($sformatf("CTX_CMD reads %08h", blk[0]));
  reg_read(REG_CTX_WIN + 1024 * (NUM_MODULES - 1) + 4 * (CTX_IMAGE_WORDS - 1), v, 0);
  reg_read(REG_STAGE_WIN, v, 0);
  // counters, then an RC clear of a real count
  fc_sched[xing+2] = 8'h00;  // two invalid codes
  fc_sched[xing+4] = 8'hFF;
  reg_read_block(REG_FRAME_ERR_CNT, NUM_MODULES, blk, 0);
  reg_read_block(REG_CORR_CNT, NUM_MODULES + 1, blk, 0);
  reg_read_block(REG_UNCORR_CNT, NUM_MODULES + 1, blk, 0);
  reg_read_block(REG_FC_CODE_ERR_CNT, 6, blk, 0);
  if (blk[0] != 2) fail($sformatf("FC_CODE_ERR_CNT %0d after two invalid codes", blk[0]));
  reg_write(REG_FC_CODE_ERR_CNT, 32'hFFFF_FFFF, 0);
  reg_read(REG_FC_CODE_ERR_CNT, v, 0);
  if (v != 0) fail($sformatf("FC_CODE_ERR_CNT %0d after a clear", v));
  reg_write(REG_ERR_STATUS, 32'hFF, 0);
  reg_read(REG_ERR_STATUS, v, 0);
  tick();
  if (alarm !== (v[ERR_STATUS_BITS-1:0] != 0))
    fail($sformatf("alarm_o %b with ERR_STATUS %02h", alarm, v));
endtask

// ---------------------------------------------------------------- partial words
// Review finding 7: a transfer ending inside a word writes nothing and records PARTIAL_RSTART or
// PARTIAL_STOP with the word's address; the pointer stays at the word.
task automatic test_i2c_partial();
  /*verilator no_inline_task*/
  int unsigned old_v;
  int unsigned v;
  int ptr;
  int m;
  int unsigned blk[$];
  reg_op ops[$];
  reg_op rd[$];
  // two bytes of a TEST_PATTERN word, repeated START, read: the word, unchanged
  ptr = REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 1);
  reg_write(ptr, lcg_next(rng), 0);
  reg_read(ptr, old_v, 0);
  i2c_raw_begin();
  ops = {};
  rd = {i2c_op(0, ptr, 0, 0)};
  i2c_write_words(ptr, ops, 2, 1);
  i2c_read_words(ptr, rd, 1);
  i2c_raw_end();
  if (rd[0].rsp_rdata != old_v)
    fail($sformatf("read after a partial word at %04h: %08h, expected %08h", ptr, rd[0].rsp_rdata,
                   old_v));
  i2c_event_check(ERR_PARTIAL_RSTART, ptr, 0, "i2c_partial two bytes, repeated START");
  // two bytes of a CAL word, STOP
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  ptr = REG_CAL + 256 * m + 4 * lcg_range(rng, 0, NUM_CELLS - 1);
  i2c_raw_begin();
  i2c_write_words(ptr, ops, 2, 0);
  i2c_raw_end();
  i2c_event_check(ERR_PARTIAL_STOP, ptr, 0, "i2c_partial two bytes, STOP");
  reg_read(ptr, v, 0);  // the model: still the reset value
  // a whole SHIFT_IN word, then one and three bytes of the next: the first written only
  m = lcg_range(rng, 0, NUM_MODULES - 2);
  ptr = REG_SHIFT_IN + 4 * m;
  for (int n = 1; n <= 3; n += 2) begin
    i2c_raw_begin();
    ops = {i2c_op(1, ptr, 32'(lcg_range(rng, 0, 3)), 0)};
    i2c_write_words(ptr, ops, n, 0);
    i2c_raw_end();
    i2c_event_check(ERR_PARTIAL_STOP, ptr + 4, 0, $sformatf("i2c_partial word and %0d bytes", n));
  end
  reg_read_block(ptr, 2, blk, 0);
  // no refusal in between: a second partial word does not overwrite the first capture
  ptr = REG_TEST_PATTERN;
  i2c_raw_begin();
  ops = {};
  i2c_write_words(ptr, ops, 3, 0);
  i2c_write_words(ptr + 4, ops, 1, 0);
  i2c_raw_end();
  i2c_event_check(ERR_PARTIAL_STOP, ptr, 0, "i2c_partial first of two");
  reg_read_block(ptr, 2, blk, 0);
endtask

// ---------------------------------------------------------------- spikes, zero hold
// Review finding 11: the controller at the Fm+ limits with zero data hold and a 50 ns spike in
// every window on both lines, edges asynchronous to the core clock (no hold point), through a
// configuration and a traffic run.
task automatic test_i2c_spikes();
  /*verilator no_inline_task*/
  int unsigned wr[$];
  int unsigned blk[$];
  int m;
  u_i2c_ctrl.spike_pct = 100;
  u_i2c_ctrl.hold_en = 0;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.0;  // TEST and RESYNC, BCR alongside
  set_state('0, '0);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  wr = {};
  for (int c = 0; c < 6; c++)
    wr.push_back(32'(lcg_range(rng, 0, 7)) | (32'(lcg_range(rng, 448, 576)) << 16));
  reg_write_block(REG_CAL + 256 * m + 4 * lcg_range(rng, 0, NUM_CELLS - 6), wr, 0);
  reg_write(REG_SHIFT_IN + 4 * m, lcg_range(rng, 0, 2), 0);
  wr = {};
  for (int k = 0; k < 4; k++) wr.push_back(lcg_next(rng));
  reg_write_block(REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 4), wr, 0);
  reg_write(REG_CTRL, 1, 0);
  reg_read_block(REG_CTRL, 4, blk, 0);
  reg_read_block(REG_SHIFT_IN, NUM_MODULES, blk, 0);
  run_xings(200);
  $display("FIGURE i2c_spikes: %0d spikes on the lines", u_i2c_ctrl.n_spikes);
  if (u_i2c_ctrl.n_spikes == 0) fail("no spikes driven");
endtask

// ---------------------------------------------------------------- configuration under traffic
// Review finding 2 through the pins: random configuration writes and reads under traffic and
// TEST commands, each placed by the model on the crossing of its bus request; ALIGN_DELAY to an
// active module NACKed with ALIGN_ACTIVE.
task automatic test_i2c_config(input int n_accesses);
  /*verilator no_inline_task*/
  int phase_hist[CYCLES_PER_XING];
  int n_align;
  reg_op op;
  string hist;
  op = null;
  for (int p = 0; p < CYCLES_PER_XING; p++) phase_hist[p] = 0;
  set_traffic(TR_MIX, 0.4, 0.01);
  set_fc_rates(0.0, 0.08, 0.0, 0.0);
  fc_p_link_reset = 0.0;
  set_state(random_mask(25), '0);
  n_align = 0;
  for (int i = 0; i < n_accesses; i++) begin
    repeat (lcg_range(rng, 0, 40)) tick();  // the request phase walks over the crossing
    op = null;
    if (i % 4 == 3) begin
      for (int m = 0; m < NUM_MODULES; m++) begin
        if (!st_quar[m]) begin
          op = reg_at(-1, 0, 1, REG_ALIGN_DELAY + 4 * m, lcg_range(rng, 0, 15), ERR_ALIGN_ACTIVE);
          n_align++;
          break;
        end
      end
    end else begin
      do random_config_write(-1); while (reg_q.size() == 0);  // it draws no access at times
      op = reg_q[$];
    end
    if (op == null) continue;
    reg_wait_done(op);
    phase_hist[op.req_phase]++;
    if (op.write && op.model_err == ERR_ALIGN_ACTIVE) begin
      reg_write(REG_ERR_CODE, 0, 0);  // the next refusal is captured again
    end
  end
  hist = "";
  for (int p = 0; p < CYCLES_PER_XING; p++) hist = {hist, $sformatf(" %0d", phase_hist[p])};
  $display("FIGURE i2c_config: %0d accesses through the pins (%0d ALIGN_DELAY to an active module), request phases 0..9:%s",
           n_accesses, n_align, hist);
endtask

// ---------------------------------------------------------------- operators' calls
// ctx_stage, ctx_commit at the orbit boundary, ctx_quarantine 3, ctx_clear 3 through the pins
// with traffic and fast commands; the module-state backdoor only releases the modules at the start
// (the commit FSM is IDLE). Context store operations: CTX_CMD = {[11:8] arg, [3:0] op}.
task automatic i2c_poll_status(input int want_state, input int max_reads, output int unsigned v);
  /*verilator no_inline_task*/
  for (int i = 0; i < max_reads; i++) begin
    reg_read(REG_CTX_STATUS, v, 0);
    if (st_of(v) == want_state && !v[CTXS_CLEAR_BUSY]) return;
  end
  fail($sformatf("CTX_STATUS %08h after %0d reads, STATE %s expected", v, max_reads,
                 state_name(want_state)));
endtask

// i2c_ops: ctx_stage and ctx_commit; i2c_ops_clear: ctx_quarantine and ctx_clear of a module
// loaded by the context backdoor at bring-up (one run of all four exceeds the runner's time-out).
task automatic test_i2c_ops(input bit clear_part);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned wr[$];
  int unsigned blk[$];
  int unsigned v;
  int m;
  int sw;
  int sw_m;
  int quar_module;
  reg_op op;
  quar_module = 3 % NUM_MODULES;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.02, 0.05, 0.01, 0.01);
  fc_p_link_reset = 0.1;
  set_state('0, '0);
  mod_state_by_model = 1;  // QUARANTINE and the SWAP change the module state
  reg_write(REG_ORBIT_LEN, 24, 0);  // an orbit boundary every 24 crossings (BCRs add more)
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  if (clear_part) begin
    i2c_ops_clear(quar_module);
    return;
  end
  // ctx_stage m: STAGE, the 720-byte image to STAGE_WIN in one transfer, its CRC-32 to STAGE_CRC
  reg_write(REG_CTX_CMD, ctx_word(CTX_OP_STAGE, m), 0);
  i2c_poll_status(CS_LOADING, 3, v);
  make_image(32'h3100, -1, img);
  wr = {};
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) wr.push_back(img[w]);
  reg_write_block(REG_STAGE_WIN, wr, 0);
  reg_write(REG_STAGE_CRC, trl_model_image_crc(img), 0);
  reg_read_block(REG_CTX_STATUS, 2, blk, 0);  // CTX_STATUS, STAGE_CRC
  if (st_of(blk[0]) != CS_LOADING || !blk[0][CTXS_CRC_WRITTEN] ||
      ((blk[0] >> CTXS_TARGET_LSB) & 15) != m)
    fail($sformatf("CTX_STATUS %08h after STAGE %0d and STAGE_CRC", blk[0], m));
  // ctx_commit m at-orbit: COMMIT, then CTX_STATUS polled until the result
  op = reg_at(-1, 0, 1, REG_CTX_CMD, ctx_word(CTX_OP_COMMIT, m), 0);
  reg_wait_done(op);
  i2c_poll_status(CS_IDLE, 4, v);
  sw = trl_model_last_swap(sw_m);
  $display("FIGURE i2c_ops: COMMIT %0d requested (%0d, %0d), SWAP at aligned crossing %0d (module %0d), RESULT %02h read in crossing %0d",
           m, op.req_xing, op.req_phase, sw, sw_m, result_of(v), xing);
  if (result_of(v) != CTX_RESULT_COMMITTED || sw_m != m || sw < op.req_xing)
    fail($sformatf("commit of module %0d: RESULT %02h, model SWAP of module %0d at %0d", m,
                   result_of(v), sw_m, sw));
  reg_read_block(REG_CTX_WIN + 1024 * m, 2, blk, 0);  // own bank holds the image
  reg_read(REG_CTX_WIN + 1024 * m + 4 * (CTX_IMAGE_WORDS - 1), v, 0);
endtask

task automatic i2c_ops_clear(input int quar_module);
  /*verilator no_inline_task*/
  int unsigned blk[$];
  int unsigned v;
  // ctx_quarantine 3: header-only Q packets from its step on (the scoreboard checks every frame)
  reg_write(REG_CTX_CMD, ctx_word(CTX_OP_QUARANTINE, quar_module), 0);
  reg_read(REG_MOD_STATE, v, 0);
  if (!v[quar_module]) fail($sformatf("MOD_STATE %08h after QUARANTINE %0d", v, quar_module));
  // ctx_clear 3: CLEAR_DONE, and every word of the bank reads 0 through CTX_WIN
  reg_write(REG_CTX_CMD, ctx_word(CTX_OP_CLEAR, quar_module), 0);
  i2c_poll_status(CS_IDLE, 3, v);
  if (!v[CTXS_CLEAR_DONE] || ((v >> CTXS_CLEAR_BANK_LSB) & 15) != quar_module)
    fail($sformatf("CTX_STATUS %08h after CLEAR %0d", v, quar_module));
  reg_read_block(REG_CTX_WIN + 1024 * quar_module, CTX_IMAGE_WORDS, blk, 0);
  foreach (blk[w]) if (blk[w] != 0) fail($sformatf("bank %0d word %0d reads %08h after CLEAR", quar_module, w, blk[w]));
endtask

// ---------------------------------------------------------------- target watchdog
// SCL held low in the ACK slot of a data byte (the target pulls SDA) beyond 2^20 cycles: SDA
// released, I2C_TIMEOUT with the word's address, WDOG_TRIP_CNT, WDOG_LAST 5, ERR_STATUS.WDOG and
// .I2C; the word is not written and the next transfer works.
task automatic test_i2c_wdog();
  /*verilator no_inline_task*/
  int unsigned old_v;
  int unsigned v;
  int ptr;
  bit ack;
  longint held_from;
  longint released_at;
  bit told_model;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.05, 0.0, 0.0);
  set_state('0, '0);
  ptr = REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 1);
  reg_write(ptr, lcg_next(rng), 0);
  reg_read(ptr, old_v, 0);
  i2c_raw_begin();
  u_i2c_ctrl.address_ptr(ptr);
  u_i2c_ctrl.send_byte(8'(lcg_next(rng)), ack);
  u_i2c_ctrl.send_bits(8'(lcg_next(rng)), 8);
  u_i2c_ctrl.hold_low_in_slot(1);
  held_from = cycle;  // the last SCL edge
  repeat (200) tick();
  if (i2c_sda_oe !== 1'b1) fail("the target does not ACK the held byte");
  released_at = -1;
  told_model = 0;
  while (cycle < held_from + I2C_WDOG_CYCLES + 10 * I2C_WDOG_SLACK) begin
    tick();
    if (released_at < 0 && i2c_sda_oe === 1'b0) released_at = cycle;
    if (!told_model && cycle >= held_from + I2C_WDOG_CYCLES) begin  // the bound, from the pins
      trl_model_i2c_event(xing, phase, I2C_WDOG_SLACK, ERR_I2C_TIMEOUT, ptr);
      told_model = 1;
    end
  end
  $display("FIGURE i2c_wdog: SDA released %0d cycles after the last SCL edge (bound 2^20 = %0d)",
           released_at - held_from, I2C_WDOG_CYCLES);
  if (released_at < 0) fail("the watchdog did not release SDA");
  else if (released_at - held_from < I2C_WDOG_CYCLES ||
           released_at - held_from > I2C_WDOG_CYCLES + I2C_WDOG_SLACK)
    fail($sformatf("SDA released %0d cycles after the last SCL edge", released_at - held_from));
  u_i2c_ctrl.scl_release();
  u_i2c_ctrl.stop_cond();
  i2c_raw_end();
  i2c_event_check(ERR_I2C_TIMEOUT, ptr, 1, "i2c_wdog");
  reg_read(REG_WDOG_TRIP_CNT, v, 0);
  if (v != 1) fail($sformatf("WDOG_TRIP_CNT %0d after one I2C trip", v));
  reg_read(REG_WDOG_LAST, v, 0);
  if (v != 5) fail($sformatf("WDOG_LAST %0d after the I2C watchdog", v));
  // the held word was not written; the next transfers work
  reg_read(ptr, v, 0);
  if (v != old_v) fail($sformatf("word %04h reads %08h after the time-out, written %08h", ptr, v, old_v));
  reg_write(ptr, ~old_v, 0);
  reg_read(ptr, v, 0);
endtask

// ---------------------------------------------------------------- target paths of the checker's covers
// Held data byte of the word in progress flipped (Slow control: single copies with a parity bit
// per byte). The name is the target's own (the trl_i2c unit bench flips the same bytes); Test
// access lists none for them. Applied here: a task writing the flop is BLKANDNBLK.
int held_flip_id = 0;
int held_flip_byte = 0;
int held_flip_bit = 0;
`ifndef TB_TOP_NETLIST
always @(held_flip_id)
  if (held_flip_id != 0)
    dut.u_i2c.u_target.held_q[held_flip_byte][held_flip_bit] <=
        ~dut.u_i2c.u_target.held_q[held_flip_byte][held_flip_bit];
`endif

// Transfers to other addresses and the general call (no ACK, no request, SDA released); a read
// across the pointer's wrap from 0xFFFC (reserved: READ_RESERVED, 0) to 0x0000 (ID); data bytes
// cut by STOP and by a repeated START after whole bytes (partial word at the word, nothing
// written); a held byte flipped inside a word (byte 3 NACKed with no request and no code,
// counted in VOTER_MISMATCH_CNT). Every answer against the model, codes also against the
// specification.
task automatic test_i2c_cover();
  /*verilator no_inline_task*/
  int unsigned old_v;
  int unsigned v;
  int unsigned model_v;
  int ptr;
  int n_bits;
  bit ack;
  logic [6:0] other;
  reg_op rd[$];
  reg_path = PATH_BACKDOOR;  // set-up and checks; the transfers under test on the pins
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.0;
  set_state('0, '0);
  // other addresses: a write, a read, the general call
  do other = 7'(lcg_range(rng, 1, 127)); while (other == i2c_addr);
  i2c_raw_begin();
  u_i2c_ctrl.other_txn(other, 0, 2);
  u_i2c_ctrl.other_txn(other, 1, 1);
  u_i2c_ctrl.other_txn(7'h00, 0, 1);
  i2c_raw_end();
  // the pointer wraps from 0xFFFC to 0x0000 inside one read
  i2c_raw_begin();
  rd = {i2c_op(0, 16'hFFFC, 0, ERR_READ_RESERVED), i2c_op(0, REG_ID, 0, 0)};
  i2c_read_words(16'hFFFC, rd);
  i2c_raw_end();
  run_xings(2);
  if (rd[0].rsp_rdata != 0 || rd[1].rsp_rdata != ID_VALUE)
    fail($sformatf("read from FFFC across the wrap: %08h %08h", rd[0].rsp_rdata, rd[1].rsp_rdata));
  reg_read(REG_ERR_CODE, v, 0);
  if (v != {16'hFFFC, 8'h00, 8'(ERR_READ_RESERVED)})
    fail($sformatf("ERR_CODE %08h after the read of FFFC", v));
  reg_write(REG_ERR_CODE, 0, 0);
  $display("FIGURE i2c_cover: read across the pointer wrap: %08h at FFFC, %08h at 0000", rd[0].rsp_rdata,
           rd[1].rsp_rdata);
  // a data byte cut after whole bytes: 1..6 bits, the condition's clock one more (Slow control:
  // 1..3 bytes of a word at STOP or repeated START)
  for (int c = 0; c < 2; c++) begin
    ptr = REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 1);
    reg_write(ptr, lcg_next(rng), 0);
    run_xings(1);  // the read from the crossing after the write's commit
    reg_read(ptr, old_v, 0);
    n_bits = lcg_range(rng, 1, 6);
    i2c_raw_begin();
    u_i2c_ctrl.address_ptr(ptr);
    for (int i = 0; i <= c; i++) begin
      u_i2c_ctrl.send_byte(8'(lcg_next(rng)), ack);
      if (!ack) fail($sformatf("I2C byte %0d of the word at %04h not ACKed", i, ptr));
    end
    u_i2c_ctrl.send_bits(8'(lcg_next(rng)), n_bits);
    rd = {i2c_op(0, ptr, 0, 0)};
    if (c == 0) u_i2c_ctrl.stop_cond();
    else u_i2c_ctrl.rstart_cond();
    trl_model_i2c_event(i2c_cond_xing, i2c_cond_phase, I2C_EVENT_SLACK,
                        (c == 0) ? int'(ERR_PARTIAL_STOP) : int'(ERR_PARTIAL_RSTART), ptr);
    if (c == 1) i2c_read_words(ptr, rd, 1);  // the pointer stayed at the word
    i2c_raw_end();
    run_xings(2);  // status registers: events of earlier crossings
    if (c == 1 && rd[0].rsp_rdata != old_v)
      fail($sformatf("read after a cut byte at %04h: %08h, expected %08h", ptr, rd[0].rsp_rdata, old_v));
    i2c_event_check((c == 0) ? ERR_PARTIAL_STOP : ERR_PARTIAL_RSTART, ptr, 0, $sformatf(
                    "i2c_cover %0d bytes and %0d bits, %s", c + 1, n_bits, pick(c == 0, "STOP", "repeated START")));
    reg_read(ptr, v, 0);
    if (v != old_v) fail($sformatf("word %04h reads %08h after a cut byte, written %08h", ptr, v, old_v));
  end
  // a held byte flipped after byte 1 of a word: byte 3 NACKed, no request
  ptr = REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 1);
  reg_write(ptr, lcg_next(rng), 0);
  run_xings(1);  // the read from the crossing after the write's commit
  reg_read(ptr, old_v, 0);
  i2c_raw_begin();
  u_i2c_ctrl.address_ptr(ptr);
  u_i2c_ctrl.cur_word_ptr = ptr;  // no hold point: not a context word
  for (int i = 0; i < 4; i++) begin
    u_i2c_ctrl.send_byte(8'(lcg_next(rng)), ack, i == 3);
    if (i == 1) begin
      held_flip_byte = lcg_range(rng, 0, 1);
      held_flip_bit = lcg_range(rng, 0, 7);
      held_flip_id++;
    end
    if (i < 3 && !ack) fail($sformatf("I2C byte %0d of the word at %04h not ACKed", i, ptr));
    if (i == 3 && ack) fail($sformatf("word at %04h with a flipped held byte ACKed", ptr));
  end
  u_i2c_ctrl.stop_cond();
  i2c_raw_end();  // no register-bus request: the monitor fails on one
  run_xings(2);
  reg_read(ptr, v, 0);
  if (v != old_v) fail($sformatf("word %04h reads %08h after the upset word, written %08h", ptr, v, old_v));
  // the model is not told of the flip: its count and the VOTER bit are checked here and cleared
  reg_read_unchecked(REG_VOTER_MISMATCH_CNT, v, model_v);
  if (v <= model_v) fail($sformatf("VOTER_MISMATCH_CNT %0d after a held-byte upset, the model %0d", v, model_v));
  $display("FIGURE i2c_cover: held byte %0d bit %0d flipped: byte 3 NACKed, VOTER_MISMATCH_CNT %0d",
           held_flip_byte, held_flip_bit, v);
  reg_read_unchecked(REG_ERR_STATUS, v, model_v);
  if (!v[ERRS_VOTER] || ((v ^ model_v) & ~(32'h1 << ERRS_VOTER)) != 0)
    fail($sformatf("ERR_STATUS %02h after the upset word, the model %02h besides VOTER", v, model_v));
  reg_write(REG_VOTER_MISMATCH_CNT, 0, 0);
  reg_write(REG_ERR_STATUS, 32'h1 << ERRS_VOTER, 0);
endtask

// ---------------------------------------------------------------- writes cut inside a byte
// Slow control: a byte counts once its ACK slot opens, a byte cut before it is dropped. Words
// cut by STOP and by repeated START after k = 0, 1, 4, 7, 8 bits of byte i = 0..3 (k = 8 in the
// SCL-high time of bit 0, before the ACK slot; k = 0 the condition's own clock after byte i - 1),
// so i bytes count (byte 3 cut: a partial word), half of them behind a whole word. Then a
// one-byte read from the pointer, left at the cut word (in a new transfer after STOP, after the
// repeated START), ERR_CODE and ERR_STATUS.I2C, the cut word read back, and a whole word written
// there through the pins. Against the model, codes and addresses
// also against the specification; set-up and read-backs by backdoor.
task automatic test_i2c_cut();
  /*verilator no_inline_task*/
  int cut_bits[5] = '{0, 1, 4, 7, 8};
  int unsigned old_v;
  int unsigned v;
  int unsigned wr_data;
  int unsigned exp_code;
  int ptr;
  int cut_ptr;
  int n_cases;
  bit rstart;
  string what;
  logic [7:0] rd_bytes[$];
  reg_op ops[$];
  reg_op rd;
  reg_path = PATH_BACKDOOR;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.0;
  set_state('0, '0);
  n_cases = 0;
  for (int c = 0; c < 2; c++) begin
    rstart = c == 1;
    for (int i = 0; i < 4; i++) begin
      foreach (cut_bits[j]) begin
        what = $sformatf("i2c_cut %s after %0d bits of byte %0d", rstart ? "repeated START" : "STOP",
                         cut_bits[j], i);
        ptr = REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 3);
        ops = {};
        if (lcg_range(rng, 0, 1) == 1) ops.push_back(i2c_op(1, ptr, lcg_next(rng), 0));
        cut_ptr = ptr + 4 * ops.size();
        reg_write(cut_ptr, lcg_next(rng), 0);
        reg_write(cut_ptr + 4, lcg_next(rng), 0);
        run_xings(1);  // the read from the crossing after the write's commit
        reg_read(cut_ptr, old_v, 0);
        i2c_raw_begin();
        i2c_write_cut(ptr, ops, i, cut_bits[j], rstart);
        // [R] and one byte: the word's read request shows the pointer, left at the cut word
        rd = i2c_op(0, cut_ptr, 0, 0);
        i2c_expect_q.push_back(rd);
        u_i2c_ctrl.read_txn(1, rstart, rd_bytes);
        i2c_raw_end();
        if (rd.req_seen && rd_bytes[0] != rd.rsp_rdata[7:0])
          fail($sformatf("%s: byte 0 of the read at %04h %02h on the pins, %02h on the bus", what,
                         cut_ptr, rd_bytes[0], rd.rsp_rdata[7:0]));
        run_xings(2);  // status registers: events of earlier crossings
        exp_code = (i != 0) ?
            {16'(cut_ptr), 8'h00, 8'(rstart ? ERR_PARTIAL_RSTART : ERR_PARTIAL_STOP)} : 0;
        reg_read(REG_ERR_CODE, v, 0);
        if (v != exp_code) fail($sformatf("%s: ERR_CODE %08h, expected %08h", what, v, exp_code));
        reg_read(REG_ERR_STATUS, v, 0);
        if (v[ERRS_I2C] != (exp_code != 0))
          fail($sformatf("%s: ERR_STATUS %02h, I2C expected %0d", what, v, exp_code != 0));
        reg_read(cut_ptr, v, 0);
        if (v != old_v)
          fail($sformatf("%s: word %04h reads %08h, was %08h", what, cut_ptr, v, old_v));
        reg_write(REG_ERR_CODE, 0, 0);  // also after a wrong report, so the next case starts clean
        reg_write(REG_ERR_STATUS, 32'h1 << ERRS_I2C, 0);
        // the next whole word is written
        wr_data = lcg_next(rng) & 32'h07FF_FFFF;  // TEST_PATTERN [26:0]
        i2c_raw_begin();
        i2c_write_words(cut_ptr, {i2c_op(1, cut_ptr, wr_data, 0)});
        i2c_raw_end();
        run_xings(1);
        reg_read(cut_ptr, v, 0);
        if (v != wr_data)
          fail($sformatf("%s: word %04h reads %08h after a whole word %08h", what, cut_ptr, v, wr_data));
        $display("FIGURE %s: %0d bytes counted, ERR_CODE %08h, pointer at %04h", what, i,
                 exp_code, cut_ptr);
        n_cases++;
      end
    end
  end
  $display("FIGURE i2c_cut: %0d cut words", n_cases);
endtask

// The target's watchdog with SCL held high in the ACK slot of byte 1 of a word (the target pulls
// SDA): after 2^20 cycles SDA released while SCL is high, I2C_TIMEOUT with the word's address,
// WDOG_TRIP_CNT, WDOG_LAST 5; the word not written, the next transfer works.
task automatic test_i2c_wdog_high();
  /*verilator no_inline_task*/
  int unsigned old_v;
  int unsigned v;
  int ptr;
  bit ack;
  longint held_from;
  longint released_at;
  bit told_model;
  reg_path = PATH_BACKDOOR;  // set-up and checks; the held transfer on the pins
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.05, 0.0, 0.0);
  fc_p_link_reset = 0.0;
  set_state('0, '0);
  ptr = REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 1);
  reg_write(ptr, lcg_next(rng), 0);
  run_xings(1);  // the read from the crossing after the write's commit
  reg_read(ptr, old_v, 0);
  i2c_raw_begin();
  u_i2c_ctrl.address_ptr(ptr);
  u_i2c_ctrl.send_byte(8'(lcg_next(rng)), ack);
  u_i2c_ctrl.send_byte(8'(lcg_next(rng)), ack);
  // send_byte returns tHIGH after the ACK slot's SCL rise, the last edge
  held_from = cycle - longint'(260.0 / 2.5);
  if (i2c_sda_oe !== 1'b1) fail("the target does not ACK byte 1");
  u_i2c_ctrl.wdog_window = 1;
  released_at = -1;
  told_model = 0;
  while (cycle < held_from + I2C_WDOG_CYCLES + 10 * I2C_WDOG_SLACK) begin
    tick();
    if (released_at < 0 && i2c_sda_oe === 1'b0) released_at = cycle;
    if (!told_model && cycle >= held_from + I2C_WDOG_CYCLES) begin
      trl_model_i2c_event(xing, phase, I2C_WDOG_SLACK, ERR_I2C_TIMEOUT, ptr);
      told_model = 1;
    end
  end
  u_i2c_ctrl.wdog_window = 0;
  $display("FIGURE i2c_wdog_high: SDA released with SCL high %0d cycles after the last SCL edge (bound 2^20 = %0d)",
           released_at - held_from, I2C_WDOG_CYCLES);
  if (released_at < 0) fail("the watchdog did not release SDA");
  else if (released_at - held_from < I2C_WDOG_CYCLES ||
           released_at - held_from > I2C_WDOG_CYCLES + I2C_WDOG_SLACK)
    fail($sformatf("SDA released %0d cycles after the last SCL edge", released_at - held_from));
  u_i2c_ctrl.stop_cond();
  i2c_raw_end();
  run_xings(2);
  i2c_event_check(ERR_I2C_TIMEOUT, ptr, 1, "i2c_wdog_high");
  reg_read(REG_WDOG_TRIP_CNT, v, 0);
  if (v != 1) fail($sformatf("WDOG_TRIP_CNT %0d after one I2C trip", v));
  reg_read(REG_WDOG_LAST, v, 0);
  if (v != 5) fail($sformatf("WDOG_LAST %0d after the I2C watchdog", v));
  reg_read(ptr, v, 0);
  if (v != old_v) fail($sformatf("word %04h reads %08h after the time-out, written %08h", ptr, v, old_v));
  reg_write(ptr, ~old_v, 0);
  reg_read(ptr, v, 0);
endtask

function automatic bit i2c_test_known(input string name);
  return name == "i2c_regs" || name == "i2c_partial" || name == "i2c_spikes" ||
      name == "i2c_config" || name == "i2c_ops" || name == "i2c_ops_clear" || name == "i2c_wdog" ||
      name == "i2c_cover" || name == "i2c_wdog_high" || name == "i2c_cut";
endfunction

task automatic run_i2c_test(input string name);
  /*verilator no_inline_task*/
  void'($value$plusargs("I2C_ACCESSES=%d", i2c_accesses));
  i2c_start((name == "i2c_ops" || name == "i2c_ops_clear") ? CTX_POSITIVE : -1);
  case (name)
    "i2c_regs": test_i2c_regs();
    "i2c_partial": test_i2c_partial();
    "i2c_spikes": test_i2c_spikes();
    "i2c_config": test_i2c_config(i2c_accesses);
    "i2c_ops": test_i2c_ops(0);
    "i2c_ops_clear": test_i2c_ops(1);
    "i2c_wdog": test_i2c_wdog();
    "i2c_cover": test_i2c_cover();
    "i2c_wdog_high": test_i2c_wdog_high();
    "i2c_cut": test_i2c_cut();
    default: ;
  endcase
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
