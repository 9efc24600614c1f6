// Restarts of the phase-relock review (Fast commands; Timing, Phase restart): the sender's phase
// shifted, phase jumps inside 0..9 (alone and inside cut work), noise strobes; relock on the next
// strobe, every frame from crossing 6 of the new lock against the model.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int RELOCK_SHIFTS = 6;  // sender phase shifts per relock_offphase run
localparam int RELOCK_UPSETS = 6;  // phase jumps per relock_upset run
localparam int RELOCK_GAP = 7;  // cycles after the trip cycle before the sender's next strobe
localparam int PHASE_SHOWN_TRIP = 15;  // the counter on the trip cycle (Fast commands)
localparam int RELOCK_WAIT_CYCLES = 200;  // bound on the wait for the model's restart

int relock_count = -1;  // +SHIFTS=n, +UPSETS=n
int upset_phase = -1;  // +UPSET_PHASE=q (0..9), else drawn
int upset_value = -1;  // +UPSET_VALUE=v (0..15, not q), else drawn
int relock_first_checked = 0;
longint relock_worst_cycles = 0;

// A code of the table, drawn: off-phase strobes with one count in a run (Fast commands).
function automatic int table_code();
  int codes[5] = '{int'(FC_IDLE), int'(FC_BCR), int'(FC_RESYNC), int'(FC_TEST), int'(FC_LINK_RESET)};
  return codes[lcg_range(rng, 0, 4)];
endfunction

// Off-phase strobe of crossing x on phase p with a code of the table.
function automatic void offphase_at(input int x, input int p);
  fc_off_sched[x] = p;
  fc_off_code[x]  = table_code();
endfunction

// No register access, read compare or backdoor state in flight: the model's count restarts.
task automatic relock_quiet_bus();
  /*verilator no_inline_task*/
  while (!bus_free() || reg_q.size() != 0 || sched_quar.size() != 0 || read_cmp_q.size() != 0)
    tick();
endtask

// Waits for the trip the model has due, checks the counter shows 15 on its cycle, relocks
// RELOCK_GAP cycles later with code (the sender's next strobe), then waits for the first frame
// compared: aligned crossing 0, sent in crossing 6 of the new lock. from_cycle: the upset or the
// first shifted strobe, for the figure.
task automatic relock_follow(input string what, input int code, input longint from_cycle);
  /*verilator no_inline_task*/
  int trips;
  int shown;
  trips = n_relock_trips;
  for (int k = 0; relock_trip_xing < 0; k++) begin
    if (k > RELOCK_WAIT_CYCLES) begin
      fail($sformatf("%s: the model gave no restart", what));
      return;
    end
    tick();
  end
  run_to(relock_trip_xing, relock_trip_phase);
  tick();  // the trip cycle driven
  if (n_relock_trips == trips) begin
    fail($sformatf("%s: no restart on the cycle the model gave", what));
    return;
  end
  shown = int'(dut.u_fc.u_phase.q_o);
  if (shown != PHASE_SHOWN_TRIP)
    fail($sformatf("%s: phase counter %0d on the trip cycle, expected %0d", what, shown,
                   PHASE_SHOWN_TRIP));
  relock_allowed = 0;
  fc_unlocked_noise = relock_noise_strobes;
  repeat (RELOCK_GAP) tick();
  lock(code);
  relock_first_checked = frames_checked;
  while (frames_checked == relock_first_checked) tick();
  if (cycle - from_cycle > relock_worst_cycles) relock_worst_cycles = cycle - from_cycle;
endtask

// Watchdog and fast-command registers after trip n (0-based), against the specification; every
// read against the model as well.
task automatic relock_regs(input string what, input int n, input int offphase_before);
  /*verilator no_inline_task*/
  int unsigned v;
  reg_read(REG_WDOG_LAST, v);
  if (v != WDOG_ID_PHASE) fail($sformatf("%s: WDOG_LAST %0d", what, v));
  reg_read(REG_WDOG_TRIP_CNT, v);
  if (v != n + 1) fail($sformatf("%s: WDOG_TRIP_CNT %0d after %0d trips", what, v, n + 1));
  reg_read(REG_FC_STATUS, v);
  if (v != 1) fail($sformatf("%s: FC_STATUS %08h after the relock", what, v));
  reg_read(REG_FC_PHASE_ERR_CNT, v);
  if (v != offphase_before + 4)
    fail($sformatf("%s: FC_PHASE_ERR_CNT %0d, %0d off-phase strobes", what, v, offphase_before + 4));
  reg_read(REG_ERR_STATUS, v);
  if (!v[ERRS_WDOG] || !v[ERRS_FC]) fail($sformatf("%s: ERR_STATUS %02h without WDOG and FC", what, v));
  reg_read(REG_ERR_CODE, v);
  reg_read(REG_VOTER_MISMATCH_CNT, v);
  reg_read(REG_FC_CODE_ERR_CNT, v);
  reg_read(REG_CTX_STATUS, v);
endtask

// Runs that must not trip: three on p, a phase-0 strobe, three more on p; then p and another
// phase alternating over eight crossings with no phase-0 strobe.
task automatic relock_no_trip(input int p);
  /*verilator no_inline_task*/
  int q;
  int x;
  int unsigned trips;
  int unsigned v;
  q = 1 + (p + lcg_range(rng, 0, 7)) % 9;  // another phase
  reg_read(REG_WDOG_TRIP_CNT, trips);
  x = xing + 2;
  for (int i = 0; i < 3; i++) begin
    fc_sched[x+i] = -1;
    offphase_at(x + i, p);
  end
  offphase_at(x + 3, p);  // after the phase-0 strobe of crossing x + 3
  for (int i = 4; i < 6; i++) begin
    fc_sched[x+i] = -1;
    offphase_at(x + i, p);
  end
  x += 7;  // crossing x + 6 strobes on phase 0: the alternating run starts fresh
  for (int i = 0; i < 8; i++) begin
    fc_sched[x+i] = -1;
    offphase_at(x + i, (i % 2 == 0) ? p : q);
  end
  run_to(x + 10, 0);
  reg_read(REG_FC_STATUS, v);
  if (v != 1) fail($sformatf("relock_offphase: FC_STATUS %08h after runs of three (phases %0d, %0d)", v, p, q));
  reg_read(REG_WDOG_TRIP_CNT, v);
  if (v != trips) fail($sformatf("relock_offphase: WDOG_TRIP_CNT %0d after runs of three, was %0d", v, trips));
  $display("INFO relock_offphase: runs of three on phase %0d around a phase-0 strobe, %0d and %0d alternating: no restart",
           p, p, q);
endtask

// Shift n: the sender strobes on phase p instead of 0 in four crossings (with gap crossings
// without any strobe on odd n), then relocks on phase p of the next crossing.
task automatic relock_shift(input int n, input int p);
  /*verilator no_inline_task*/
  int codes[4] = '{int'(FC_IDLE), int'(FC_BCR), int'(FC_RESYNC), int'(FC_TEST)};
  int x;
  int gaps;
  int offphase_before;
  int first_x;
  longint from_cycle;
  string what;
  what = $sformatf("relock_offphase %0d (phase %0d)", n, p);
  relock_quiet_bus();
  offphase_before = n_fc_offphase;
  x = xing + 2;
  first_x = x;
  gaps = 0;
  for (int i = 0; i < 4; i++) begin
    fc_sched[x] = -1;
    offphase_at(x, p);
    x++;
    if (n % 2 == 1 && i < 3 && lcg_range(rng, 0, 1) == 0) begin
      fc_sched[x] = -1;  // a crossing with no strobe at all: the run goes on
      x++;
      gaps++;
    end
  end
  fc_sched[x] = -1;  // the shifted sender sends no phase-0 strobe after the fourth either
  relock_allowed = 1;
  run_to(first_x, p);
  from_cycle = cycle;
  relock_follow(what, codes[lcg_range(rng, 0, 3)], from_cycle);
  x--;  // the fourth strobe's crossing
  if (relock_last_xing != x + (p + 2) / 10 || relock_last_phase != (p + 2) % 10)
    fail($sformatf("%s: restart on (%0d, %0d), the fourth strobe on (%0d, %0d)", what,
                   relock_last_xing, relock_last_phase, x, p));
  $display("INFO %s: four strobes from crossing %0d with %0d empty crossings, relocked", what,
           first_x, gaps);
  run_xings(lcg_range(rng, 2, 10));
  relock_regs(what, n, offphase_before);
endtask

task automatic test_relock_offphase();
  /*verilator no_inline_task*/
  int p;
  relock_count = RELOCK_SHIFTS;
  void'($value$plusargs("SHIFTS=%d", relock_count));
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;  // overloaded modules keep the packer's deficits moving
  tr_mode[NUM_MODULES-1] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
  fc_p_link_reset = 0.2;
  set_state('0, '0);
  run_xings(20);
  relock_no_trip(lcg_range(rng, 1, 9));
  for (int n = 0; n < relock_count; n++) begin
    // phases 8 and 9 (trip cycle in the next crossing) in every run, the rest drawn
    p = (n < 2) ? 8 + n : lcg_range(rng, 1, 9);
    relock_shift(n, p);
    if (n == relock_count / 2) relock_no_trip(p);
    run_xings(lcg_range(rng, 2, 20));
  end
  $display("FIGURE relock_offphase: %0d sender phase shifts, each restarted and relocked; runs of three and alternating phases without a restart; first shifted strobe to the end of the first frame compared at most %0d cycles",
           relock_count, relock_worst_cycles);
endtask

// ---------------------------------------------------------------- phase jump in 0..9
// Two copies of u_fc.u_phase or of its shadow u_fc.u_phase_due written to v in 0..9 on (u, q),
// v not the phase due, under phase_restart's traffic: a forced value (Timing, Phase restart), so
// the restart on that cycle, the relock on the next strobe and every frame from crossing 6 of the
// new lock against the model; the bound checkers pause as for a forced value.

task automatic relock_upset_once(input int n, input int u, input int q, input int v,
                                 input int jump_reg);
  /*verilator no_inline_task*/
  int codes[4] = '{int'(FC_IDLE), int'(FC_BCR), int'(FC_RESYNC), int'(FC_TEST)};
  int unsigned value;
  int trips;
  longint forced_cycle;
  string what;
  what = $sformatf("relock_upset %0d (%s on phase %0d to %0d in crossing %0d)", n,
                   pick(jump_reg == 1, "u_phase_due", "u_phase"), q, v, u);
  trips = n_relock_trips;
  phase_restart_once(n, u, q, v, lcg_range(rng, 0, 35), codes[lcg_range(rng, 0, 3)],
                     forced_cycle, jump_reg);
  if (n_relock_trips != trips) fail($sformatf("%s: the model waited for off-phase strobes", what));
  relock_first_checked = frames_checked;
  while (frames_checked == relock_first_checked) tick();
  // the first frame compared is aligned crossing 0, sent in crossing 6 of the new lock
  if (cycle - forced_cycle > relock_worst_cycles) relock_worst_cycles = cycle - forced_cycle;
  run_xings(lcg_range(rng, 2, 10));
  reg_read(REG_WDOG_LAST, value);
  if (value != WDOG_ID_PHASE) fail($sformatf("%s: WDOG_LAST %0d", what, value));
  reg_read(REG_WDOG_TRIP_CNT, value);
  if (value != n + 1) fail($sformatf("%s: WDOG_TRIP_CNT %0d after %0d jumps", what, value, n + 1));
  reg_read(REG_FC_STATUS, value);
  if (value != 1) fail($sformatf("%s: FC_STATUS %08h after the relock", what, value));
  reg_read(REG_FC_PHASE_ERR_CNT, value);
  if (value != n_fc_offphase)
    fail($sformatf("%s: FC_PHASE_ERR_CNT %0d, %0d off-phase strobes driven", what, value, n_fc_offphase));
  reg_read(REG_ERR_STATUS, value);
  if (!value[ERRS_WDOG] || !value[ERRS_VOTER])
    fail($sformatf("%s: ERR_STATUS %02h without WDOG and VOTER", what, value));
  reg_read(REG_VOTER_MISMATCH_CNT, value);  // the two copies written, one cycle
  reg_read(REG_ERR_CODE, value);
endtask

task automatic test_relock_upset();
  /*verilator no_inline_task*/
  int q;
  int v;
  int jump_reg;
  int n_due;
  relock_count = RELOCK_UPSETS;
  void'($value$plusargs("UPSETS=%d", relock_count));
  void'($value$plusargs("UPSET_PHASE=%d", upset_phase));
  void'($value$plusargs("UPSET_VALUE=%d", upset_value));
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;  // overloaded modules keep the packer's deficits moving
  tr_mode[NUM_MODULES-1] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
  fc_p_link_reset = 0.2;
  set_state('0, '0);
  run_xings(20);
  n_due = 0;
  for (int n = 0; n < relock_count; n++) begin
    // jump 0 shown on phase 0, the rest drawn; value from the other nine; u_phase and
    // u_phase_due in turn
    q = (n == 0) ? 0 : (n + lcg_range(rng, 0, 9)) % 10;
    v = (q + lcg_range(rng, 1, 9)) % 10;
    jump_reg = n % 2;
    if (upset_phase >= 0 && upset_phase <= 9) q = upset_phase;  // the draws stay
    if (upset_value >= 0 && upset_value <= 15 && upset_value != q) v = upset_value;
    if (v == q) v = (q + 1) % 10;
    n_due += jump_reg;
    relock_upset_once(n, xing + lcg_range(rng, 5, 40), q, v, jump_reg);
    run_xings(lcg_range(rng, 2, 20));
  end
  $display("FIGURE relock_upset: %0d two-copy phase jumps inside 0..9 (%0d into u_phase_due, the first shown on phase 0), each a restart on its cycle; jump to the end of the first frame compared at most %0d cycles",
           relock_count, n_due, relock_worst_cycles);
endtask

// ---------------------------------------------------------------- jumps inside cut work
// Design review, case R1: a jump inside a check pass's rows, a COPY's row writes, RETURN's
// zeroing rows and a module clear's rows, forward past the rows due or backward, into u_phase or
// u_phase_due, then the work redone after the relock (Timing, Phase restart, cut work): the
// commit ends COMMITTED with the bank equal to the staging image (or, for a check with a wrong
// STAGE_CRC, LOADING with CHECK_CRC and the bank kept), staging zero after RETURN, every word
// of a cleared bank zero, CLEAR_DONE only after the rows redone in crossing 0.
task automatic test_relock_jump();
  /*verilator no_inline_task*/
  int kinds[4] = '{CUT_CHECKING, CUT_COPY, CUT_RETURN, CUT_CLEAR_ROWS};
  int n;
  int m;
  cut_jump = 1;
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
    foreach (kinds[i]) begin
      m = lcg_range(rng, 0, NUM_MODULES - 1);
      if (kinds[i] == CUT_CLEAR_ROWS) cut_clear(n, kinds[i], m);
      else cut_commit(n, kinds[i], m);
      n++;
      run_xings(lcg_range(rng, 2, 12));
    end
  end
  $display("FIGURE relock_jump: %0d phase jumps inside the work (check pass, COPY, RETURN's zeroing, module clear rows), %0d forward, %0d into u_phase_due; the work redone after each relock as the cut-work table gives, every frame and register read against the model",
           n, cut_jumps_forward, cut_jumps_due);
endtask

// ---------------------------------------------------------------- noise strobes
// Design review, cases R3 and R4. A sender that strobes only for commands (a BCR once an orbit,
// a few others) and noise strobes with codes outside the table: in step with the crossing on one
// phase, 4, 9 and 40 in a row, on phase 0 too: no restart, frames and FC_PHASE_ERR_CNT,
// FC_CODE_ERR_CNT against the model and the strobes driven. Then the sender moves: strobes with
// codes of the table on another phase, noise strobes between them (one in three crossings up to
// every crossing): the restart on the second cycle after the fourth of the table, the relock on
// the sender's next strobe.

localparam int NOISE_ORBIT = 24;  // ORBIT_LEN: a BCR every 24 crossings
localparam int NOISE_MOVES = 4;

// The command-only sender from crossing first to last: a BCR on each orbit boundary and, in a
// drawn few crossings, another command; no strobe otherwise.
function automatic void noise_sender(input int first, input int last);
  int others[3] = '{int'(FC_IDLE), int'(FC_RESYNC), int'(FC_TEST)};
  for (int x = first; x <= last; x++) begin
    if ((x - orb_b0) % NOISE_ORBIT == 0) fc_sched[x] = FC_BCR;
    else if (lcg_range(rng, 0, 9) == 0) fc_sched[x] = others[lcg_range(rng, 0, 2)];
    else fc_sched[x] = -1;
  end
endfunction

// Noise on phase p in crossings first .. first + len - 1 (phase 0: noise codes of the crossing's
// own strobe, none where the sender sends a command).
function automatic void noise_run(input int first, input int len, input int p);
  for (int x = first; x < first + len; x++) begin
    if (p != 0) fc_noise_sched[x] = p;
    else if (fc_sched.exists(x) && fc_sched[x] < 0) fc_sched[x] = noise_code();
  end
endfunction

task automatic noise_counters(input string what);
  /*verilator no_inline_task*/
  int unsigned v;
  reg_read(REG_FC_PHASE_ERR_CNT, v);
  if (v != n_fc_offphase)
    fail($sformatf("%s: FC_PHASE_ERR_CNT %0d, %0d off-phase strobes driven", what, v, n_fc_offphase));
  reg_read(REG_FC_CODE_ERR_CNT, v);
  if (v != n_fc_invalid)
    fail($sformatf("%s: FC_CODE_ERR_CNT %0d, %0d noise codes on phase 0", what, v, n_fc_invalid));
  reg_read(REG_FC_STATUS, v);
  if (v != 1) fail($sformatf("%s: FC_STATUS %08h", what, v));
endtask

// Locked block, noise in step with the crossing: no restart (the bench fails the test on any the
// model gives, and WDOG_TRIP_CNT must not move).
task automatic noise_locked();
  /*verilator no_inline_task*/
  int lens[4] = '{4, 9, 40, 4};
  int unsigned trips;
  int unsigned v;
  int p;
  int x;
  reg_read(REG_WDOG_TRIP_CNT, trips);
  foreach (lens[i]) begin
    relock_quiet_bus();
    x = xing + 2;
    p = (i == 3) ? 0 : lcg_range(rng, 1, 9);
    noise_sender(x, x + lens[i] + 2);
    noise_run(x, lens[i], p);
    run_to(x + lens[i] + 3, 0);
    noise_counters($sformatf("relock_noise: %0d noise strobes on phase %0d", lens[i], p));
    $display("INFO relock_noise: %0d noise strobes in a row on phase %0d, command-only sender: no restart",
             lens[i], p);
  end
  // noise on a drawn phase in every crossing and a second one on another phase in one of three
  relock_quiet_bus();
  x = xing + 2;
  p = lcg_range(rng, 1, 9);
  noise_sender(x, x + 30);
  noise_run(x, 30, p);
  for (int k = x; k < x + 30; k += 3) begin
    fc_off_sched[k] = 1 + (p + lcg_range(rng, 0, 7)) % 9;  // another phase
    fc_off_code[k]  = noise_code();
  end
  run_to(x + 31, 0);
  noise_counters("relock_noise: two noise phases");
  reg_read(REG_WDOG_TRIP_CNT, v);
  if (v != trips) fail($sformatf("relock_noise: WDOG_TRIP_CNT %0d after noise, was %0d", v, trips));
endtask

// Move n: the sender strobes on phase p with codes of the table, in every crossing or (odd n)
// with gap crossings; noise on other phases (and on p in the gaps) in one crossing of every
// `every`; the restart on the second cycle after the fourth strobe, relock by the next strobe.
task automatic noise_move(input int n, input int p, input int every);
  /*verilator no_inline_task*/
  int x;
  int first_x;
  int noise_p;
  int n_noise;
  string what;
  what = $sformatf("relock_noise move %0d (phase %0d, noise every %0d crossings)", n, p, every);
  relock_quiet_bus();
  x = xing + 2;
  first_x = x;
  n_noise = 0;
  for (int i = 0; i < 4; i++) begin
    fc_sched[x] = -1;
    offphase_at(x, p);
    x++;
    if (n % 2 == 1 && i < 3) begin
      repeat (lcg_range(rng, 1, 2)) begin
        fc_sched[x] = -1;  // a crossing without the sender's strobe
        x++;
      end
    end
  end
  fc_sched[x] = -1;  // nor a phase-0 strobe after the fourth
  for (int k = first_x; k < x - 1; k++) begin  // crossings before the fourth's
    if ((k - first_x) % every != 0) continue;
    if (fc_off_sched.exists(k)) begin
      noise_p = (lcg_range(rng, 0, 3) == 0) ? 0 : 1 + (p + lcg_range(rng, 0, 7)) % 9;
      if (noise_p == 0) fc_sched[k] = noise_code();
      else fc_noise_sched[k] = noise_p;
    end else begin
      fc_noise_sched[k] = lcg_range(rng, 1, 9);  // on p too
    end
    n_noise++;
  end
  relock_allowed = 1;
  run_to(first_x, p);
  relock_follow(what, table_code(), cycle);
  x--;  // the fourth strobe's crossing
  if (relock_last_xing != x + (p + 2) / 10 || relock_last_phase != (p + 2) % 10)
    fail($sformatf("%s: restart on (%0d, %0d), the fourth strobe of the table on (%0d, %0d)", what,
                   relock_last_xing, relock_last_phase, x, p));
  $display("INFO %s: four strobes of the table from crossing %0d, %0d noise strobes between, relocked",
           what, first_x, n_noise);
  run_xings(lcg_range(rng, 2, 10));
  noise_counters(what);
endtask

task automatic test_relock_noise();
  /*verilator no_inline_task*/
  int every[NOISE_MOVES] = '{3, 2, 1, 1};
  int unsigned v;
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  set_fc_rates(1.0, 0.0, 0.0, 0.0);  // no strobe unless planned
  set_state('0, '0);
  orbit_setup(NOISE_ORBIT);
  run_xings(4);
  noise_locked();
  for (int n = 0; n < NOISE_MOVES; n++) begin
    noise_move(n, lcg_range(rng, 1, 9), every[n]);
    orb_b0 = 0;  // the sender's BCRs on the new count's boundaries
    noise_sender(xing + 2, xing + 30);
    noise_run(xing + 2, 20, lcg_range(rng, 1, 9));  // noise after the relock: no restart
    run_xings(32);
    noise_counters($sformatf("relock_noise after move %0d", n));
  end
  reg_read(REG_WDOG_TRIP_CNT, v);
  if (v != NOISE_MOVES) fail($sformatf("relock_noise: WDOG_TRIP_CNT %0d, %0d moves", v, NOISE_MOVES));
  $display("FIGURE relock_noise: noise strobes in step on one phase 4, 9 and 40 in a row (and on phase 0) and on two phases: no restart; %0d sender moves with noise every 3, 2, 1 crossings: each restarted on the fourth strobe of the table and relocked; FC_PHASE_ERR_CNT %0d, FC_CODE_ERR_CNT %0d as driven",
           NOISE_MOVES, n_fc_offphase, n_fc_invalid);
endtask

// ---------------------------------------------------------------- noise on the run's own phase
// Fast commands: noise neither counts in a run nor ends one, on the run's phase too. The sender
// moves to phase p; after its strobe `after` (1..3) a noise strobe on p itself, in a crossing
// without the sender's strobe: the restart on the second cycle after the fourth strobe of the
// table, not after the noise, and the relock on the sender's next strobe.
localparam int NOISE_RUN_MOVES = 6;

task automatic noise_in_run(input int n, input int p, input int after);
  /*verilator no_inline_task*/
  int x;
  int first_x;
  string what;
  what = $sformatf("relock_noise_p %0d (phase %0d, noise after strobe %0d)", n, p, after);
  relock_quiet_bus();
  x = xing + 2;
  first_x = x;
  for (int i = 0; i < 4; i++) begin
    fc_sched[x] = -1;
    offphase_at(x, p);
    x++;
    if (i + 1 == after) begin
      fc_sched[x] = -1;  // no strobe of the sender in the noise's crossing
      fc_noise_sched[x] = p;
      x++;
    end
  end
  fc_sched[x] = -1;  // nor a phase-0 strobe after the fourth
  relock_allowed = 1;
  run_to(first_x, p);
  relock_follow(what, table_code(), cycle);
  x--;  // the fourth strobe's crossing
  if (relock_last_xing != x + (p + 2) / 10 || relock_last_phase != (p + 2) % 10)
    fail($sformatf("%s: restart on (%0d, %0d), the fourth strobe of the table on (%0d, %0d)", what,
                   relock_last_xing, relock_last_phase, x, p));
  $display("INFO %s: restarted after the fourth strobe of the table, relocked", what);
  run_xings(lcg_range(rng, 2, 10));
  noise_counters(what);
endtask

task automatic test_relock_noise_p();
  /*verilator no_inline_task*/
  int unsigned v;
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);  // a strobe every crossing unless planned
  set_state('0, '0);
  run_xings(8);
  for (int n = 0; n < NOISE_RUN_MOVES; n++) begin
    // phases 8 and 9 (trip cycle in the next crossing) in every run, the rest drawn
    noise_in_run(n, (n < 2) ? 8 + n : lcg_range(rng, 1, 9), 3 - n % 3);
    run_xings(lcg_range(rng, 2, 8));
  end
  reg_read(REG_WDOG_TRIP_CNT, v);
  if (v != NOISE_RUN_MOVES)
    fail($sformatf("relock_noise_p: WDOG_TRIP_CNT %0d, %0d moves", v, NOISE_RUN_MOVES));
  $display("FIGURE relock_noise_p: %0d sender moves with a noise strobe on the run's own phase after its strobe 3, 2 or 1: each restarted on the fourth strobe of the table and relocked",
           NOISE_RUN_MOVES);
endtask

// ---------------------------------------------------------------- noise while unlocked
// Phase-jump review, case J1: only a strobe with a code of the table locks. Three noise strobes
// on the first unlocked cycles after reset (run_relock_test) and after each restart (four jumps,
// two sender shifts), then the lock by the strobe of the table: every frame from crossing 6 of
// each lock against the model, the registers as in relock_upset and relock_offphase.
task automatic test_relock_unlocked();
  /*verilator no_inline_task*/
  int q;
  int v;
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  tr_mode[NUM_MODULES-1] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
  fc_p_link_reset = 0.2;
  set_state('0, '0);
  run_xings(20);
  relock_noise_strobes = 3;
  for (int n = 0; n < 4; n++) begin
    q = lcg_range(rng, 0, 9);
    v = (q + lcg_range(rng, 1, 9)) % 10;
    relock_upset_once(n, xing + lcg_range(rng, 5, 40), q, v, n % 2);
    run_xings(lcg_range(rng, 2, 20));
  end
  for (int n = 4; n < 6; n++) begin
    relock_shift(n, lcg_range(rng, 1, 9));
    run_xings(lcg_range(rng, 2, 20));
  end
  $display("FIGURE relock_unlocked: 3 noise strobes before the first lock and before each of 6 relocks (4 jumps, 2 sender shifts): each lock on the strobe of the table, every frame from crossing 6 against the model");
endtask

task automatic run_relock_test(input string name);
  /*verilator no_inline_task*/
  if (name == "relock_unlocked") fc_unlocked_noise = 3;  // on the first cycles after reset
  start(CTX_POSITIVE, 2, FC_IDLE);
  if (name == "relock_upset") test_relock_upset();
  else if (name == "relock_unlocked") test_relock_unlocked();
  else if (name == "relock_jump") test_relock_jump();
  else if (name == "relock_noise") test_relock_noise();
  else if (name == "relock_noise_p") test_relock_noise_p();
  else test_relock_offphase();
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
