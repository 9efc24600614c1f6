// Phase restart (Timing, Phase restart): two copies of the phase counter forced outside 0..9
// under traffic, relock by the next strobe; outputs as the specification gives them until the
// bound, every frame against the model from crossing 6 of the new lock. No reset in between.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int PHASE_RESTARTS = 6;
localparam int WDOG_ID_PHASE = 4;
localparam int RESTART_IN_COMMIT = 2;  // restart number forced while a commit is ARMED
localparam int RESTART_IN_CLEAR = 4;  // restart number forced in a staging clear's row crossing

int phase_restarts = PHASE_RESTARTS;  // +RESTARTS=n
int phase_forced_on = -1;  // +RESTART_PHASE=p: every restart forced on phase p, else drawn
int relock_noise_strobes = 0;  // noise strobes on the unlocked cycles before each relock

// Forced value on the cycle just driven: two copies written between the edges, so the voted
// phase shows it until the next edge (Test access, phase restart).
function automatic void phase_force(input int value);
  dut_write(DW_PHASE, 0, 'b011, 0, 0, 0, value);  // copies 0 and 1
endfunction

// Phase jump on the cycle just driven: two drawn copies of u_phase (jump_reg 0) or of its shadow
// u_phase_due (1) written to value, the third kept.
function automatic void phase_jump(input int jump_reg, input int value, input int kept);
  dut_write((jump_reg == 0) ? DW_PHASE : DW_PHASE_DUE, 0, 'b111 & ~(1 << kept), 0, 0, 0, value);
endfunction

// One restart: forced value v on (k, p) (a value outside 0..9 in u_phase, or with jump_reg 0 or
// 1 a jump to v in u_phase or u_phase_due), unlocked for a few cycles, relock with code.
task automatic phase_restart_once(input int n, input int k, input int p, input int v,
                                  input int gap, input int code, output longint forced_cycle,
                                  input int jump_reg = -1);
  /*verilator no_inline_task*/
  // reads compared and no backdoor state due: the model's crossing count restarts at the force
  while (!bus_free() || reg_q.size() != 0 || sched_quar.size() != 0 || read_cmp_q.size() != 0)
    tick();
  run_to(k, p);
  if (xing != k || phase != p)
    fail($sformatf("phase_restart %0d: force due on (%0d, %0d) placed on (%0d, %0d)", n, k, p, xing, phase));
  out_open = PHASE_OPEN_CYCLES;  // from the monitor call of (k, p) on
  tick();  // (k, p) driven
  if (jump_reg < 0) begin
    phase_force(v);
    trl_model_phase_restart(k, p);
  end else begin
    phase_jump(jump_reg, v, lcg_range(rng, 0, 2));
    trl_model_phase_upset(k, p, v);
  end
  forced_cycle = cycle - 1;
  locked = 0;  // unlocked from the next cycle: inputs ignored, outputs 0 after the open cycles
  phase_unlocked = 1;
  phase_drop_plans();
  fc_unlocked_noise = relock_noise_strobes;
  repeat (gap) tick();
  lock(code);
  phase_unlocked = 0;
  $display("INFO %s %0d: %s forced to %0d on (%0d, %0d), relocked %0d cycles later with code %02h",
           test_name, n, pick(jump_reg == 1, "u_phase_due", "u_phase"), v, k, p, gap + 1, code);
endtask

task automatic test_phase_restart();
  /*verilator no_inline_task*/
  int codes[4] = '{int'(FC_IDLE), int'(FC_BCR), int'(FC_RESYNC), int'(FC_TEST)};
  int p;
  int v;
  int gap;
  int code;
  int first_checked;
  int worst_xings;
  int k_force;
  int m;
  int k;
  int j;
  int s;
  longint forced_cycle;
  longint worst_cycles;
  int unsigned value;
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned zero[CTX_IMAGE_WORDS];
  reg_op r;
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) zero[w] = 0;
  void'($value$plusargs("RESTARTS=%d", phase_restarts));
  void'($value$plusargs("RESTART_PHASE=%d", phase_forced_on));
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;  // overloaded modules keep the packer's deficits moving
  tr_mode[NUM_MODULES-1] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
  fc_p_link_reset = 0.2;
  set_state('0, '0);
  run_xings(40);
  worst_cycles = 0;
  worst_xings = 0;
  for (int n = 0; n < phase_restarts; n++) begin
    // every phase 0..9 in turn, values 10..15, gaps from 0 cycles to a few crossings
    p = (n + lcg_range(rng, 0, 1) * 5) % int'(CYCLES_PER_XING);
    if (phase_forced_on >= 0) p = phase_forced_on;  // the draws stay, so the seed's other choices hold
    v = 10 + lcg_range(rng, 0, 5);
    gap = (n == 0) ? 0 : lcg_range(rng, 0, 35);
    code = codes[lcg_range(rng, 0, 3)];
    k_force = xing + lcg_range(rng, 5, 60);
    if (n == RESTART_IN_COMMIT) begin
      // ARMED from step k + 2; ORBIT_LEN 3564 and no BCR keep BC off 0 until the force
      m = lcg_range(rng, 0, NUM_MODULES - 1);
      make_image(32'h3600, -1, img);
      stage_open(m);
      stage_fill(img, 0);
      for (int x = xing; x <= xing + 12; x++) fc_sched[x] = FC_IDLE;
      commit_at(m, xing + 2, k, j);
      k_force = k + 4 + lcg_range(rng, 0, 2);
      code = FC_BCR;  // no orbit boundary after a restart until a BCR: this one, at once
    end else if (n == RESTART_IN_CLEAR) begin
      // staging not read (IDLE, no target); CLEAR N at step s writes its rows in crossing s + 1
      make_image(32'h3700, -1, img);
      bank_load(STAGING_BANK, img);
      ctx_cmd_at(xing + 2, lcg_range(rng, 0, 3), CTX_OP_CLEAR, NUM_MODULES, 0, r);
      s = step_of(r);
      k_force = s + 1;
    end
    phase_restart_once(n, k_force, p, v, gap, code, forced_cycle);
    first_checked = frames_checked;
    while (frames_checked == first_checked) tick();
    // the first frame compared is that of aligned crossing 0, sent in crossing 6 of the new lock
    if (cycle - forced_cycle > worst_cycles) worst_cycles = cycle - forced_cycle;
    if ((cycle - forced_cycle + 9) / CYCLES_PER_XING > worst_xings)
      worst_xings = int'((cycle - forced_cycle + 9) / CYCLES_PER_XING);
    // the commit kept: SWAP at step 0 of the new lock (the relocking BCR, BC(0) = 0), then to IDLE
    if (n == RESTART_IN_COMMIT) commit_finish(m, k, 0, CTX_RESULT_COMMITTED, "phase_restart commit");
    run_xings(lcg_range(rng, 2, 30));
    if (n == RESTART_IN_CLEAR) begin
      ctx_status(value);
      if (!value[CTXS_CLEAR_DONE] || value[CTXS_CLEAR_BUSY])
        fail($sformatf("phase_restart: CTX_STATUS %08h after a clear cut by the restart", value));
      check_bank_reads(STAGING_BANK, zero, "phase_restart clear");
    end
    // phase watchdog against the specification as well as the model
    reg_read(REG_WDOG_LAST, value);
    if (value != WDOG_ID_PHASE) fail($sformatf("phase_restart: WDOG_LAST %0d after a forced phase", value));
    reg_read(REG_WDOG_TRIP_CNT, value);
    if (value != n + 1) fail($sformatf("phase_restart: WDOG_TRIP_CNT %0d after %0d forced phases", value, n + 1));
    reg_read(REG_FC_STATUS, value);
    if (value != 1) fail($sformatf("phase_restart: FC_STATUS %08h after the relock", value));
    reg_read(REG_ERR_STATUS, value);
    if (!value[ERRS_WDOG]) fail($sformatf("phase_restart: ERR_STATUS %02h without WDOG", value));
    reg_read(REG_VOTER_MISMATCH_CNT, value);  // the forced copies, one cycle each
    reg_read(REG_ERR_CODE, value);
  end
  $display(
      "FIGURE phase_restart: %0d forced phases, every frame from crossing 6 of each new lock against the model; forced cycle to the end of the first frame compared at most %0d cycles (%0d crossings)",
      phase_restarts, worst_cycles, worst_xings);
endtask

// ---------------------------------------------------------------- restarts in the context FSMs
// A commit cut in CHECKING, SWAP, COPY and RETURN, a module clear cut in its wait and in its rows
// (Timing, Phase restart, cut work); restart_miss also has one module's arrival missing beats in
// each cut crossing. Frames from crossing 6 of each new lock, CTX_STATUS and a word of the bank
// at work in every crossing after the relock and every other read against the model; the outcome
// (RESULT, CLEAR_DONE, bank words, FRAME_ERR_CNT) against the specification too.

localparam int CUT_ORBIT = 8;  // ORBIT_LEN: SWAP within 8 crossings of ARMED, BC(0) = 0 at a lock
localparam int CUT_KINDS = 6;
localparam int CUT_CHECKING = 0;
localparam int CUT_SWAP = 1;
localparam int CUT_COPY = 2;
localparam int CUT_RETURN = 3;
localparam int CUT_CLEAR_WAIT = 4;
localparam int CUT_CLEAR_ROWS = 5;

int cut_rounds = 2;  // +ROUNDS=n: the six kinds n times
bit cut_miss = 0;  // restart_miss: missing beats in the cut crossing
int cut_miss_expected[NUM_MODULES];  // FRAME_ERR_CNT by the specification
bit cut_jump = 0;  // relock_jump: each cut is a phase jump inside 0..9, not a value 10..15
int cut_checks = 0;  // relock_jump: check passes cut, every second with a wrong STAGE_CRC
int cut_jumps_forward = 0;
int cut_jumps_due = 0;  // of them into u_phase_due

function automatic string cut_name(input int kind);
  case (kind)
    CUT_CHECKING: return "CHECKING";
    CUT_SWAP: return "SWAP";
    CUT_COPY: return "COPY";
    CUT_RETURN: return "RETURN";
    CUT_CLEAR_WAIT: return "module clear wait";
    default: return "module clear rows";
  endcase
endfunction

// A cycle drawn from [lo, hi] (cycle numbers 10 x + p of the present lock).
function automatic int cut_cycle(input int lo, input int hi);
  return lcg_range(rng, lo, hi);
endfunction

// The relocking strobe is a BCR: after a restart no crossing is an orbit boundary until one
// (Timing, Phase restart), so an ARMED commit swaps on the new count's boundaries. The drawn code
// is dropped, the draw kept for the same stream.
function automatic int cut_relock_code(input int drawn);
  return int'(FC_BCR);
endfunction

// Jump n on (k, p) to a drawn value past the phase due (forward) or before it, in u_phase or
// u_phase_due: over restart_ctx's order of kinds, each kind gets both directions and both
// registers in two rounds. Relock by a drawn code after a drawn gap.
task automatic cut_jump_restart(input int n, input int k, input int p, output longint forced_cycle);
  /*verilator no_inline_task*/
  int codes[4] = '{int'(FC_IDLE), int'(FC_BCR), int'(FC_RESYNC), int'(FC_TEST)};
  bit forward;
  int v;
  int jump_reg;
  forward = (p == 0) || (p != int'(CYCLES_PER_XING) - 1 && (n + n / 4) % 2 == 0);
  v = forward ? lcg_range(rng, p + 1, int'(CYCLES_PER_XING) - 1) : lcg_range(rng, 0, p - 1);
  jump_reg = (n / 4 + n / 2) % 2;
  cut_jumps_forward += int'(forward);
  cut_jumps_due += jump_reg;
  phase_restart_once(n, k, p, v, lcg_range(rng, 0, 35),
                     cut_relock_code(codes[lcg_range(rng, 0, 3)]), forced_cycle, jump_reg);
endtask

// Restart n forced on cycle c; with cut_miss, module mm's arrival of that crossing misses beats
// (drawn, at least one) when the forced phase is not 0. Returns right after the relock.
task automatic cut_restart(input int n, input int c, output int mm);
  /*verilator no_inline_task*/
  int codes[4] = '{int'(FC_IDLE), int'(FC_BCR), int'(FC_RESYNC), int'(FC_TEST)};
  int k;
  int p;
  longint forced_cycle;
  k = c / CYCLES_PER_XING;
  p = c % CYCLES_PER_XING;
  mm = -1;
  while (!bus_free() || reg_q.size() != 0 || sched_quar.size() != 0 || read_cmp_q.size() != 0)
    tick();
  if (cut_miss && p != 0) begin
    run_to(k, 0);
    mm = lcg_range(rng, 0, NUM_MODULES - 1);
    tr_miss[mm] = 1.0;
    tick();  // (k, 0) driven: the arrival of crossing k drawn
    tr_miss[mm] = 0.0;
    for (int b = 0; b < p && b < int'(NUM_BEATS); b++) begin
      if (!cur_valid[mm][b]) begin
        cut_miss_expected[mm]++;  // a missing beat before the forced cycle counts the arrival
        break;
      end
    end
    $display("INFO %s %0d: module %0d beats %b in the cut crossing", test_name, n, mm,
             cur_valid[mm]);
  end
  if (cut_jump) cut_jump_restart(n, k, p, forced_cycle);
  else
    phase_restart_once(n, k, p, 10 + lcg_range(rng, 0, 5), lcg_range(rng, 0, 35),
                       cut_relock_code(codes[lcg_range(rng, 0, 3)]), forced_cycle);
  orb_b0 = 0;  // BC(0) = 0 at the new lock (a relocking BCR, BCR_VALUE 0), no BCR after it
  orb_len = CUT_ORBIT;
endtask

// A clear cut in its rows writes them again in crossing 0 of the new lock: CTX_STATUS read there
// shows CLEAR_BUSY (and CLEAR_DONE 0 for a CLEAR), never done before its last row.
task automatic cut_clear_busy(input int n, input bit is_clear);
  /*verilator no_inline_task*/
  reg_op r;
  r = reg_at(0, lcg_range(rng, 2, 8), 0, REG_CTX_STATUS, 0, 0);
  reg_wait_done(r);
  if (r.req_xing == 0 && r.req_phase <= 8 &&
      (!r.rsp_rdata[CTXS_CLEAR_BUSY] || (is_clear && r.rsp_rdata[CTXS_CLEAR_DONE])))
    fail($sformatf("%s %0d: CTX_STATUS %08h on (0, %0d), the rows redone in crossing 0 not done",
                   test_name, n, r.rsp_rdata, r.req_phase));
endtask

// CTX_STATUS and a drawn word of bank b, read on a drawn phase of crossings 1..last of the new
// lock, where the cut work runs again (compared with the model).
task automatic cut_watch(input int last, input int b);
  /*verilator no_inline_task*/
  int unsigned v;
  for (int x = 1; x <= last; x++) begin
    run_to(x, lcg_range(rng, 1, 7));
    ctx_status(v);
    read_window(b, lcg_range(rng, 0, CTX_IMAGE_WORDS - 1), v);
  end
endtask

// After restart n: watchdog registers against the specification, FRAME_ERR_CNT of the cut
// arrival's module against the specification; all of them against the model.
task automatic cut_after(input int n, input int mm);
  /*verilator no_inline_task*/
  int unsigned value;
  reg_read(REG_WDOG_LAST, value);
  if (value != WDOG_ID_PHASE) fail($sformatf("%s %0d: WDOG_LAST %0d", test_name, n, value));
  reg_read(REG_WDOG_TRIP_CNT, value);
  if (value != n + 1) fail($sformatf("%s: WDOG_TRIP_CNT %0d after %0d forced phases", test_name, value, n + 1));
  reg_read(REG_FC_STATUS, value);
  if (value != 1) fail($sformatf("%s %0d: FC_STATUS %08h after the relock", test_name, n, value));
  reg_read(REG_ERR_CODE, value);
  reg_read(REG_STAGE_CRC, value);
  if (mm >= 0) begin
    reg_read(REG_FRAME_ERR_CNT + 4 * mm, value);
    if (value != cut_miss_expected[mm])
      fail($sformatf("%s %0d: FRAME_ERR_CNT[%0d] %0d, expected %0d", test_name, n, mm, value,
                     cut_miss_expected[mm]));
  end
endtask

// A commit of a fresh image to m cut by restart n in state kind; ends in IDLE with COMMITTED,
// bank m holding the image and staging zero.
task automatic cut_commit(input int n, input int kind, input int m);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned zero[CTX_IMAGE_WORDS];
  int unsigned v;
  int k;
  int j;
  int unsigned old_img[CTX_IMAGE_WORDS];
  int c;
  int mm;
  bit bad_crc;
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) zero[w] = 0;
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) old_img[w] = bank_img[m][w];
  bad_crc = 0;
  if (cut_jump && kind == CUT_CHECKING) begin
    bad_crc = cut_checks % 2 == 1;
    cut_checks++;
  end
  make_image(32'h3800 + n, -1, img);
  stage_open(m);
  stage_fill(img, 0);
  if (bad_crc) reg_write(REG_STAGE_CRC, trl_model_image_crc(img) ^ 32'h0000_0100, 0);
  commit_at(m, xing + 2, k, j);  // step k, ARMED at k + 2, SWAP at j
  if (cut_jump) begin
    // inside the work: the pass's rows, the copy's row writes, RETURN's zeroing rows
    case (kind)
      CUT_CHECKING: c = cut_cycle(10 * (k + 1) + 2, 10 * (k + 2) + 1);
      CUT_COPY: c = cut_cycle(10 * (j + 4) + 1, 10 * (j + 5) + 1);
      default: c = cut_cycle(10 * (j + 9) + 1, 10 * (j + 9) + 9);
    endcase
  end else begin
    case (kind)
      CUT_CHECKING: c = cut_cycle(10 * (k + 1), 10 * (k + 3));  // COMMIT's edge .. result's edge
      CUT_SWAP: c = cut_cycle(10 * (j + 1) + 1, 10 * (j + 4));
      CUT_COPY: c = cut_cycle(10 * (j + 4) + 1, 10 * (j + 6));
      default:  // RETURN, half of them in the zeroing crossing j + 9
        c = (lcg_range(rng, 0, 1) != 0) ? cut_cycle(10 * (j + 9), 10 * (j + 9) + 9) :
            cut_cycle(10 * (j + 6) + 1, 10 * (j + 10));
    endcase
  end
  $display("INFO %s %0d: commit to %0d (COMMIT step %0d, SWAP %0d) cut in %s on (%0d, %0d)",
           test_name, n, m, k, j, cut_name(kind), c / CYCLES_PER_XING, c % CYCLES_PER_XING);
  cut_restart(n, c, mm);
  if (cut_jump && kind == CUT_RETURN) cut_clear_busy(n, 0);
  cut_watch(CUT_ORBIT, (kind == CUT_COPY) ? m : STAGING_BANK);
  if (bad_crc) begin
    // the pass again in crossing 0 finds the CRC wrong: LOADING with CHECK_CRC, bank m kept
    poll_state(CS_LOADING, CUT_ORBIT, v);
    if (result_of(v) != ERR_CHECK_CRC)
      fail($sformatf("%s %0d: RESULT %02h after a failing check cut by a jump, expected CHECK_CRC",
                     test_name, n, result_of(v)));
    ctx_cmd(CTX_OP_ABORT, 0, 0);
    poll_state(CS_IDLE, 4, v);
    check_bank_reads(m, old_img, $sformatf("%s %0d bank kept", test_name, n));
    cut_after(n, mm);
    return;
  end
  if (kind == CUT_CHECKING) begin
    // the check starts over at step 0: ARMED at step 2, SWAP at the first boundary >= 3
    commit_finish(m, 0, CUT_ORBIT, CTX_RESULT_COMMITTED, $sformatf("%s %0d", test_name, n));
  end else begin
    poll_state(CS_IDLE, 3 * CUT_ORBIT, v);
    if (result_of(v) != CTX_RESULT_COMMITTED)
      fail($sformatf("%s %0d: RESULT %02h after a commit cut in %s", test_name, n,
                     result_of(v), cut_name(kind)));
  end
  check_bank_reads(m, img, $sformatf("%s %0d bank", test_name, n));
  check_bank_reads(STAGING_BANK, zero, $sformatf("%s %0d staging", test_name, n));
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) bank_img[m][w] = img[w];
  cut_after(n, mm);
endtask

// QUARANTINE m, CLEAR m a crossing later (waits to s = u + 4), cut by restart n in its wait or
// its rows; ends with CLEAR_DONE and every word of bank m zero, then m reloaded and released.
task automatic cut_clear(input int n, input int kind, input int m);
  /*verilator no_inline_task*/
  int unsigned zero[CTX_IMAGE_WORDS];
  int unsigned v;
  int q;
  int s;
  int c;
  int n_busy;
  int mm;
  reg_op r;
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) zero[w] = 0;
  ctx_cmd_at(xing + 2, 2, CTX_OP_QUARANTINE, m, 0, r);
  q = step_of(r);  // u = q - 1
  ctx_cmd_at(q + 1, 2, CTX_OP_CLEAR, m, 0, r);
  s = (step_of(r) > q + 3) ? step_of(r) : q + 3;
  if (kind == CUT_CLEAR_WAIT) c = cut_cycle(10 * (step_of(r) + 1) + 1, 10 * (s + 1));
  else c = cut_cycle(10 * (s + 1) + 1, 10 * (s + 1) + 9);
  $display("INFO %s %0d: CLEAR %0d (QUARANTINE step %0d, CLEAR step %0d, rows from %0d) cut in its %s on (%0d, %0d)",
           test_name, n, m, q, step_of(r), s, pick(kind == CUT_CLEAR_WAIT, "wait", "rows"),
           c / CYCLES_PER_XING, c % CYCLES_PER_XING);
  cut_restart(n, c, mm);
  if (cut_jump && kind == CUT_CLEAR_ROWS) cut_clear_busy(n, 1);
  cut_watch(6, m);
  poll_clear_done(0, 10, v, n_busy);
  if (int'((v >> CTXS_CLEAR_BANK_LSB) & 15) != m)
    fail($sformatf("%s %0d: CTX_STATUS %08h, CLEAR_BANK not %0d", test_name, n, v, m));
  check_bank_reads(m, zero, $sformatf("%s %0d clear", test_name, n));
  cut_after(n, mm);
  reload_bank(m);
  release_module(m);
endtask

task automatic test_restart_ctx();
  /*verilator no_inline_task*/
  int n;
  int m;
  void'($value$plusargs("ROUNDS=%d", cut_rounds));
  for (int i = 0; i < NUM_MODULES; i++) cut_miss_expected[i] = 0;
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
  fc_p_link_reset = 0.2;
  fc_no_bcr = 1;
  set_state('0, '0);
  orbit_setup(CUT_ORBIT);
  run_xings(10);
  n = 0;
  for (int round = 0; round < cut_rounds; round++) begin
    for (int kind = 0; kind < CUT_KINDS; kind++) begin
      m = lcg_range(rng, 0, NUM_MODULES - 1);
      if (kind >= CUT_CLEAR_WAIT) cut_clear(n, kind, m);
      else cut_commit(n, kind, m);
      n++;
      run_xings(lcg_range(rng, 2, 12));
    end
  end
  $display("FIGURE %s: %0d forced phases (commit in CHECKING, SWAP, COPY, RETURN; module clear in its wait and rows%s), every frame from crossing 6 of each new lock and every register read against the model",
           test_name, n, pick(cut_miss, "; missing beats in the cut crossings", ""));
endtask

task automatic run_restart_ctx();
  /*verilator no_inline_task*/
  cut_miss = test_name == "restart_miss";
  start(CTX_POSITIVE, 2, FC_IDLE);
  test_restart_ctx();
  finish_test();
endtask

task automatic run_phase_restart();
  /*verilator no_inline_task*/
  start(CTX_POSITIVE, 2, FC_IDLE);
  test_phase_restart();
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
