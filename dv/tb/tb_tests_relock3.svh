// relock_cmd (Timing, Phase restart, cut work; Phase-jump review J6): a CTX_CMD of each op whose
// step a forced value cuts is applied at step 0 of the new lock; a CTX_CMD requested in crossing 0
// of the new lock is refused, one on (1, 0) or later accepted. Expected values from the model.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int CUT_ON_STEP = 0;  // forced on (j+1, 0), the cycle of step j
localparam int CUT_ON_COMMIT = 1;  // forced on (j, 9), the cycle the write commits at the end of
localparam int CUT_PENDING = 2;  // forced on (j, q), the write requested on (j, p < q) pending
localparam int CMD_CUT_KINDS = 3;
localparam int CMD_CLEAR_AFTER = 12;  // unlocked cycles before ERR_CODE is cleared: past the trip's capture
localparam int CMD_ROW_WORDS = 10;  // words read back per zeroed bank, one per row

int cmd_rounds = 1;  // +ROUNDS=n: the five ops under the three cuts n times
int cmd_restarts = 0;
int cmd_jumps = 0;
int cmd_on_1_0 = 0;  // probes requested exactly on (1, 0)

function automatic string cmd_op_name(input int op);
  case (op)
    CTX_OP_STAGE: return "STAGE";
    CTX_OP_COMMIT: return "COMMIT";
    CTX_OP_ABORT: return "ABORT";
    CTX_OP_QUARANTINE: return "QUARANTINE";
    default: return "CLEAR";
  endcase
endfunction

function automatic string cmd_cut_name(input int kind);
  case (kind)
    CUT_ON_STEP: return "on its step's cycle";
    CUT_ON_COMMIT: return "on the commit cycle (j, 9)";
    default: return "with the write pending";
  endcase
endfunction

// Forced value on (k, p): 10..15 in u_phase, or (odd n) a jump in u_phase or u_phase_due. While
// unlocked ERR_CODE is cleared (writes while unlocked commit at once), so the crossing-0 refusal is
// the code it captures; relock with a code of the table other than BCR (no orbit boundary, so an
// ARMED commit stays ARMED). Returns with (0, 1) the next cycle.
task automatic cmd_restart(input string what, input int n, input int k, input int p);
  /*verilator no_inline_task*/
  int codes[3] = '{int'(FC_IDLE), int'(FC_RESYNC), int'(FC_TEST)};
  int v;
  int gap;
  reg_op r;
  run_to(k, p);
  if (xing != k || phase != p)
    fail($sformatf("%s: force due on (%0d, %0d) placed on (%0d, %0d)", what, k, p, xing, phase));
  out_open = PHASE_OPEN_CYCLES;
  tick();  // (k, p) driven
  if (n % 2 == 0) begin
    v = 10 + lcg_range(rng, 0, 5);
    phase_force(v);
    trl_model_phase_restart(k, p);
  end else begin
    v = (p + lcg_range(rng, 1, 9)) % 10;
    phase_jump((n / 2) % 2, v, lcg_range(rng, 0, 2));
    trl_model_phase_upset(k, p, v);
    cmd_jumps++;
  end
  cmd_restarts++;
  locked = 0;
  phase_unlocked = 1;
  phase_drop_plans();
  repeat (CMD_CLEAR_AFTER) tick();
  reg_unlocked = 1;
  r = reg_at(-1, 0, 1, REG_ERR_CODE, 0, 0);
  r.backdoor = 1;  // the pins' worker waits for the lock
  reg_wait_done(r);
  reg_unlocked = 0;
  next_write_xing = 0;  // the clear committed at once
  gap = lcg_range(rng, 2, 20);
  repeat (gap) tick();
  lock(codes[lcg_range(rng, 0, 2)]);
  phase_unlocked = 0;
  $display("INFO %s: %s %0d on (%0d, %0d), ERR_CODE cleared while unlocked, relocked %0d cycles after",
           what, pick(n % 2 == 0, "u_phase forced", pick((n / 2) % 2 == 1, "u_phase_due jump",
           "u_phase jump")), v, k, p, CMD_CLEAR_AFTER + gap + 5);
endtask

// The command requested on (j, p), j two crossings on, and its step j cut as kind gives.
task automatic cmd_request_cut(input string what, input int n, input int op, input int arg,
                               input int kind);
  /*verilator no_inline_task*/
  int j;
  int p;
  int fx;
  int fp;
  reg_op r;
  relock_quiet_bus();
  j = xing + 2;
  p = lcg_range(rng, 0, (kind == CUT_PENDING) ? 7 : 8);
  r = reg_at(j, p, 1, REG_CTX_CMD, ctx_word(op, arg), 0);
  while (!r.req_seen) tick();
  if (r.req_phase > 8 || (kind == CUT_PENDING && r.req_phase > 7)) begin
    fail($sformatf("%s: request due on (%0d, %0d) placed on (%0d, %0d)", what, j, p, r.req_xing,
                   r.req_phase));
    kind = CUT_ON_STEP;
  end
  j = r.req_xing;
  case (kind)
    CUT_ON_STEP: begin
      fx = j + 1;
      fp = 0;
    end
    CUT_ON_COMMIT: begin
      fx = j;
      fp = CYCLES_PER_XING - 1;
    end
    default: begin
      fx = j;
      fp = lcg_range(rng, r.req_phase + 1, CYCLES_PER_XING - 2);
    end
  endcase
  $display("INFO %s: %s %0d requested on (%0d, %0d), forced on (%0d, %0d) %s", what,
           cmd_op_name(op), arg, j, r.req_phase, fx, fp, cmd_cut_name(kind));
  cmd_restart(what, n, fx, fp);
  if (!r.done) fail($sformatf("%s: no answer to the command by the relock", what));
endtask

// The crossing-0 CTX_CMD: QUARANTINE q refused (CMD_REFUSED) while the cut command waits for step
// 0, or accepted when nothing was cut; requested on a drawn phase 1..9 of crossing 0.
task automatic cmd_xing0(input string what, input int q, input bit refused);
  /*verilator no_inline_task*/
  reg_op r;
  r = reg_at(0, lcg_range(rng, 1, 9), 1, REG_CTX_CMD, ctx_word(CTX_OP_QUARANTINE, q),
             refused ? int'(ERR_CMD_REFUSED) : 0);
  reg_wait_done(r);
  if (r.req_xing != 0)
    fail($sformatf("%s: crossing-0 QUARANTINE %0d placed on (%0d, %0d)", what, q, r.req_xing,
                   r.req_phase));
  if (!r.rsp_ok) next_write_xing = 1;  // a refused write holds no buffer: the probe on (1, 0)
endtask

// Probe on (1, 0): the CTX_CMD (or ALIGN_DELAY write) whose answer shows the cut command applied at
// step 0; placed later when the bus is still busy.
task automatic cmd_probe(input string what, input int addr, input int unsigned data,
                         input int expect_code);
  /*verilator no_inline_task*/
  reg_op r;
  r = reg_at(1, 0, 1, addr, data, expect_code);
  reg_wait_done(r);
  if (r.req_xing == 1 && r.req_phase == 0) cmd_on_1_0++;
  $display("INFO %s: probe %04h data %08h on (%0d, %0d), answer %02h", what, addr, data,
           r.req_xing, r.req_phase, r.rsp_ok ? 0 : r.rsp_err);
endtask

// CTX_STATUS read on (x, p); fails when the bus placed it in another crossing.
task automatic cmd_status_at(input string what, input int x, input int p, output int unsigned v);
  /*verilator no_inline_task*/
  reg_op r;
  r = reg_at(x, p, 0, REG_CTX_STATUS, 0, 0);
  reg_wait_done(r);
  v = r.rsp_rdata;
  if (r.req_xing != x)
    fail($sformatf("%s: CTX_STATUS due on (%0d, %0d) placed on (%0d, %0d)", what, x, p,
                   r.req_xing, r.req_phase));
endtask

// After each relock: ERR_CODE holds the refusal (or 0), MOD_STATE shows q as the refusal left it,
// the watchdog count, and frames compared from crossing 6 of the new lock.
task automatic cmd_after(input string what, input int q, input bit refused, input int first_checked);
  /*verilator no_inline_task*/
  int unsigned v;
  reg_read(REG_ERR_CODE, v);
  if (refused && v != ((int'(REG_CTX_CMD) << 16) | int'(ERR_CMD_REFUSED)))
    fail($sformatf("%s: ERR_CODE %08h after the crossing-0 refusal", what, v));
  if (!refused && v != 0) fail($sformatf("%s: ERR_CODE %08h, nothing refused", what, v));
  reg_read(REG_ERR_STATUS, v);
  if (refused && !v[ERRS_REG]) fail($sformatf("%s: ERR_STATUS %02h without REG", what, v));
  reg_read(REG_MOD_STATE, v);
  if (refused && v[q]) fail($sformatf("%s: MOD_STATE %08h, the refused QUARANTINE %0d applied", what, v, q));
  reg_read(REG_WDOG_TRIP_CNT, v);
  if (v != cmd_restarts) fail($sformatf("%s: WDOG_TRIP_CNT %0d after %0d restarts", what, v, cmd_restarts));
  reg_read(REG_WDOG_LAST, v);
  if (v != WDOG_ID_PHASE) fail($sformatf("%s: WDOG_LAST %0d", what, v));
  run_to(LATENCY_XINGS + 2, 0);
  if (frames_checked == first_checked)
    fail($sformatf("%s: no frame compared by crossing %0d of the new lock", what, xing));
endtask

// One word per row of bank b reads zero.
task automatic cmd_bank_zero(input string what, input int b);
  /*verilator no_inline_task*/
  int unsigned v;
  for (int r = 0; r < CMD_ROW_WORDS; r++) begin
    read_window(b, CTX_WORDS * r + lcg_range(rng, 0, CTX_WORDS - 1), v);
    if (v != 0) fail($sformatf("%s: bank %0d row %0d not zero (%08h)", what, b, r, v));
  end
endtask

// Case n: op cut as kind gives, on module (bank) m; q another module for the crossing-0 command.
task automatic cmd_case(input int n, input int op, input int kind);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int m2;
  int q;
  int k;
  int jb;
  int first_checked;
  int n_busy;
  string what;
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  m2 = lcg_range(rng, 0, NUM_MODULES - 1);
  q = (m + lcg_range(rng, 1, NUM_MODULES - 1)) % NUM_MODULES;
  what = $sformatf("relock_cmd %0d (%s %0d %s)", n, cmd_op_name(op), m, cmd_cut_name(kind));
  // the state each op is accepted in: IDLE (STAGE, QUARANTINE), LOADING with the image staged
  // (COMMIT, m quarantined so ALIGN_DELAY[m] shows the commit), ARMED (ABORT), m quarantined
  // for more than four crossings (CLEAR)
  case (op)
    CTX_OP_STAGE: begin
      make_image(32'h3F00 + n, -1, img);
      bank_load(STAGING_BANK, img);  // not read in IDLE: zeroed by the STAGE
    end
    CTX_OP_COMMIT: begin
      ctx_cmd(CTX_OP_QUARANTINE, m);
      make_image(32'h3F00 + n, -1, img);
      stage_open(m);
      stage_fill(img, 0);
    end
    CTX_OP_ABORT: begin
      make_image(32'h3F00 + n, -1, img);
      stage_open(m);
      stage_fill(img, 0);
      commit_at(m, xing + 2, k, jb);
      run_to(k + 4, 2);
      ctx_status(v);
      if (st_of(v) != CS_ARMED) fail($sformatf("%s: CTX_STATUS %08h before the ABORT, not ARMED", what, v));
    end
    CTX_OP_CLEAR: begin
      ctx_cmd(CTX_OP_QUARANTINE, m);
      run_xings(8);
    end
    default: ;
  endcase
  cmd_request_cut(what, n, op, (op == CTX_OP_ABORT) ? 0 : m, kind);
  first_checked = frames_checked;
  cmd_xing0(what, q, 1);
  case (op)
    CTX_OP_STAGE: begin
      // LOADING from step 0: ABORT accepted on (1, 0); staging zeroed in crossing 1
      cmd_probe(what, REG_CTX_CMD, ctx_word(CTX_OP_ABORT, 0), 0);
      cmd_status_at(what, 1, 7, v);
      if (!v[CTXS_CLEAR_BUSY]) fail($sformatf("%s: CTX_STATUS %08h in crossing 1 without CLEAR_BUSY", what, v));
      cmd_status_at(what, 2, 5, v);
      if (v[CTXS_CLEAR_BUSY]) fail($sformatf("%s: CTX_STATUS %08h, CLEAR_BUSY in crossing 2", what, v));
      cmd_bank_zero(what, STAGING_BANK);
      poll_state(CS_IDLE, 4, v);
    end
    CTX_OP_COMMIT: begin
      // CHECKING from step 0: ALIGN_DELAY[m] on (1, 0) refused; the pass's result at step 2
      cmd_probe(what, REG_ALIGN_DELAY + 4 * m, lcg_range(rng, 1, 15), ERR_ALIGN_ACTIVE);
      run_to(4, 2);
      ctx_status(v);
      if (st_of(v) != CS_ARMED) fail($sformatf("%s: CTX_STATUS %08h in crossing 4, not ARMED", what, v));
      ctx_cmd(CTX_OP_ABORT, 0);
      poll_state(CS_LOADING, 4, v);
      if (result_of(v) != ERR_ABORT_CMD) fail($sformatf("%s: RESULT %02h after ABORT", what, result_of(v)));
      ctx_cmd(CTX_OP_ABORT, 0);
      poll_state(CS_IDLE, 4, v);
    end
    CTX_OP_ABORT: begin
      // LOADING with ABORT_CMD from step 0: STAGE m2 accepted on (1, 0)
      cmd_probe(what, REG_CTX_CMD, ctx_word(CTX_OP_STAGE, m2), 0);
      poll_state(CS_LOADING, 4, v);
      if (result_of(v) != ERR_ABORT_CMD || int'((v >> CTXS_TARGET_LSB) & 15) != m2)
        fail($sformatf("%s: CTX_STATUS %08h, expected RESULT ABORT_CMD and TARGET %0d", what, v, m2));
      ctx_cmd(CTX_OP_ABORT, 0);
      poll_state(CS_IDLE, 4, v);
    end
    CTX_OP_QUARANTINE: begin
      // m quarantined from frame 0: CLEAR m accepted on (1, 0), applied at step 1
      cmd_probe(what, REG_CTX_CMD, ctx_word(CTX_OP_CLEAR, m), 0);
      reg_read(REG_MOD_STATE, v);
      if (!v[m]) fail($sformatf("%s: MOD_STATE %08h, module %0d not quarantined", what, v, m));
      poll_clear_done(1, 10, v, n_busy);
      cmd_bank_zero(what, m);
    end
    default: begin
      // the clear starts at step 0: rows in crossing 1, CLEAR_DONE from (2, 0)
      cmd_probe(what, REG_CTX_CMD, ctx_word(CTX_OP_QUARANTINE, m), 0);
      cmd_status_at(what, 1, 7, v);
      if (!v[CTXS_CLEAR_BUSY] || v[CTXS_CLEAR_DONE] || int'((v >> CTXS_CLEAR_BANK_LSB) & 15) != m)
        fail($sformatf("%s: CTX_STATUS %08h in crossing 1, expected CLEAR_BUSY, bank %0d", what, v, m));
      cmd_status_at(what, 2, 5, v);
      if (v[CTXS_CLEAR_BUSY] || !v[CTXS_CLEAR_DONE])
        fail($sformatf("%s: CTX_STATUS %08h in crossing 2, expected CLEAR_DONE", what, v));
      cmd_bank_zero(what, m);
    end
  endcase
  cmd_after(what, q, 1, first_checked);
  if (op == CTX_OP_QUARANTINE || op == CTX_OP_CLEAR) reload_bank(m);
  if (op != CTX_OP_STAGE && op != CTX_OP_ABORT) release_module(m);
endtask

// A restart with no command cut: a CTX_CMD in crossing 0 of the new lock is accepted as usual.
task automatic cmd_control(input int n);
  /*verilator no_inline_task*/
  int q;
  int first_checked;
  string what;
  what = $sformatf("relock_cmd %0d (nothing cut)", n);
  q = lcg_range(rng, 0, NUM_MODULES - 1);
  relock_quiet_bus();
  cmd_restart(what, n, xing + 2, lcg_range(rng, 0, 9));
  first_checked = frames_checked;
  cmd_xing0(what, q, 0);
  cmd_after(what, q, 0, first_checked);
  release_module(q);
endtask

task automatic test_relock_cmd();
  /*verilator no_inline_task*/
  int ops[5] = '{CTX_OP_STAGE, CTX_OP_COMMIT, CTX_OP_ABORT, CTX_OP_QUARANTINE, CTX_OP_CLEAR};
  int n;
  void'($value$plusargs("ROUNDS=%d", cmd_rounds));
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
  fc_no_bcr = 1;  // no orbit boundary: an ARMED commit waits
  set_state('0, '0);
  run_xings(4);
  n = 0;
  for (int round = 0; round < cmd_rounds; round++) begin
    for (int kind = 0; kind < CMD_CUT_KINDS; kind++) begin
      foreach (ops[i]) begin
        cmd_case(n, ops[i], kind);
        n++;
        run_xings(lcg_range(rng, 2, 6));
      end
    end
  end
  cmd_control(n);
  $display("FIGURE relock_cmd: %0d commands (STAGE, COMMIT, ABORT, QUARANTINE, CLEAR) cut on their step's cycle, on (j, 9) and with the write pending (%0d by jumps): each applied at step 0 of the new lock, a CTX_CMD in crossing 0 refused, the probe on (1, 0) (%0d placed there) answered as step 0 leaves it; one restart with nothing cut, its crossing-0 command accepted; frames and registers against the model",
           n, cmd_jumps, cmd_on_1_0);
endtask

task automatic run_relock3_test(input string name);
  /*verilator no_inline_task*/
  start(CTX_POSITIVE, 2, FC_IDLE);
  test_relock_cmd();
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
