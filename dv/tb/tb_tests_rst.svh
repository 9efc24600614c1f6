// Reset-tree upset test: one synchronizer flop, or one per-copy reset voter output, low for one
// cycle under traffic. Reaches trl_top.g_rst[k].u_sync.sync_q and trl_top.g_rst[k].u_vote.rst_no
// by backdoor (hierarchical names, as the other upset tests do); the model is not told.

// Register addresses (16 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int RST_SYNC_STAGES = 2;  // flops per trl_rst_sync
localparam int RST_CFG_CAL_READS = 4;  // CAL cells read back per module

int rst_cfg_addr[$];  // configuration registers compared before and after the upsets

// Synchronizer k, flop stage: written low on the cycle being driven; the next edge reloads it,
// so the voters see it low for one cycle, as after an upset. Generate indices must be constant.
task automatic rst_sync_upset(input int k, input int stage);
  /*verilator no_inline_task*/
  dut_write(DW_RST_SYNC, k * RST_SYNC_STAGES + stage);
endtask

// Reset voter of copy k forced low from this falling edge to the next: copy k of every
// triplicated register sees one reset edge.
task automatic rst_vote_upset(input int k);
  /*verilator no_inline_task*/
  dut_write(DW_RST_VOTE_FORCE, k);
  tick();
  dut_write(DW_RST_VOTE_RELEASE, k);
endtask

// Configuration registers read back in one list (every one also checked against the model).
task automatic rst_cfg_read(output int unsigned vals[$]);
  /*verilator no_inline_task*/
  int unsigned v;
  vals.delete();
  foreach (rst_cfg_addr[i]) begin
    reg_read(rst_cfg_addr[i], v, 0);
    vals.push_back(v);
  end
endtask

task automatic test_reset_upset();
  /*verilator no_inline_task*/
  int unsigned cfg_before[$];
  int unsigned cfg_after[$];
  int unsigned v;
  int unsigned model_v;
  int unsigned mod_state;
  int n_sync[TMR_COPIES][RST_SYNC_STAGES];
  int n_vote[TMR_COPIES];
  int n_sync_total;
  int n_vote_total;
  int n_events;
  int k;
  int stage;
  int p;
  n_events = 60;
  void'($value$plusargs("RST_UPSETS=%d", n_events));
  // configuration away from its reset values, every module live but some
  set_commit_target(lcg_range(rng, 0, NUM_MODULES - 1));
  for (int m = 0; m < NUM_MODULES; m++) set_align(m, lcg_range(rng, 1, 15));
  reg_write(REG_TRAIN_LEN, lcg_range(rng, 1, 6), 0);
  reg_write(REG_ORBIT_LEN, lcg_range(rng, 20, 3563), 0);
  reg_write(REG_BCR_VALUE, lcg_range(rng, 1, 19), 0);
  for (int i = 0; i < 12; i++) random_config_write(-1);
  while (reg_q.size() != 0 || reg_cur != null) tick();
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.02, 0.05, 0.0, 0.0);
  set_state(random_mask(20), random_mask(50) | (NUM_MODULES'(1) << commit_target));
  rst_cfg_addr.delete();
  rst_cfg_addr.push_back(REG_CTRL);
  rst_cfg_addr.push_back(REG_ORBIT_LEN);
  rst_cfg_addr.push_back(REG_BCR_VALUE);
  rst_cfg_addr.push_back(REG_TRAIN_LEN);
  for (int t = 0; t < TEST_PATTERN_REGS; t++) rst_cfg_addr.push_back(REG_TEST_PATTERN + 4 * t);
  for (int m = 0; m < NUM_MODULES; m++) begin
    rst_cfg_addr.push_back(REG_ALIGN_DELAY + 4 * m);
    rst_cfg_addr.push_back(REG_SHIFT_IN + 4 * m);
    for (int c = 0; c < RST_CFG_CAL_READS; c++)
    rst_cfg_addr.push_back(REG_CAL + 256 * m + 4 * lcg_range(rng, 0, NUM_CELLS - 1));
  end
  rst_cfg_read(cfg_before);
  reg_read(REG_MOD_STATE, mod_state, 0);

  for (int i = 0; i < TMR_COPIES; i++) begin
    n_vote[i] = 0;
    for (int s = 0; s < RST_SYNC_STAGES; s++) n_sync[i][s] = 0;
  end
  n_sync_total = 0;
  n_vote_total = 0;
  // Synchronizer upsets first: outvoted 2-of-3, so no copy of anything may reset.
  for (int i = 0; i < 2 * n_events; i++) begin
    run_xings(lcg_range(rng, 1, 12));
    p = lcg_range(rng, 0, CYCLES_PER_XING - 1);
    run_to(xing, p);
    k = lcg_range(rng, 0, TMR_COPIES - 1);
    stage = lcg_range(rng, 0, RST_SYNC_STAGES - 1);
    rst_sync_upset(k, stage);
    n_sync[k][stage]++;
    n_sync_total++;
  end
  run_xings(2);
  reg_read_unchecked(REG_VOTER_MISMATCH_CNT, v, model_v);
  $display("FIGURE reset upset: %0d synchronizer flops low one cycle, VOTER_MISMATCH_CNT %0d",
           n_sync_total, v);
  if (v != 0) fail($sformatf("VOTER_MISMATCH_CNT %0d after synchronizer upsets only", v));

  // Voter upsets: copy k of every triplicated register resets once; its neighbours outvote it.
  for (int i = 0; i < n_events; i++) begin
    run_xings(lcg_range(rng, 1, 12));
    p = lcg_range(rng, 0, CYCLES_PER_XING - 1);
    run_to(xing, p);
    k = lcg_range(rng, 0, TMR_COPIES - 1);
    rst_vote_upset(k);
    n_vote[k]++;
    n_vote_total++;
  end
  run_xings(2);
  for (int i = 0; i < TMR_COPIES; i++) begin
    $display("FIGURE reset upset copy %0d: synchronizer flops %0d, %0d; voter %0d", i,
             n_sync[i][0], n_sync[i][1], n_vote[i]);
  end
  // Each voter upset leaves copy k of every unit at its reset value for one cycle: one mismatch
  // cycle, counted once however many units it is in (Registers).
  reg_read_unchecked(REG_VOTER_MISMATCH_CNT, v, model_v);
  $display("FIGURE reset upset: %0d voter outputs low one cycle, VOTER_MISMATCH_CNT %0d",
           n_vote_total, v);
  if (v < n_vote_total)
    fail($sformatf("VOTER_MISMATCH_CNT %0d below %0d voter upsets", v, n_vote_total));
  reg_read_unchecked(REG_ERR_STATUS, v, model_v);
  if (n_vote_total > 0 && !v[ERRS_VOTER])
    fail($sformatf("ERR_STATUS %02h without VOTER after voter upsets", v));
  if ((v & ~(32'h1 << ERRS_VOTER)) != model_v)
    fail($sformatf("ERR_STATUS %02h, the model %02h besides VOTER", v, model_v));

  rst_cfg_read(cfg_after);
  foreach (cfg_before[i]) begin
    if (cfg_after[i] != cfg_before[i])
      fail($sformatf(
           "register %04h reads %08h after the upsets, %08h before",
           rst_cfg_addr[i],
           cfg_after[i],
           cfg_before[i]
           ));
  end
  reg_read(REG_MOD_STATE, v, 0);
  if (v != mod_state)
    fail($sformatf("MOD_STATE reads %08h after the upsets, %08h before", v, mod_state));
  $display("FIGURE reset upset: %0d configuration registers and MOD_STATE read back unchanged",
           cfg_before.size());
  // clear what the model does not know, so the end-of-test sweep compares the rest
  reg_write(REG_VOTER_MISMATCH_CNT, 0, 0);
  reg_write(REG_ERR_STATUS, 32'h1 << ERRS_VOTER, 0);
  run_xings(2);
  reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
  reg_read(REG_ERR_STATUS, v, 0);
endtask

// Own entry (run_test's list belongs to tb_tests.svh): set-up, test, end of test.
task automatic run_reset_upset();
  /*verilator no_inline_task*/
  start(-1, 3, FC_BCR);
  test_reset_upset();
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
