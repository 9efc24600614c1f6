// Directed tests of the training window's TRAIN_LEN, TRAIN_DROP_CNT at a phase restart and the
// voter mismatch count (Fast commands, LINK_RESET; Watchdogs; Timing, Phase restart; Registers).

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int TV_TRAIN_FORCE_LEFT = 255;  // crossings left, far beyond any window here
localparam int TV_RESTARTS = 10;  // one phase restart on each phase 0..9
localparam int TV_RESTART_AT = 8;  // the force lands in crossing k + 8 of a window from k
localparam int TV_PAIR_GAP_MAX = 4;  // voter pairs: second flip 0..4 cycles after the first

// Training frames seen by the scoreboard while the next window and its latency pass.
task automatic tv_count_window(input int k, input int span, output int seen);
  /*verilator no_inline_task*/
  int count_before;
  count_before = n_train_seen;
  run_to(k + span + int'(LATENCY_XINGS) + 2, 0);
  seen = n_train_seen - count_before;
endtask

// TRAIN_LEN written inside a window: the window's length and its watchdog bound are those of its
// start (LINK_RESET row, Watchdogs id 3); the next LINK_RESET takes the new value. Every frame and
// every register read against the model, the counts also against the specification.
task automatic test_train_len();
  /*verilator no_inline_task*/
  int k;
  int seen;
  int drops;
  int unsigned v;
  reg_op op;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  set_state('0, '0);
  run_xings(10);
  drops = 0;
  // TRAIN_LEN 8 lowered to 2 in force from crossing k + 2: 8 frames, no trip
  reg_write(REG_TRAIN_LEN, 8, 0);
  k = xing + 3;
  fc_sched[k] = FC_LINK_RESET;
  op = reg_at(k + 2, 3, 1, REG_TRAIN_LEN, 2, 0);
  tv_count_window(k, 8, seen);
  reg_wait_done(op);
  $display("FIGURE train_len: TRAIN_LEN 8 lowered to 2 inside the window, %0d training frames (spec 8)", seen);
  if (seen != 8) fail($sformatf("train_len: %0d training frames after lowering TRAIN_LEN, 8", seen));
  drops += 8;
  reg_read(REG_WDOG_TRIP_CNT, v, 0);
  if (v != 0) fail($sformatf("train_len: WDOG_TRIP_CNT %0d after lowering TRAIN_LEN", v));
  // the next window takes TRAIN_LEN 2
  k = xing + 3;
  fc_sched[k] = FC_LINK_RESET;
  tv_count_window(k, 2, seen);
  if (seen != 2) fail($sformatf("train_len: %0d training frames with TRAIN_LEN 2", seen));
  drops += 2;
  // TRAIN_LEN 2 raised to 10 in force from k + 1: still 2 frames
  k = xing + 3;
  fc_sched[k] = FC_LINK_RESET;
  op = reg_at(k + 1, 3, 1, REG_TRAIN_LEN, 10, 0);
  tv_count_window(k, 10, seen);
  reg_wait_done(op);
  $display("FIGURE train_len: TRAIN_LEN 2 raised to 10 inside the window, %0d training frames (spec 2)", seen);
  if (seen != 2) fail($sformatf("train_len: %0d training frames after raising TRAIN_LEN, 2", seen));
  drops += 2;
  // TRAIN_LEN 3 raised to 12 in force from k + 1, the counter forced to 255 on (k + 1, 3): the
  // bound of the start, 3 + 1 frames, then the trip
  reg_write(REG_TRAIN_LEN, 3, 0);
  k = xing + 3;
  fc_sched[k] = FC_LINK_RESET;
  op = reg_at(k + 1, 2, 1, REG_TRAIN_LEN, 12, 0);
  run_to(k + 1, 3);
  tick();
  train_force_left(TV_TRAIN_FORCE_LEFT);
  trl_model_train_force(k + 1, 3, TV_TRAIN_FORCE_LEFT);
  tv_count_window(k, 14, seen);
  reg_wait_done(op);
  $display("FIGURE train_len: TRAIN_LEN 3 raised to 12 inside a window held by the forced counter, %0d training frames (spec 4)", seen);
  if (seen != 4) fail($sformatf("train_len: %0d training frames under the forced counter, 4", seen));
  drops += 4;
  run_xings(2);
  reg_read(REG_WDOG_LAST, v, 0);
  if (v != SPEC_WDOG_TRAINING) fail($sformatf("train_len: WDOG_LAST %0d, 3", v));
  reg_read(REG_WDOG_TRIP_CNT, v, 0);
  if (v != 1) fail($sformatf("train_len: WDOG_TRIP_CNT %0d after one trip", v));
  reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
  if (v != 1) fail($sformatf("train_len: VOTER_MISMATCH_CNT %0d after one two-copy write", v));
  reg_read(REG_ERR_STATUS, v, 0);
  if (!v[ERRS_WDOG] || !v[ERRS_VOTER]) fail($sformatf("train_len: ERR_STATUS %02h", v));
  reg_read(REG_TRAIN_DROP_CNT, v, 0);
  if (v != drops) fail($sformatf("train_len: TRAIN_DROP_CNT %0d, %0d training frames", v, drops));
endtask

// A phase restart on each phase 0..9 in crossing k + 8 of a 16-crossing window from k: the
// training frame being sent (k + 2) and those before it are counted in TRAIN_DROP_CNT, not k + 3
// (allocated on (k + 8, 6)) or later; read after the bound, against the model and the
// specification, then cleared.
task automatic test_train_restart();
  /*verilator no_inline_task*/
  int k;
  int p;
  int expected;
  int n_ok;
  longint forced_cycle;
  int unsigned v;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  set_state('0, '0);
  run_xings(20);
  n_ok = 0;
  for (int n = 0; n < TV_RESTARTS; n++) begin
    p = n;
    k = xing + 3;
    fc_sched[k] = FC_LINK_RESET;
    phase_restart_once(n, k + TV_RESTART_AT, p, 10 + n % 6, lcg_range(rng, 0, 30), FC_IDLE,
                       forced_cycle);
    run_xings(int'(LATENCY_XINGS) + 3);
    expected = TV_RESTART_AT - int'(LATENCY_XINGS) + 1;  // frames k .. k + 2
    reg_read(REG_TRAIN_DROP_CNT, v, 0);
    $display("INFO train_restart %0d: forced on phase %0d, TRAIN_DROP_CNT %0d (spec %0d)", n, p, v,
             expected);
    if (v == expected) n_ok++;
    else fail($sformatf("train_restart: phase forced on phase %0d: TRAIN_DROP_CNT %0d, %0d frames sent by then",
                        p, v, expected));
    reg_write(REG_TRAIN_DROP_CNT, 0, 0);
    run_xings(2);
  end
  $display("FIGURE train_restart: %0d restarts inside a training window, TRAIN_DROP_CNT as the specification after %0d",
           TV_RESTARTS, n_ok);
endtask

// Flip cycle (x, p) of the cycle driven last, as ru_note_flip takes it.
function automatic void tv_tell_model_flip();
  trl_model_voter_mismatch((phase == 0) ? xing - 1 : xing,
                           (phase == 0) ? int'(CYCLES_PER_XING) - 1 : phase - 1);
endfunction

// Two single-copy flips in two units, the second d = 0..4 cycles after the first, every ordered
// pair of eight units: VOTER_MISMATCH_CNT one up for d = 0 (one cycle) and two for d > 0
// (Registers), read three crossings later against the model (told each flip) and the rule.
task automatic test_voter_cycles();
  /*verilator no_inline_task*/
  int unit_ids[$];
  int n_pairs[TV_PAIR_GAP_MAX+1];
  int n_ok[TV_PAIR_GAP_MAX+1];
  int unsigned v;
  int unsigned count_before;
  int expected;
  unit_ids = {
      ru_class_base(RU_CTRL),  // trl_i2c register file
      ru_class_base(RU_TGT_CTL),  // I2C target
      ru_class_base(RU_H_ERR_STATUS),  // trl_health
      ru_class_base(RU_X_QUARANTINE),  // trl_ctx
      ru_class_base(RU_X_FC_PHASE),  // trl_fc
      ru_class_base(RU_X_ALLOC_DEFICIT),  // trl_pack
      RU_XMETA_BASE + 1,  // trl_mac
      ru_class_base(RU_X_FMT_S1_XMETA)  // trl_fmt
  };
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  set_state(random_mask(20), '0);
  run_xings(4);
  reg_read(REG_VOTER_MISMATCH_CNT, count_before, 0);
  for (int d = 0; d <= TV_PAIR_GAP_MAX; d++) begin
    n_pairs[d] = 0;
    n_ok[d] = 0;
    foreach (unit_ids[a]) begin
      foreach (unit_ids[b]) begin
        if (a == b) continue;
        // the list's flip block takes one register a cycle
        if (d == 0 && unit_ids[a] < RU_FLIP_REGS && unit_ids[b] < RU_FLIP_REGS) continue;
        ru_bus_idle();
        ru_run_to_land(xing + 1, 1);
        ru_flip_any(unit_ids[a], a, a);
        tv_tell_model_flip();
        repeat (d) tick();
        ru_flip_any(unit_ids[b], b, b);
        tv_tell_model_flip();
        run_xings(3);  // past the crossing a count may lag into (Timing, status registers)
        reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
        expected = (d == 0) ? 1 : 2;
        n_pairs[d]++;
        if (v - count_before == expected) n_ok[d]++;
        else
          fail($sformatf("voter_cycles: %s then %s %0d cycles later (first in %0d): VOTER_MISMATCH_CNT +%0d, spec +%0d",
                         ru_name(unit_ids[a]), ru_name(unit_ids[b]), d, xing - 3, v - count_before,
                         expected));
        count_before = v;
      end
    end
  end
  for (int d = 0; d <= TV_PAIR_GAP_MAX; d++)
    $display("FIGURE voter_cycles: flips %0d cycles apart in two units: %0d of %0d pairs counted as the specification (+%0d)",
             d, n_ok[d], n_pairs[d], (d == 0) ? 1 : 2);
  reg_read(REG_ERR_STATUS, v, 0);
  if (!v[ERRS_VOTER]) fail($sformatf("voter_cycles: ERR_STATUS %02h without VOTER", v));
endtask

function automatic bit train_voter_test_known(input string name);
  return name == "train_len" || name == "train_restart" || name == "voter_cycles";
endfunction

task automatic run_train_voter_test(input string name);
  /*verilator no_inline_task*/
  if (name == "voter_cycles") start(-1, 3, FC_BCR);
  else start(CTX_POSITIVE, 2, FC_IDLE);
  case (name)
    "train_len": test_train_len();
    "train_restart": test_train_restart();
    default: test_voter_cycles();
  endcase
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
