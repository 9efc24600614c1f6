// Phase restart (Timing, Phase restart): two copies of the phase counter forced outside 0..9
// under traffic, relock by the next strobe; outputs as the specification gives them until the
// bound, every frame against the model from crossing 6 of the new lock. No reset in between.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int PHASE_OPEN_CYCLES = 4;  // lane_data_o open on the forced cycle and the 3 after
localparam int PHASE_RESTARTS = 6;
localparam int WDOG_ID_PHASE = 4;
localparam int RESTART_IN_COMMIT = 2;  // restart number forced while a commit is ARMED
localparam int RESTART_IN_CLEAR = 4;  // restart number forced in a staging clear's row crossing

int phase_restarts = PHASE_RESTARTS;  // +RESTARTS=n
int phase_forced_on = -1;  // +RESTART_PHASE=p: every restart forced on phase p, else drawn

// Forced value on the cycle just driven: two copies written between the edges, so the voted
// phase shows it until the next edge (Test access, phase restart).
function automatic void phase_force(input int value);
  dut.u_fc.u_phase.copy_q[0] <= PHASE_BITS'(value);
  dut.u_fc.u_phase.copy_q[1] <= PHASE_BITS'(value);
endfunction

// The bench's crossing-indexed plans belong to the old count.
function automatic void phase_drop_plans();
  fc_sched.delete();
  fc_off_sched.delete();
  fc_off_cur = -1;
  fc_class_at.delete();
  impulse_at.delete();
  bc_seen.delete();
  write_commit_xing.delete();
  next_write_xing = 0;
  for (int m = 0; m < NUM_MODULES; m++) lat_pending[m].delete();
endfunction

// One restart: forced value v on (k, p), unlocked for a few cycles, relock with code.
task automatic phase_restart_once(input int n, input int k, input int p, input int v,
                                  input int gap, input int code, output longint forced_cycle);
  /*verilator no_inline_task*/
  // reads compared and no backdoor state due: the model's crossing count restarts at the force
  while (!bus_free() || reg_q.size() != 0 || sched_quar.size() != 0 || read_cmp_q.size() != 0)
    tick();
  run_to(k, p);
  out_open = PHASE_OPEN_CYCLES;  // from the monitor call of (k, p) on
  tick();  // (k, p) driven
  phase_force(v);
  trl_model_phase_restart(k, p);
  forced_cycle = cycle - 1;
  locked = 0;  // unlocked from the next cycle: inputs ignored, outputs 0 after the open cycles
  phase_unlocked = 1;
  phase_drop_plans();
  repeat (gap) tick();
  lock(code);
  phase_unlocked = 0;
  $display("INFO phase_restart %0d: phase forced to %0d on (%0d, %0d), relocked %0d cycles later with code %02h",
           n, v, k, p, gap + 1, code);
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
    // the commit kept: SWAP at step 0 of the new lock (BC(0) = 0), then to IDLE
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

task automatic run_phase_restart();
  /*verilator no_inline_task*/
  start(CTX_POSITIVE, 2, FC_IDLE);
  test_phase_restart();
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
