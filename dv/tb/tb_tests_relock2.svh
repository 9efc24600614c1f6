// Second round of the phase rule (Phase-jump review J1, J4, J5, J7): lock only on a code of the
// table with noise on sender phase 5, an ARMED commit across a restart, a check pass cut on its
// rows (a row-9-only failure; a staging change after the cut), the scrub while unlocked.
// Expected values from the model.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int NOISE_PHASE = 5;  // the design review's noise phase (J1)
localparam int ARMED_ORBIT = 24;  // ORBIT_LEN of relock_armed: ARMED watchdog after 40 crossings
localparam int ROW9_WORD0 = 9 * CTX_WORDS;  // must be zero (range check)
localparam int SCRUB_UNLOCKED_MIN = 4100;  // cycles without a strobe after a restart (J7: > 4,096)
localparam int SCRUB_FLIPS = 6;  // flips per unlocked span, each in its own bank and row

int relock2_jumps = 0;  // restarts that were jumps (the rest forced values 10..15)

// Codeword peek for relock_scrub: a word corrected while unlocked reads clean in the array.
int peek_bank = 0;
int peek_word = 0;
int peek_req = 0;
logic [CODEWORD_BITS-1:0] peek_cw;
for (genvar b = 0; b < NUM_BANKS; b++) begin : g_peek
  always @(peek_req) if (peek_bank == b) peek_cw = dut.u_ctx.g_bank[b].u_bank.mem_q[peek_word];
end

task automatic peek_codeword(input int b, input int w, output logic [CODEWORD_BITS-1:0] cw);
  /*verilator no_inline_task*/
  peek_bank = b;
  peek_word = w;
  peek_req++;
  tick();  // the peek block has run
  cw = peek_cw;
endtask

// Clean codeword of a data word (what a scrub write-back leaves).
function automatic logic [CODEWORD_BITS-1:0] clean_codeword(input int unsigned data);
  return {7'(trl_model_secded_check(data)), data};
endfunction

// Restart n on (k, p): a forced value 10..15, or a jump of u_phase or u_phase_due to another
// value in 0..9 (jump_reg 0, 1; -1 forced). Unlocked until the sender's phase 0 after `skip`
// silent crossings; with noise, a noise strobe on every unlocked cycle at sender phase 5. The
// relock is the sender's strobe with code. Returns right after the relocking cycle.
task automatic relock2_restart(input string what, input int k, input int p, input int jump_reg,
                               input int skip, input bit noise, input int code);
  /*verilator no_inline_task*/
  int v;
  int n_noise;
  relock_quiet_bus();
  run_to(k, p);
  out_open = PHASE_OPEN_CYCLES;
  tick();  // (k, p) driven
  if (jump_reg < 0) begin
    v = 10 + lcg_range(rng, 0, 5);
    phase_force(v);
    trl_model_phase_restart(k, p);
  end else begin
    v = (p + lcg_range(rng, 1, 9)) % 10;
    phase_jump(jump_reg, v, lcg_range(rng, 0, 2));
    trl_model_phase_upset(k, p, v);
    relock2_jumps++;
  end
  locked = 0;
  phase_unlocked = 1;
  phase_drop_plans();
  n_noise = 0;
  for (int o = 1; o <= 9 - p + 10 * skip; o++) begin
    if (noise && (p + o) % 10 == NOISE_PHASE) begin
      fc_unlocked_noise = 1;  // driven on this cycle, ignored while unlocked
      n_noise++;
    end
    tick();
  end
  lock(code);
  phase_unlocked = 0;
  $display("INFO %s: %s %0d on (%0d, %0d), %0d silent crossings, %0d noise strobes unlocked, relocked with %02h",
           what, pick(jump_reg < 0, "u_phase forced", pick(jump_reg == 1, "u_phase_due jump",
           "u_phase jump")), v, k, p, skip, n_noise, code);
endtask

// Noise strobes on phase 5 of crossings first .. last (the sender's strobes stay on phase 0).
function automatic void noise_on_phase5(input int first, input int last);
  for (int x = first; x <= last; x++) fc_noise_sched[x] = NOISE_PHASE;
endfunction

// ---------------------------------------------------------------- J1: lock on noise
// Noise on sender phase 5 before the first lock and in every crossing after it; restarts (forced
// values and jumps of either register) on phases other than 5, the sender silent for 0..2
// crossings after some of them: the block locks only on the sender's strobe, so every frame from
// crossing 6 of each lock follows the model, and the counters count only the noise while locked.
task automatic relock2_counters(input string what, input int trips);
  /*verilator no_inline_task*/
  int unsigned v;
  // no noise in the crossings of the reads: counters are read at crossing resolution
  for (int x = xing + 1; x <= xing + 6; x++) fc_noise_sched.delete(x);
  run_to(xing + 2, 0);
  reg_read(REG_WDOG_TRIP_CNT, v);
  if (v != trips) fail($sformatf("%s: WDOG_TRIP_CNT %0d, %0d restarts", what, v, trips));
  reg_read(REG_FC_STATUS, v);
  if (v != 1) fail($sformatf("%s: FC_STATUS %08h", what, v));
  reg_read(REG_FC_PHASE_ERR_CNT, v);
  if (v != n_fc_offphase)
    fail($sformatf("%s: FC_PHASE_ERR_CNT %0d, %0d off-phase strobes driven while locked", what, v,
                   n_fc_offphase));
  reg_read(REG_FC_CODE_ERR_CNT, v);
  if (v != n_fc_invalid)
    fail($sformatf("%s: FC_CODE_ERR_CNT %0d, %0d noise codes on phase 0 while locked", what, v,
                   n_fc_invalid));
  noise_on_phase5(xing + 1, xing + 400);
endtask

task automatic test_relock_lock();
  /*verilator no_inline_task*/
  int phases[6] = '{0, 3, 4, 7, 9, 1};
  int p;
  int skip;
  int first_checked;
  string what;
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);  // a strobe every crossing
  bring_up();
  load_contexts(CTX_POSITIVE, 2);
  // before the first lock: noise at sender phase 5 of three crossings, the lock 5 cycles after
  // the last
  for (int i = 0; i < 3; i++) begin
    fc_unlocked_noise = 1;
    tick();
    repeat ((i == 2) ? 4 : 9) tick();
  end
  lock(FC_IDLE);
  set_state('0, '0);
  noise_on_phase5(1, 400);
  run_xings(12);
  relock2_counters("relock_lock after the first lock", 0);
  foreach (phases[n]) begin
    p = phases[n];
    skip = (n % 3 == 2) ? lcg_range(rng, 1, 2) : 0;
    what = $sformatf("relock_lock %0d", n);
    relock2_restart(what, xing + lcg_range(rng, 3, 10), p, (n % 3 == 0) ? -1 : n % 2, skip, 1,
                    table_code());
    noise_on_phase5(1, 400);
    first_checked = frames_checked;
    run_xings(LATENCY_XINGS + 2);
    if (frames_checked == first_checked)
      fail($sformatf("%s: no frame compared by crossing %0d of the new lock", what, xing));
    run_xings(lcg_range(rng, 2, 8));
    relock2_counters(what, n + 1);
  end
  $display("FIGURE relock_lock: noise on sender phase 5 before the first lock and in every crossing; %0d restarts (%0d jumps) on phases 0, 3, 4, 7, 9, 1, each relocked on the sender's strobe; FC_PHASE_ERR_CNT %0d, FC_CODE_ERR_CNT %0d as driven",
           $size(phases), relock2_jumps, n_fc_offphase, n_fc_invalid);
endtask

// ---------------------------------------------------------------- J5: ARMED across a restart
// ORBIT_LEN 24, the sender's BCR once per orbit (BCR_VALUE 0) and IDLE strobes otherwise. A
// commit ARMED and cut by a restart swaps only at the sender's next BCR after the relock, not at
// BC(0) = 0 or BC = 0 of the new count; with the BCRs stopped its watchdog returns it to LOADING
// (RESULT WATCHDOG), the bank kept.

// The sender's BCRs on its boundaries from crossing first to last (the present count).
function automatic void armed_sender_bcrs(input int first, input int last);
  for (int x = first; x <= last; x++) if ((x - orb_b0) % ARMED_ORBIT == 0) fc_sched[x] = FC_BCR;
endfunction

task automatic armed_case(input int n, input bit late);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned old_img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int k;
  int j;
  int c;
  int next_bcr;
  int relock_code;
  string what;
  what = $sformatf("relock_armed %0d", n);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) old_img[w] = bank_img[m][w];
  make_image(32'h3C00 + n, -1, img);
  stage_open(m);
  stage_fill(img, 0);
  commit_at(m, commit_xing_for(8), k, j);  // ARMED at step k + 2, sender boundary j
  // the restart between ARMED and the boundary, at least 2 crossings before it
  c = lcg_range(rng, 10 * (k + 3) + 1, 10 * (j - 2) + 9);
  // the sender's next BCR in its own time: crossing j, the relock at crossing c / 10 + 1
  next_bcr = j - (c / CYCLES_PER_XING + 1);
  relock_code = (n == 2) ? int'(FC_BCR) : int'(FC_IDLE);  // n 2: the relocking strobe is a BCR
  if (relock_code == FC_BCR) next_bcr = 0;
  $display("INFO %s: COMMIT %0d at step %0d, ARMED at %0d, sender boundary %0d, restart on (%0d, %0d), sender's BCR in crossing %0d of the new lock%s",
           what, m, k, k + 2, j, c / CYCLES_PER_XING, c % CYCLES_PER_XING, next_bcr,
           pick(late, " withheld", ""));
  relock2_restart(what, c / CYCLES_PER_XING, c % CYCLES_PER_XING, (n % 3 == 1) ? -1 : n % 2, 0, 0,
                  relock_code);
  orb_b0 = next_bcr;
  orb_len = ARMED_ORBIT;
  if (!late) begin
    armed_sender_bcrs(1, 200);
    if (next_bcr > 0) begin
      run_to(next_bcr, 3);
      ctx_status(v);  // not yet swapped: BC = 0 of the new count was no boundary
      if (st_of(v) != CS_ARMED)
        fail($sformatf("%s: CTX_STATUS %08h before the sender's BCR, expected ARMED", what, v));
    end
    commit_finish(m, k, next_bcr, CTX_RESULT_COMMITTED, what);
    for (int w = 0; w < CTX_IMAGE_WORDS; w++) bank_img[m][w] = img[w];
    check_bank_reads(m, img, $sformatf("%s bank", what));
  end else begin
    // the sender sends IDLE only for ORBIT_LEN + 16 crossings and more: the watchdog
    run_to(ARMED_ORBIT + 16, 2);
    poll_state(CS_LOADING, 6, v);
    if (result_of(v) != ERR_WATCHDOG)
      fail($sformatf("%s: RESULT %02h, expected WATCHDOG", what, result_of(v)));
    reg_read(REG_WDOG_LAST, v);
    if (v != WDOG_COMMIT) fail($sformatf("%s: WDOG_LAST %0d", what, v));
    ctx_cmd(CTX_OP_ABORT, 0, 0);
    poll_state(CS_IDLE, 4, v);
    check_bank_reads(m, old_img, $sformatf("%s bank kept", what));
    orb_b0 = xing + 2;  // the sender's BCRs again
    armed_sender_bcrs(xing + 2, xing + 200);
  end
  reg_read(REG_WDOG_TRIP_CNT, v);
  reg_read(REG_ERR_CODE, v);
endtask

task automatic test_relock_armed();
  /*verilator no_inline_task*/
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  set_fc_rates(0.0, 0.0, 0.0, 0.0);  // IDLE every crossing, BCRs as planned
  set_state('0, '0);
  orbit_setup(ARMED_ORBIT);
  armed_sender_bcrs(xing + 1, xing + 200);
  run_xings(4);
  for (int n = 0; n < 4; n++) begin
    armed_case(n, n == 3);
    run_xings(lcg_range(rng, 2, 6));
  end
  $display("FIGURE relock_armed: 4 commits ARMED across a restart (forced value and jumps; one relocked by a BCR): 3 swapped at the sender's first BCR after the relock, 1 without BCRs returned to LOADING by the ARMED watchdog; frames and CTX_STATUS against the model");
endtask

// ---------------------------------------------------------------- J4: check pass cut on a row
// A check pass cut on its last row (k+2, 1) and on earlier rows, by forced values and jumps: cut
// on its last row the pass is complete, cut earlier it runs again in crossing 0; either way its
// result at step 1. The images fail only on row 9: word 0 of row 9
// not zero (CHECK_RANGE, the CRC right) or an uncorrectable word in row 9 (CHECK_UNCORR), so a
// result taken before row 9 would pass or give CHECK_CRC. CTX_STATUS on (1, 4) still CHECKING.
task automatic check_case(input int n, input int cut_row, input bit uncorr);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned old_img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int k;
  int j;
  int c;
  int want;
  reg_op r;
  string what;
  what = $sformatf("relock_check %0d (row %0d, %s)", n, cut_row, pick(uncorr, "ECC", "range"));
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) old_img[w] = bank_img[m][w];
  make_image(32'h3E00 + n, -1, img);
  if (!uncorr) img[ROW9_WORD0] = 1 + lcg_range(rng, 0, 254);
  stage_open(m);
  stage_fill(img, 0);
  if (uncorr) begin
    bank_flip(STAGING_BANK, ROW9_WORD0 + lcg_range(rng, 0, CTX_WORDS - 1),
              CODEWORD_BITS'(3) << lcg_range(rng, 0, CODEWORD_BITS - 2));
  end
  commit_at(m, xing + 2, k, j);
  // row r presented on (k + 1, r + 2): rows 0..7 in crossing k + 1, rows 8, 9 in k + 2
  c = 10 * (k + 1) + cut_row + 2;
  relock2_restart(what, c / CYCLES_PER_XING, c % CYCLES_PER_XING, (n % 3 == 0) ? -1 : n % 2, 0, 0,
                  FC_IDLE);
  r = reg_at(1, 4, 0, REG_CTX_STATUS, 0, 0);
  reg_wait_done(r);
  if (r.req_xing == 1 && st_of(r.rsp_rdata) != CS_CHECKING)
    fail($sformatf("%s: CTX_STATUS %08h on (1, 4), the result before step 1", what, r.rsp_rdata));
  poll_state(CS_LOADING, 4, v);
  want = uncorr ? int'(ERR_CHECK_UNCORR) : int'(ERR_CHECK_RANGE);
  if (result_of(v) != want)
    fail($sformatf("%s: RESULT %02h, expected %02h", what, result_of(v), want));
  ctx_cmd(CTX_OP_ABORT, 0, 0);
  poll_state(CS_IDLE, 4, v);
  check_bank_reads(m, old_img, $sformatf("%s bank kept", what));
  reg_read(REG_WDOG_TRIP_CNT, v);
  reg_read(REG_ERR_CODE, v);
endtask

// A pass of a good image cut on cut_row, a staging word of row 5 changed on (0, 0) of the new lock
// (read again at the end of (0, 5)): a complete pass does not see it (ARMED at step 1), a redone
// one does (CHECK_CRC at step 1).
task automatic check_held_case(input int n, input int cut_row);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned changed[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int k;
  int j;
  int c;
  string what;
  what = $sformatf("relock_redo %0d (row %0d, staging changed in crossing 0)", n, cut_row);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  make_image(32'h3E80 + n, -1, img);
  stage_open(m);
  stage_fill(img, 0);
  commit_at(m, xing + 2, k, j);
  c = 10 * (k + 1) + cut_row + 2;
  relock2_restart(what, c / CYCLES_PER_XING, c % CYCLES_PER_XING, (n % 2 == 0) ? -1 : 1, 0, 0,
                  FC_IDLE);
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) changed[w] = img[w];
  changed[5 * CTX_WORDS + CTX_WORDS - 1] ^= 32'h1;  // bias of latent 6: in range, CRC differs
  bank_load(STAGING_BANK, changed);  // lands in (0, 0)
  run_to(3, 2);
  ctx_status(v);
  if (cut_row == 9 && st_of(v) != CS_ARMED)
    fail($sformatf("%s: CTX_STATUS %08h in crossing 3, the complete pass gives ARMED", what, v));
  if (cut_row != 9 && (st_of(v) != CS_LOADING || result_of(v) != ERR_CHECK_CRC))
    fail($sformatf("%s: CTX_STATUS %08h in crossing 3, the redone pass gives CHECK_CRC", what, v));
  if (st_of(v) == CS_ARMED) begin
    ctx_cmd(CTX_OP_ABORT, 0, 0);
    poll_state(CS_LOADING, 4, v);
  end
  ctx_cmd(CTX_OP_ABORT, 0, 0);
  poll_state(CS_IDLE, 4, v);
endtask

task automatic test_relock_check();
  /*verilator no_inline_task*/
  int rows[4] = '{9, 8, 5, 0};
  int n;
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
  fc_no_bcr = 1;
  set_state('0, '0);
  run_xings(4);
  n = 0;
  for (int kind = 0; kind < 2; kind++) begin
    foreach (rows[i]) begin
      check_case(n, rows[i], kind == 1);
      n++;
      run_xings(lcg_range(rng, 2, 6));
    end
  end
  $display("FIGURE relock_check: %0d check passes cut on rows 9, 8, 5 and 0 (%0d by jumps), images failing on row 9 only (range, then ECC): each result at step 1 (the row-9 cut complete, the others redone in crossing 0) as the model gives",
           n, relock2_jumps);
endtask

// Cut-work table: a pass cut on its last row is complete, one cut before it runs again in
// crossing 0. Good images, passes cut on rows 9, 8, 6, 3 and 0, a row-5 staging word changed on
// (0, 0) of the new lock: ARMED for the row-9 cut, CHECK_CRC for the others.
task automatic test_relock_redo();
  /*verilator no_inline_task*/
  int rows[5] = '{9, 8, 6, 3, 0};
  int only_row = -1;  // +REDO_ROW=r: every pass cut on row r (the draws stay)
  void'($value$plusargs("REDO_ROW=%d", only_row));
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
  fc_no_bcr = 1;
  set_state('0, '0);
  run_xings(4);
  foreach (rows[i]) begin
    check_held_case(i, (only_row >= 0 && only_row <= 9) ? only_row : rows[i]);
    run_xings(lcg_range(rng, 2, 6));
  end
  $display("FIGURE relock_redo: %0d check passes of good images cut on rows 9, 8, 6, 3 and 0 (%0d by jumps), a row-5 staging word changed on (0, 0) of the new lock: the row-9 pass complete (ARMED), the others redone in crossing 0 (CHECK_CRC) as the model gives",
           $size(rows), relock2_jumps);
endtask

// ---------------------------------------------------------------- J7: scrub while unlocked
// After a restart the sender is silent for more than 4,096 cycles; single-bit flips land in
// drawn banks and rows while unlocked (one per bank and row), and on the last span a two-bit flip
// in staging. Before the relock every single-bit flip reads clean in the array (the scrub visits
// every row while unlocked) and the two-bit one is left; after it CORR_CNT, UNCORR_CNT,
// ERR_STATUS and every frame from crossing 6 against the model.
task automatic scrub_span(input int n, input bit with_uncorr);
  /*verilator no_inline_task*/
  int banks[SCRUB_FLIPS];
  int words[SCRUB_FLIPS];
  logic [CODEWORD_BITS-1:0] masks[SCRUB_FLIPS];
  bit used[NUM_BANKS][CTX_ROWS];
  logic [CODEWORD_BITS-1:0] cw;
  int span;
  int k;
  int p;
  int b;
  int row;
  int u_word;
  int jump_value;
  int unsigned v;
  string what;
  what = $sformatf("relock_scrub %0d", n);
  foreach (used[i, r]) used[i][r] = 0;
  for (int i = 0; i < SCRUB_FLIPS; i++) begin
    do begin
      b = lcg_range(rng, 0, NUM_BANKS - 1);
      row = lcg_range(rng, 0, CTX_ROWS - 1);
    end while (used[b][row] || (with_uncorr && b == STAGING_BANK && row == 4));
    used[b][row] = 1;
    banks[i] = b;
    words[i] = CTX_WORDS * row + lcg_range(rng, 0, CTX_WORDS - 1);
    masks[i] = CODEWORD_BITS'(1) << lcg_range(rng, 0, CODEWORD_BITS - 1);
  end
  u_word = CTX_WORDS * 4 + lcg_range(rng, 0, CTX_WORDS - 1);  // staging row 4
  span = SCRUB_UNLOCKED_MIN + lcg_range(rng, 0, 900);
  relock_quiet_bus();
  k = xing + lcg_range(rng, 3, 10);
  p = lcg_range(rng, 0, 9);
  run_to(k, p);
  out_open = PHASE_OPEN_CYCLES;
  tick();
  if (n % 2 == 0) begin
    phase_force(10 + lcg_range(rng, 0, 5));
    trl_model_phase_restart(k, p);
  end else begin
    jump_value = (p + lcg_range(rng, 1, 9)) % 10;
    phase_jump(n % 4 == 1, jump_value, lcg_range(rng, 0, 2));
    trl_model_phase_upset(k, p, jump_value);
    relock2_jumps++;
  end
  locked = 0;
  phase_unlocked = 1;
  phase_drop_plans();
  // flips spread over the span, the first on the second unlocked cycle, the last 600 cycles
  // before the relock (the scrub's ten-cycle round many times over)
  for (int i = 0; i < SCRUB_FLIPS; i++) begin
    repeat ((i == 0) ? 1 : (span - 602) / (SCRUB_FLIPS - 1)) tick();
    bd_bank = banks[i];
    bd_word = 8'(words[i]);
    bd_mask = masks[i];
    bd_flip = 1;
    bd_req_id++;
    trl_model_bank_flip_unlocked(banks[i], words[i], 64'(masks[i]));
    tick();
  end
  if (with_uncorr) begin
    bd_bank = STAGING_BANK;
    bd_word = 8'(u_word);
    bd_mask = CODEWORD_BITS'(3) << lcg_range(rng, 0, CODEWORD_BITS - 2);
    bd_flip = 1;
    bd_req_id++;
    trl_model_bank_flip_unlocked(STAGING_BANK, u_word, 64'(bd_mask));
    tick();
  end
  repeat (600) tick();
  for (int i = 0; i < SCRUB_FLIPS; i++) begin
    peek_codeword(banks[i], words[i], cw);
    if (cw != clean_codeword(bank_img[banks[i]][words[i]]))
      fail($sformatf("%s: bank %0d word %0d holds %010h before the relock, the scrub leaves %010h",
                     what, banks[i], words[i], cw, clean_codeword(bank_img[banks[i]][words[i]])));
  end
  if (with_uncorr) begin
    peek_codeword(STAGING_BANK, u_word, cw);
    if (cw == clean_codeword(bank_img[STAGING_BANK][u_word]))
      fail($sformatf("%s: the uncorrectable staging word %0d was rewritten", what, u_word));
  end
  lock(table_code());
  phase_unlocked = 0;
  $display("INFO %s: restart on (%0d, %0d), %0d cycles unlocked, %0d single-bit flips%s, relocked",
           what, k, p, span, SCRUB_FLIPS, pick(with_uncorr, " and a two-bit flip in staging", ""));
  run_xings(LATENCY_XINGS + 4);
  for (int i = 0; i < NUM_BANKS; i++) reg_read(REG_CORR_CNT + 4 * i, v);
  reg_read(REG_UNCORR_CNT + 4 * STAGING_BANK, v);
  reg_read(REG_ERR_STATUS, v);
  if (with_uncorr && !v[ERRS_UNCORR])
    fail($sformatf("%s: ERR_STATUS %02h without UNCORR after a two-bit staging flip", what, v));
  reg_read(REG_MOD_STATE, v);
  reg_read(REG_WDOG_TRIP_CNT, v);
  for (int i = 0; i < SCRUB_FLIPS; i++) read_window(banks[i], words[i], v);
endtask

task automatic test_relock_scrub();
  /*verilator no_inline_task*/
  int unsigned v;
  int unsigned total;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
  fc_no_bcr = 1;
  set_state('0, '0);
  run_xings(4);
  for (int n = 0; n < 3; n++) begin
    scrub_span(n, n == 2);
    run_xings(lcg_range(rng, 2, 6));
  end
  total = 0;
  for (int i = 0; i < NUM_BANKS; i++) begin
    reg_read(REG_CORR_CNT + 4 * i, v);
    total += v;
  end
  if (total != 3 * SCRUB_FLIPS)
    fail($sformatf("relock_scrub: CORR_CNT sums to %0d after %0d single-bit flips", total,
                   3 * SCRUB_FLIPS));
  $display("FIGURE relock_scrub: 3 spans unlocked over %0d cycles each (%0d by jumps), %0d single-bit flips corrected while unlocked (CORR_CNT sum %0d), one two-bit staging flip counted in UNCORR_CNT; frames and counters against the model",
           SCRUB_UNLOCKED_MIN, relock2_jumps, 3 * SCRUB_FLIPS, total);
endtask

function automatic bit relock2_test_known(input string name);
  return name == "relock_lock" || name == "relock_armed" || name == "relock_check" ||
         name == "relock_scrub" || name == "relock_redo";
endfunction

task automatic run_relock2_test(input string name);
  /*verilator no_inline_task*/
  if (name == "relock_lock") begin
    test_relock_lock();  // its own bring-up: noise before the first lock
  end else begin
    start(CTX_POSITIVE, 2, FC_IDLE);
    if (name == "relock_armed") test_relock_armed();
    else if (name == "relock_check") test_relock_check();
    else if (name == "relock_redo") test_relock_redo();
    else test_relock_scrub();
  end
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
