// Upsets of trl_ctx's decode register during a commit, and flips into cut work while unlocked
// after a phase restart (Context store operations; Timing, Phase restart). Expected values from
// the model and the specification.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int UC_COPY_CYCLES = 10;  // COPY presents staging rows (j+4, 1)..(j+5, 0)
localparam int UC_ORBIT = 24;
localparam int UC_UNLOCKED_BEFORE = 22;  // a cut pass left running would end within these
localparam int UC_UNLOCKED_AFTER = 30;  // the scrub reads every row three times while unlocked

int uc_case = -1;  // +CASE=n: run case n only

// Test access names no point in the decode register (data and uncorrectable flag of the word of
// each bank presented this cycle); these are trl_ctx's own names for it, next to the bank arrays
// of Test access: the data (one copy) and the triplicated flags (u_dec_uncorr, bit 18 b + w).
function automatic void flip_dec_data(input int b, input int w, input int bit_idx);
  dut.u_ctx.dec_data_q[b][w][bit_idx] <= ~dut.u_ctx.dec_data_q[b][w][bit_idx];
endfunction

// One bit of one copy: a cycle of voter mismatch, as the model is told.
function automatic void flip_dec_uncorr(input int b, input int w, input int copy);
  `TB_FLIP(dut.u_ctx.u_dec_uncorr, copy, b * CTX_WORDS + w);
  trl_model_voter_mismatch((phase == 0) ? xing - 1 : xing,
                           (phase == 0) ? CYCLES_PER_XING - 1 : phase - 1);
endfunction

// Cycle of COPY step c (0..9): staging row (p - 2) mod 10 presented on (j+4, c+1), (j+5, 0).
function automatic int copy_cycle(input int j, input int c);
  return 10 * (j + 4) + c + 1;
endfunction

// Bits no frame uses (Context bank and image): [31:30] of words 0..16, and in word 16 slots 2..4
// too (lanes 77..79, no MAC). A flip there leaves the frames in flight as the model gives them.
function automatic void unused_bit(output int w, output int bit_idx);
  w = lcg_range(rng, 0, 16);
  bit_idx = (w == 16) ? lcg_range(rng, 12, 31) : lcg_range(rng, 30, 31);
endfunction

function automatic bit uc_run_case(input int n);
  return uc_case < 0 || uc_case == n;
endfunction

// Every codeword of bank b by backdoor against the image's clean codewords (the model's encoder).
task automatic peek_bank_image(input int b, input int unsigned img[CTX_IMAGE_WORDS], input string what,
                         output int bad);
  /*verilator no_inline_task*/
  logic [CODEWORD_BITS-1:0] cw;
  bad = 0;
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) begin
    peek_codeword(b, w, cw);
    if (cw != clean_codeword(img[w])) begin
      bad++;
      if (bad <= 3)
        fail($sformatf("%s: bank %0d word %0d holds %010h, the image's codeword %010h", what, b, w,
                       cw, clean_codeword(img[w])));
    end
  end
endtask

// A register read requested on (x, p): its value against the model on the given bits, whatever
// the read's crossing-resolution window leaves open.
task automatic read_vs_model(input int x, input int p, input int addr, input int unsigned bits,
                             input string what, output int unsigned v, output int unsigned model_v);
  /*verilator no_inline_task*/
  reg_op r;
  r = reg_at(x, p, 0, addr, 0, 0);
  reg_wait_done(r);
  v = r.rsp_rdata;
  model_v = r.model_rdata;
  if (((v ^ model_v) & bits) != 0)
    fail($sformatf("%s: register %04h read on (%0d, %0d) %08h, the model %08h (bits %08h)", what,
                   addr, r.req_xing, r.req_phase, v, model_v, bits));
endtask

// Phase restart on (k, p): a forced value 10..15 (jump_reg -1) or a jump of u_phase (0) or
// u_phase_due (1). Unlocked for wait_before cycles, then a flip of mask into bank b word w while
// unlocked (none for b < 0), wait_after more unlocked cycles, relock with IDLE.
task automatic uc_restart(input string what, input int k, input int p, input int jump_reg,
                          input int wait_before, input int b, input int w,
                          input logic [CODEWORD_BITS-1:0] mask, input int wait_after);
  /*verilator no_inline_task*/
  int v;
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
  end
  locked = 0;
  phase_unlocked = 1;
  phase_drop_plans();
  repeat (wait_before) tick();
  if (b >= 0) begin
    bd_bank = b;
    bd_word = 8'(w);
    bd_mask = mask;
    bd_flip = 1;
    bd_req_id++;
    trl_model_bank_flip_unlocked(b, w, 64'(mask));
    tick();
  end
  repeat (wait_after) tick();
  lock(FC_IDLE);
  phase_unlocked = 0;
  $display("INFO %s: %s %0d on (%0d, %0d); flip of bank %0d word %0d mask %010h after %0d unlocked cycles, relock %0d cycles later",
           what, pick(jump_reg < 0, "u_phase forced", pick(jump_reg == 1, "u_phase_due jump",
           "u_phase jump")), v, k, p, b, w, mask, wait_before, wait_after + 1);
endtask

// ---------------------------------------------------------------- upset_copy
// One commit per COPY cycle; on that cycle one bit of staging's decode register (the word of the
// row presented, a bit no frame uses) flips for one cycle. The target's bank afterwards holds the
// image's codewords, RESULT COMMITTED, frames as the model gives them. A copy that writes the
// stored codeword leaves a single-bit error for the scrub: CORR_CNT one above the model's at most.
task automatic test_upset_copy();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int unsigned model_v;
  int m;
  int k;
  int j;
  int c;
  int w;
  int bit_idx;
  int row;
  int bad;
  int n_bad_banks;
  int n_corr;
  string what;
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  set_state('0, '0);
  orbit_setup(UC_ORBIT);
  run_xings(2);
  n_bad_banks = 0;
  n_corr = 0;
  for (int n = 0; n < UC_COPY_CYCLES; n++) begin
    if (!uc_run_case(n)) continue;
    m = n % NUM_MODULES;
    what = $sformatf("upset_copy %0d", n);
    make_image(32'h6400 + n, -1, img);
    stage_open(m);
    stage_fill(img, 0);
    commit_at(m, commit_xing_for(4), k, j);
    c = copy_cycle(j, n);
    run_to(c / CYCLES_PER_XING, c % CYCLES_PER_XING);
    tick();  // the presentation cycle driven: the flip holds until its closing edge
    row = (c % CYCLES_PER_XING + CTX_ROWS - 2) % CTX_ROWS;
    unused_bit(w, bit_idx);
    $assertoff;  // bound checkers hold the stream and the copy to the bank arrays: not upset-aware
    flip_dec_data(STAGING_BANK, w, bit_idx);
    $display("INFO %s: COMMIT %0d at step %0d, SWAP at %0d; staging decode register row %0d word %0d bit %0d flipped on (%0d, %0d), COPY cycle %0d",
             what, m, k, j, row, w, bit_idx, c / CYCLES_PER_XING, c % CYCLES_PER_XING, n);
    run_to(j + 5, 3);  // the last row written
    $asserton;
    commit_finish(m, k, j, CTX_RESULT_COMMITTED, what);
    for (int i = 0; i < CTX_IMAGE_WORDS; i++) bank_img[m][i] = img[i];
    peek_bank_image(m, img, what, bad);
    if (bad != 0) n_bad_banks++;
    read_window(m, CTX_WORDS * row + w, v);  // compared with the model's image
    reg_read_unchecked(REG_CORR_CNT + 4 * m, v, model_v);
    if (v != model_v && v != model_v + 1)
      fail($sformatf("%s: CORR_CNT[%0d] %0d, the model %0d (at most one write-back above it)",
                     what, m, v, model_v));
    n_corr += int'(v - model_v);
    reg_write(REG_CORR_CNT + 4 * m, 0, 0);  // the count the model cannot know
    run_xings(lcg_range(rng, 1, 4));
  end
  $display("FIGURE upset_copy: %0d commits, one decode-register upset each on COPY cycles 0..9; banks holding a word off the image %0d, write-backs above the model %0d",
           (uc_case < 0) ? UC_COPY_CYCLES : 1, n_bad_banks, n_corr);
endtask

// ---------------------------------------------------------------- upset_uncorr_flag
// One uncorrectable flag of the decode register set for one cycle, the banks clean: case 0 a
// staging flag on a cycle of the check pass, 1 in ARMED, 2 on a COPY cycle, 3 a live module's own
// flag in ARMED. No quarantine and no abort: RESULT COMMITTED, MOD_STATE as the model's (no
// module quarantined). A failing case leaves the DUT's commit off the model's: the rest are
// skipped (+CASE=n runs one).
task automatic test_upset_uncorr_flag();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int unsigned model_v;
  int errors_before;
  int m;
  int b;
  int k;
  int j;
  int c;
  int w;
  int n_run;
  string what;
  string where[4] = '{"staging flag, check pass", "staging flag, ARMED",
                      "staging flag, COPY", "own-bank flag of a live module, ARMED"};
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  set_state('0, '0);
  orbit_setup(UC_ORBIT);
  run_xings(2);
  n_run = 0;
  for (int n = 0; n < 4; n++) begin
    if (!uc_run_case(n)) continue;
    what = $sformatf("upset_uncorr_flag %0d (%s)", n, where[n]);
    errors_before = errors;
    m = lcg_range(rng, 0, NUM_MODULES - 1);
    make_image(32'h6500 + n, -1, img);
    stage_open(m);
    stage_fill(img, 0);
    commit_at(m, commit_xing_for(4), k, j);
    b = STAGING_BANK;
    case (n)
      0: c = 10 * (k + 1) + 2 + lcg_range(rng, 0, 9);  // rows presented (k+1, 2)..(k+2, 1)
      1, 3: c = 10 * lcg_range(rng, k + 3, j - 1) + lcg_range(rng, 1, 9);
      default: c = copy_cycle(j, lcg_range(rng, 0, UC_COPY_CYCLES - 1));
    endcase
    if (n == 3) b = (m + 1 + lcg_range(rng, 0, NUM_MODULES - 2)) % NUM_MODULES;
    w = lcg_range(rng, 0, CTX_WORDS - 1);
    run_to(c / CYCLES_PER_XING, c % CYCLES_PER_XING);
    tick();
    $assertoff;  // the stream's flags against the bank arrays, on the upset cycle
    flip_dec_uncorr(b, w, lcg_range(rng, 0, 2));
    repeat (2) tick();
    $asserton;
    $display("INFO %s: COMMIT %0d at step %0d, SWAP at %0d; flag of bank %0d word %0d of row %0d set on (%0d, %0d)",
             what, m, k, j, b, w, (c % CYCLES_PER_XING + CTX_ROWS - 2) % CTX_ROWS,
             c / CYCLES_PER_XING, c % CYCLES_PER_XING);
    commit_finish(m, k, j, CTX_RESULT_COMMITTED, what);
    for (int i = 0; i < CTX_IMAGE_WORDS; i++) bank_img[m][i] = img[i];
    run_to(xing + 1, 4);
    read_vs_model(xing, 4, REG_MOD_STATE, '1, what, v, model_v);
    if (NUM_MODULES'(v) != '0)
      fail($sformatf("%s: MOD_STATE %08h, no module quarantined by an upset", what, v));
    n_run++;
    if (errors != errors_before) begin
      $display("INFO upset_uncorr_flag: case %0d failed, later cases skipped", n);
      break;
    end
    run_xings(lcg_range(rng, 1, 4));
  end
  $display("FIGURE upset_uncorr_flag: %0d one-cycle flag upsets (check pass, ARMED, COPY, live own bank) run, each commit to COMMITTED with no module quarantined",
           n_run);
endtask

// ---------------------------------------------------------------- relock_check_flip
// A check pass cut before its last row (rows 8, 5, 3, 1); while unlocked a two-bit flip into a
// staging row the pass read before the cut. The pass again in crossing 0 reads it: CHECKING on
// (1, 4), LOADING with CHECK_UNCORR from step 1 (read in crossing 3 against the model and the
// table), the bank kept.
task automatic test_relock_check_flip();
  /*verilator no_inline_task*/
  int rows[4] = '{8, 5, 3, 1};
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int unsigned model_v;
  int m;
  int k;
  int j;
  int c;
  int r;
  int w;
  int bad;
  logic [CODEWORD_BITS-1:0] mask;
  string what;
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  fc_no_bcr = 1;
  set_state('0, '0);
  run_xings(4);
  foreach (rows[n]) begin
    if (!uc_run_case(n)) continue;
    what = $sformatf("relock_check_flip %0d (cut on row %0d)", n, rows[n]);
    m = lcg_range(rng, 0, NUM_MODULES - 1);
    make_image(32'h6600 + n, -1, img);
    stage_open(m);
    stage_fill(img, 0);
    commit_at(m, xing + 2, k, j);
    c = 10 * (k + 1) + rows[n] + 2;  // row r presented on (k+1, r+2), row 8 on (k+2, 0)
    r = lcg_range(rng, 0, rows[n] - 1);
    w = CTX_WORDS * r + lcg_range(rng, 0, CTX_WORDS - 1);
    mask = CODEWORD_BITS'(3) << lcg_range(rng, 0, CODEWORD_BITS - 2);
    uc_restart(what, c / CYCLES_PER_XING, c % CYCLES_PER_XING, (n % 3 == 0) ? -1 : n % 2,
               UC_UNLOCKED_BEFORE, STAGING_BANK, w, mask, UC_UNLOCKED_AFTER);
    read_vs_model(1, 4, REG_CTX_STATUS, 32'h7, what, v, model_v);  // RESULT: the last case's
    if (st_of(v) != CS_CHECKING)
      fail($sformatf("%s: CTX_STATUS %08h on (1, 4), CHECKING until step 1", what, v));
    read_vs_model(3, 4, REG_CTX_STATUS, 32'h00FF_0007, what, v, model_v);
    if (st_of(v) != CS_LOADING || result_of(v) != ERR_CHECK_UNCORR)
      fail($sformatf("%s: CTX_STATUS %08h on (3, 4), expected LOADING with CHECK_UNCORR from step 1 (model %08h)",
                     what, v, model_v));
    ctx_cmd(CTX_OP_ABORT, 0, 0);
    poll_state(CS_IDLE, 4, v);
    peek_bank_image(m, bank_img[m], $sformatf("%s, bank kept", what), bad);
    reg_read(REG_UNCORR_CNT + 4 * STAGING_BANK, v);
    run_xings(lcg_range(rng, 2, 5));
  end
  $display("FIGURE relock_check_flip: check passes cut on rows 8, 5, 3, 1 by forced values and jumps, a two-bit staging flip while unlocked into a row read before the cut; CTX_STATUS on (1, 4) and (3, 4) against the model");
endtask

// ---------------------------------------------------------------- relock_copy_flip
// A COPY cut on one of its cycles (j+4, 1)..(j+5, 1), then a single-bit flip into the target's
// own bank while unlocked: the scrub writes it back (CORR_CNT one up, as the model counts), and
// after the COPY done again from crossing 0 the bank holds the image staged.
task automatic test_relock_copy_flip();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int unsigned model_v;
  int unsigned corr_before;
  int m;
  int k;
  int j;
  int c;
  int w;
  int bad;
  int n_cases;
  logic [CODEWORD_BITS-1:0] mask;
  string what;
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  fc_no_bcr = 1;
  set_state('0, '0);
  n_cases = 4;
  for (int n = 0; n < n_cases; n++) begin
    orbit_setup(UC_ORBIT);  // a BCR after each relock: no orbit boundary until one
    run_xings(2);
    if (!uc_run_case(n)) continue;
    what = $sformatf("relock_copy_flip %0d", n);
    m = lcg_range(rng, 0, NUM_MODULES - 1);
    make_image(32'h6700 + n, -1, img);
    stage_open(m);
    stage_fill(img, 0);
    commit_at(m, commit_xing_for(4), k, j);
    reg_read(REG_CORR_CNT + 4 * m, corr_before);
    // the first, the last presentation and the last row's write, then one drawn
    case (n)
      0: c = copy_cycle(j, 0);
      1: c = copy_cycle(j, UC_COPY_CYCLES - 1);
      2: c = copy_cycle(j, UC_COPY_CYCLES);
      default: c = copy_cycle(j, lcg_range(rng, 1, 3));
    endcase
    // the model's unlocked span is the rest of the forced crossing: a row read after the cut's
    // phase and written back by phase 9 (read at the end of phase r, written back at r + 3)
    w = CTX_WORDS * lcg_range(rng, c % CYCLES_PER_XING + 2, 6) + lcg_range(rng, 0, CTX_WORDS - 1);
    mask = CODEWORD_BITS'(1) << lcg_range(rng, 0, CODEWORD_BITS - 1);
    uc_restart(what, c / CYCLES_PER_XING, c % CYCLES_PER_XING, (n % 3 == 0) ? -1 : n % 2,
               lcg_range(rng, 3, 10), m, w, mask, UC_UNLOCKED_AFTER);
    run_to(3, 4);
    read_vs_model(3, 4, REG_CORR_CNT + 4 * m, '1, what, v, model_v);
    if (v != model_v || v != corr_before + 1)
      fail($sformatf("%s: CORR_CNT[%0d] %0d after a single-bit flip into bank %0d while unlocked, expected %0d (the scrub's write-back; model %0d)",
                     what, m, v, m, corr_before + 1, model_v));
    reg_write(REG_CORR_CNT + 4 * m, 0, 0);  // each case from zero
    poll_state(CS_IDLE, 20, v);
    if (result_of(v) != CTX_RESULT_COMMITTED)
      fail($sformatf("%s: RESULT %02h, expected COMMITTED", what, result_of(v)));
    for (int i = 0; i < CTX_IMAGE_WORDS; i++) bank_img[m][i] = img[i];
    peek_bank_image(m, img, $sformatf("%s, bank after the COPY", what), bad);
    read_window(m, w, v);
    run_xings(lcg_range(rng, 1, 4));
  end
  $display("FIGURE relock_copy_flip: %0d COPYs cut (first and last presentation, last row's write, one drawn), a single-bit flip into the target's bank while unlocked each; CORR_CNT and the bank after the COPY checked",
           n_cases);
endtask

function automatic bit upset_cut_test_known(input string name);
  return name == "upset_copy" || name == "upset_uncorr_flag" || name == "relock_check_flip" ||
         name == "relock_copy_flip";
endfunction

task automatic run_upset_cut_test(input string name);
  /*verilator no_inline_task*/
  void'($value$plusargs("CASE=%d", uc_case));
  start(CTX_POSITIVE, 2, FC_IDLE);
  if (name == "upset_copy") test_upset_copy();
  else if (name == "upset_uncorr_flag") test_upset_uncorr_flag();
  else if (name == "relock_check_flip") test_relock_check_flip();
  else test_relock_copy_flip();
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
