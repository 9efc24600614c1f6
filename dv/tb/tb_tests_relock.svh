// Restart by four off-phase strobes on one phase (Fast commands; Timing, Phase restart): the
// sender's phase shifted for four strobes, and a two-copy upset of the phase counter to another
// value in 0..9; relock on the next strobe, every frame from crossing 6 of the new lock.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int RELOCK_SHIFTS = 6;  // sender phase shifts per relock_offphase run
localparam int RELOCK_UPSETS = 6;  // phase upsets per relock_upset run
localparam int RELOCK_GAP = 7;  // cycles after the trip cycle before the sender's next strobe
localparam int RELOCK_QUIET = 9;  // zero arrivals from crossing u - 9: frames in flight at u, and 3 more
localparam int PHASE_SHOWN_TRIP = 15;  // the counter on the trip cycle (Fast commands)
localparam int RELOCK_WAIT_CYCLES = 200;  // bound on the wait for the model's restart

int relock_count = -1;  // +SHIFTS=n, +UPSETS=n
int upset_phase = -1;  // +UPSET_PHASE=q (1..9), else drawn
int upset_value = -1;  // +UPSET_VALUE=v (0..9, not q), else drawn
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
  repeat (RELOCK_GAP) tick();
  lock(code);
  $asserton;  // off from a phase upset to here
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

// ---------------------------------------------------------------- phase upset in 0..9
// Two copies of u_fc.u_phase written to v on (u, q), q 1..9, with a strobe every crossing:
// every strobe is off phase to the block, the fourth (crossing u + 4) restarts it, the sender's
// next strobe (u + 5) relocks it with RESYNC (the start s after frames the model cannot know).
// Arrivals zero and commands IDLE from u - 9, phases 8, 9 valid zero (CTX_POSITIVE: zero input
// gives no latent, so no module is overloaded and the deficits D hold through the window the
// specification leaves open). Outputs open and the bound checkers off from the upset to the
// relock; frames from crossing 6 of the new lock (u + 11) against the model; FRAME_ERR_CNT and
// TRAIN_DROP_CNT read unchecked and cleared, the rest against the model and the specification.

// Two of the three copies written, copy kept as it is.
function automatic void phase_upset_write(input int value, input int kept);
  for (int i = 0; i < 3; i++)
    if (i != kept) dut.u_fc.u_phase.copy_q[i] <= PHASE_BITS'(value);
endfunction

task automatic relock_upset_once(input int n, input int u, input int q, input int v);
  /*verilator no_inline_task*/
  int unsigned cnt;
  int unsigned model_cnt;
  int offphase_before;
  longint from_cycle;
  string what;
  what = $sformatf("relock_upset %0d (phase %0d to %0d in crossing %0d)", n, q, v, u);
  run_to(u - RELOCK_QUIET, 0);
  set_traffic(TR_ZERO, 0.0, 0.0);
  in_idle_zero = 1;
  set_fc_rates(0.0, 0.0, 0.0, 0.0);  // IDLE only: no training frame counted near the clear below
  relock_quiet_bus();
  if (xing >= u) fail($sformatf("%s: the bus was busy up to crossing %0d", what, xing));
  offphase_before = n_fc_offphase;
  run_to(u, q);
  tick();  // (u, q) driven
  phase_upset_write(v, lcg_range(rng, 0, 2));
  trl_model_phase_upset(u, q, v);
  from_cycle = cycle - 1;
  $assertoff;  // hand-overs and phase steps break until the restart: the window left open
  out_open_to_lock = 1;
  relock_allowed = 1;
  relock_follow(what, FC_RESYNC, from_cycle);
  if (relock_last_xing != u + 4 || relock_last_phase != 2)
    fail($sformatf("%s: restart on (%0d, %0d), the specification's relock in crossing %0d needs (%0d, 2)",
                   what, relock_last_xing, relock_last_phase, u + 5, u + 4));
  n_fc_offphase = offphase_before + 4;  // the four strobes the block saw off phase
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  tr_mode[NUM_MODULES-1] = TR_SAT;
  in_idle_zero = 0;
  run_xings(lcg_range(rng, 2, 10));
  relock_regs(what, n, offphase_before);
  for (int m = 0; m < NUM_MODULES; m++) begin
    reg_read_unchecked(REG_FRAME_ERR_CNT + 4 * m, cnt, model_cnt);
    reg_write(REG_FRAME_ERR_CNT + 4 * m, 0, 0);
  end
  reg_read_unchecked(REG_TRAIN_DROP_CNT, cnt, model_cnt);
  reg_write(REG_TRAIN_DROP_CNT, 0, 0);
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
endtask

task automatic test_relock_upset();
  /*verilator no_inline_task*/
  int q;
  int v;
  relock_count = RELOCK_UPSETS;
  void'($value$plusargs("UPSETS=%d", relock_count));
  void'($value$plusargs("UPSET_PHASE=%d", upset_phase));
  void'($value$plusargs("UPSET_VALUE=%d", upset_value));
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  tr_mode[NUM_MODULES-1] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
  fc_p_link_reset = 0.2;
  set_state('0, '0);
  run_xings(20);
  for (int n = 0; n < relock_count; n++) begin
    // phase drawn from 1..9, value from the other nine
    q = 1 + (n + lcg_range(rng, 0, 8)) % 9;
    v = (q + lcg_range(rng, 1, 9)) % 10;
    if (upset_phase >= 1 && upset_phase <= 9) q = upset_phase;  // the draws stay
    if (upset_value >= 0 && upset_value <= 9 && upset_value != q) v = upset_value;
    relock_upset_once(n, xing + RELOCK_QUIET + lcg_range(rng, 2, 20), q, v);
    run_xings(lcg_range(rng, 2, 20));
  end
  $display("FIGURE relock_upset: %0d two-copy phase upsets, each restarted by the fourth off-phase strobe and relocked; upset to the end of the first frame compared at most %0d cycles",
           relock_count, relock_worst_cycles);
endtask

task automatic run_relock_test(input string name);
  /*verilator no_inline_task*/
  start(CTX_POSITIVE, 2, FC_IDLE);
  if (name == "relock_upset") test_relock_upset();
  else test_relock_offphase();
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
