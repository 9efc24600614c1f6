// Coverage-closure tests from the specification: the training watchdog (Watchdogs, id 3), reached
// by forcing the training counter (Test access, watchdog forcing), against the model.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int SPEC_WDOG_TRAINING = 3;  // Watchdogs table
localparam int SPEC_ERR_WATCHDOG = 'h20;  // Refusals table
localparam int SPEC_WDOG_LAST_ADDR = 'h02D4;  // ERR_CODE address of a watchdog trip
localparam int TRAIN_FORCE_LEFT = 255;  // crossings left, far beyond the window

// Training counter forced on the cycle just driven (two copies; the voter keeps the value).
function automatic void train_force_left(input int left);
  dut_write(DW_TRAIN_LEFT, 0, 0, 0, 0, 0, left);
endfunction

// LINK_RESET with the reset TRAIN_LEN (16); in the middle of its window the counter is forced to
// 255 crossings left, and the model told (trl_model_train_force). The watchdog allows TRAIN_LEN + 1
// crossings of training, then training is off: frames k .. k + 16 train (Watchdogs, id 3), every
// frame against the model. WDOG_LAST, WDOG_TRIP_CNT, ERR_CODE, ERR_STATUS (WDOG, and VOTER for the
// two forced copies), VOTER_MISMATCH_CNT and TRAIN_DROP_CNT against the model and the
// specification.
task automatic test_train_wdog();
  /*verilator no_inline_task*/
  int train_len;
  int k;
  int seen;
  int unsigned v;
  train_len = TRAIN_LEN_RESET;  // reset value of TRAIN_LEN (Registers)
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  set_state('0, '0);
  run_xings(10);
  k = xing + 3;
  fc_sched[k] = FC_LINK_RESET;
  seen = n_train_seen;
  run_to(k + train_len / 2, 3);
  tick();
  train_force_left(TRAIN_FORCE_LEFT);
  trl_model_train_force(k + train_len / 2, 3, TRAIN_FORCE_LEFT);
  $display("INFO train_wdog: LINK_RESET on %0d, TRAIN_LEN %0d, training counter forced to %0d on (%0d, 3)",
           k, train_len, TRAIN_FORCE_LEFT, k + train_len / 2);
  run_xings(train_len + int'(LATENCY_XINGS) + 8);
  seen = n_train_seen - seen;
  $display("FIGURE train_wdog: %0d training frames from aligned %0d (TRAIN_LEN + 1 = %0d), every frame against the model",
           seen, k, train_len + 1);
  if (seen != train_len + 1) fail($sformatf("train_wdog: %0d training frames, TRAIN_LEN + 1", seen));
  reg_read(REG_WDOG_LAST, v, 0);
  if (v != SPEC_WDOG_TRAINING) fail($sformatf("train_wdog: WDOG_LAST %0d, the training watchdog is 3", v));
  reg_read(REG_WDOG_TRIP_CNT, v, 0);
  if (v != 1) fail($sformatf("train_wdog: WDOG_TRIP_CNT %0d after one trip", v));
  reg_read(REG_ERR_CODE, v, 0);
  if (v != {16'(SPEC_WDOG_LAST_ADDR), 8'h00, 8'(SPEC_ERR_WATCHDOG)})
    fail($sformatf("train_wdog: ERR_CODE %08h, expected WATCHDOG at 02D4", v));
  // two copies forced against the third: one voter mismatch cycle (Registers, Test access)
  reg_read(REG_ERR_STATUS, v, 0);
  if (!v[ERRS_WDOG] || !v[ERRS_VOTER]) fail($sformatf("train_wdog: ERR_STATUS %02h without WDOG and VOTER", v));
  reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
  if (v != 1) fail($sformatf("train_wdog: VOTER_MISMATCH_CNT %0d after two forced copies", v));
  reg_read(REG_TRAIN_DROP_CNT, v, 0);
  if (v != train_len + 1) fail($sformatf("train_wdog: TRAIN_DROP_CNT %0d, TRAIN_LEN + 1", v));
  run_xings(20);
endtask

task automatic run_train_wdog();
  /*verilator no_inline_task*/
  start(CTX_POSITIVE, 2, FC_IDLE);
  test_train_wdog();
  finish_test();
endtask

function automatic bit closure_b_test_known(input string name);
  return name == "train_wdog";
endfunction
/* verilator lint_on WIDTHEXPAND */
