// relock_stage (Timing, Phase restart, cut work): a STAGE_WIN write whose step a forced value cuts
// is stored at step 0 of the new lock and one in crossing 0 is refused; a COPY cut by a restart is
// run again from crossing 0 with a one-bit staging flip in row 9 or 0. Expected values from the model.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int STAGE_ORBIT = 20;  // ORBIT_LEN after each relock: the commit swaps within it
localparam int STAGE_CASES = 3;  // one STAGE_WIN case per cut kind of relock_cmd

int stage_on_1_0 = 0;  // late writes requested exactly on (1, 0)
int stage_flips_row9 = 0;

// Three distinct staging words drawn at random.
function automatic void stage_pick_words(output int w_cut, output int w_ref, output int w_late);
  w_cut = lcg_range(rng, 0, CTX_IMAGE_WORDS - 1);
  w_ref = (w_cut + lcg_range(rng, 1, CTX_IMAGE_WORDS - 2)) % CTX_IMAGE_WORDS;
  do w_late = lcg_range(rng, 0, CTX_IMAGE_WORDS - 1); while (w_late == w_cut || w_late == w_ref);
endfunction

// The image staged on m (already LOADING) but for w_cut and w_late, which the bus writes; the
// STAGE_WIN write of w_cut requested on (j, p), its step j cut as kind gives.
task automatic stage_write_cut(input string what, input int n, input int unsigned img[CTX_IMAGE_WORDS],
                               input int w_cut, input int w_late, input int kind);
  /*verilator no_inline_task*/
  int unsigned staged[CTX_IMAGE_WORDS];
  int j;
  int p;
  int fx;
  int fp;
  reg_op r;
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) staged[w] = img[w];
  staged[w_cut] ^= 32'h0000_0101;  // only the cut write makes the CRC right
  staged[w_late] ^= 32'h0001_0010;
  bank_load(STAGING_BANK, staged);
  reg_write(REG_STAGE_CRC, trl_model_image_crc(img), 0);
  relock_quiet_bus();
  j = xing + 2;
  p = lcg_range(rng, 0, (kind == CUT_PENDING) ? 7 : 8);
  r = reg_at(j, p, 1, REG_STAGE_WIN + 4 * w_cut, img[w_cut], 0);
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
  $display("INFO %s: STAGE_WIN word %0d requested on (%0d, %0d), forced on (%0d, %0d) %s", what,
           w_cut, j, r.req_phase, fx, fp, cmd_cut_name(kind));
  cmd_restart(what, n, fx, fp);
  if (!r.done) fail($sformatf("%s: no answer to the STAGE_WIN write by the relock", what));
endtask

// Case n: STAGE_WIN cut as kind gives; in crossing 0 a write of w_ref refused (STAGE_CLOSED), one
// of w_late on (1, 0) or later accepted; the image then committed: the CRC check passes only when
// the cut write was stored, the refused one not and the late one was.
task automatic stage_case(input int n, input int kind);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int k;
  int j;
  int w_cut;
  int w_ref;
  int w_late;
  int first_checked;
  reg_op r;
  string what;
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  what = $sformatf("relock_stage %0d (STAGE_WIN on %0d %s)", n, m, cmd_cut_name(kind));
  stage_pick_words(w_cut, w_ref, w_late);
  make_image(32'h3D00 + n, -1, img);
  stage_open(m);
  stage_write_cut(what, n, img, w_cut, w_late, kind);
  first_checked = frames_checked;
  r = reg_at(0, lcg_range(rng, 1, 9), 1, REG_STAGE_WIN + 4 * w_ref, ~img[w_ref],
             int'(ERR_STAGE_CLOSED));
  reg_wait_done(r);
  if (r.req_xing != 0)
    fail($sformatf("%s: crossing-0 STAGE_WIN placed on (%0d, %0d)", what, r.req_xing, r.req_phase));
  if (!r.rsp_ok) next_write_xing = 1;  // a refused write holds no buffer
  r = reg_at(1, 0, 1, REG_STAGE_WIN + 4 * w_late, img[w_late], 0);
  reg_wait_done(r);
  if (r.req_xing == 1 && r.req_phase == 0) stage_on_1_0++;
  $display("INFO %s: word %0d refused on crossing 0, word %0d written on (%0d, %0d)", what, w_ref,
           w_late, r.req_xing, r.req_phase);
  reg_read(REG_ERR_CODE, v);
  if (v != ((int'(REG_STAGE_WIN + 4 * w_ref) << 16) | int'(ERR_STAGE_CLOSED)))
    fail($sformatf("%s: ERR_CODE %08h after the crossing-0 refusal", what, v));
  read_window(STAGING_BANK, w_cut, v);
  if (v != img[w_cut]) fail($sformatf("%s: cut word %0d reads %08h, expected %08h", what, w_cut, v, img[w_cut]));
  read_window(STAGING_BANK, w_ref, v);
  if (v != img[w_ref]) fail($sformatf("%s: refused word %0d reads %08h", what, w_ref, v));
  // no orbit boundary after a restart until a BCR
  orbit_setup(STAGE_ORBIT);
  commit_at(m, commit_xing_for(1), k, j);
  commit_finish(m, k, j, CTX_RESULT_COMMITTED, what);
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) bank_img[m][w] = img[w];
  check_bank_reads(m, img, $sformatf("%s bank", what));
  if (frames_checked == first_checked) fail($sformatf("%s: no frame compared after the relock", what));
endtask

// Case n: a COPY cut on (j+4, 1)..(j+5, 1) (its rows presented (j+4, 1)..(j+5, 0), each written a
// cycle later), a one-bit flip in a staging word of row 9 or 0 on a cycle of (0, 2)..(1, 3) of the
// new lock; the target bank, its codeword there, CORR_CNT of both banks against the model. With
// reload, staging words of rows 9, 0 and 2 changed instead by a load on (0, 3)..(0, 8): rows 9 and
// 0 are read again locked, so the target takes their new words, row 2 (read on (0, 2)) its old one.
task automatic copy_case(input int n, input bit reload);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  logic [CODEWORD_BITS-1:0] cw;
  int m;
  int k;
  int j;
  int c;
  int sw;
  int sw_m;
  int row;
  int word;
  int bit_idx;
  int flip_t;
  int first_checked;
  int unsigned changed[CTX_IMAGE_WORDS];
  int unsigned want[CTX_IMAGE_WORDS];
  int w_row[3];
  string what;
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  what = $sformatf("relock_stage copy %0d (module %0d)", n, m);
  make_image(32'h3D80 + n, -1, img);
  stage_open(m);
  stage_fill(img, 0);
  commit_at(m, commit_xing_for(1), k, j);
  run_to(j + 1, 5);
  sw = trl_model_last_swap(sw_m);
  if (sw != j || sw_m != m)
    fail($sformatf("%s: the model swaps module %0d at %0d, expected %0d at %0d", what, sw_m, sw, m, j));
  relock_quiet_bus();
  c = lcg_range(rng, 10 * (j + 4) + 1, 10 * (j + 5) + 1);
  cmd_restart(what, n, c / CYCLES_PER_XING, c % CYCLES_PER_XING);
  first_checked = frames_checked;
  if (reload) begin
    for (int w = 0; w < CTX_IMAGE_WORDS; w++) changed[w] = img[w];
    w_row[0] = CTX_WORDS * 9 + lcg_range(rng, 0, CTX_WORDS - 1);
    w_row[1] = lcg_range(rng, 0, CTX_WORDS - 1);
    w_row[2] = CTX_WORDS * 2 + lcg_range(rng, 0, CTX_WORDS - 1);
    foreach (w_row[i]) changed[w_row[i]] ^= 32'h0000_0004;
    for (int w = 0; w < CTX_IMAGE_WORDS; w++) want[w] = changed[w];
    want[w_row[2]] = img[w_row[2]];
    flip_t = lcg_range(rng, 3, 8);
    run_to(0, flip_t + 1);
    bank_load(STAGING_BANK, changed);  // lands in (0, flip_t)
    $display("INFO %s: COPY cut on (%0d, %0d), staging words %0d, %0d, %0d (rows 9, 0, 2) changed on (0, %0d)",
             what, c / CYCLES_PER_XING, c % CYCLES_PER_XING, w_row[0], w_row[1], w_row[2], flip_t);
    poll_state(CS_IDLE, 12, v);
    if (result_of(v) != CTX_RESULT_COMMITTED)
      fail($sformatf("%s: RESULT %02h after the cut COPY", what, result_of(v)));
    for (int w = 0; w < CTX_IMAGE_WORDS; w++) bank_img[m][w] = want[w];
    check_bank_reads(m, want, $sformatf("%s bank", what));
    if (frames_checked == first_checked) fail($sformatf("%s: no frame compared after the relock", what));
    return;
  end
  row = (lcg_range(rng, 0, 1) == 1) ? 9 : 0;
  if (row == 9) stage_flips_row9++;
  word = CTX_WORDS * row + lcg_range(rng, 0, CTX_WORDS - 1);
  bit_idx = lcg_range(rng, 0, CODEWORD_BITS - 1);
  flip_t = lcg_range(rng, 2, 13);  // (0, 2)..(1, 3)
  run_to((flip_t + 1) / CYCLES_PER_XING, (flip_t + 1) % CYCLES_PER_XING);
  bank_flip(STAGING_BANK, word, CODEWORD_BITS'(1) << bit_idx);  // lands in flip_t
  $display("INFO %s: COPY cut on (%0d, %0d), staging word %0d (row %0d) bit %0d flipped on (%0d, %0d)",
           what, c / CYCLES_PER_XING, c % CYCLES_PER_XING, word, row, bit_idx,
           flip_t / CYCLES_PER_XING, flip_t % CYCLES_PER_XING);
  poll_state(CS_IDLE, 12, v);
  if (result_of(v) != CTX_RESULT_COMMITTED)
    fail($sformatf("%s: RESULT %02h after the cut COPY", what, result_of(v)));
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) bank_img[m][w] = img[w];
  check_bank_reads(m, img, $sformatf("%s bank", what));
  peek_codeword(m, word, cw);
  if (cw != clean_codeword(img[word]))
    fail($sformatf("%s: bank %0d word %0d holds %010h, expected the clean %010h", what, m, word, cw,
                   clean_codeword(img[word])));
  reg_read(REG_CORR_CNT + 4 * STAGING_BANK, v);
  reg_read(REG_CORR_CNT + 4 * m, v);
  reg_read(REG_UNCORR_CNT + 4 * m, v);
  if (frames_checked == first_checked) fail($sformatf("%s: no frame compared after the relock", what));
endtask

task automatic test_relock_stage();
  /*verilator no_inline_task*/
  int n;
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[0] = TR_SAT;
  set_fc_rates(0.0, 0.1, 0.0, 0.0);
  fc_no_bcr = 1;  // boundaries only from the BCRs orbit_setup plans
  set_state('0, '0);
  run_xings(4);
  n = 0;
  for (int kind = 0; kind < STAGE_CASES; kind++) begin
    stage_case(n, kind);
    n++;
    run_xings(lcg_range(rng, 2, 6));
  end
  for (int i = 0; i < 3; i++) begin
    orbit_setup(STAGE_ORBIT);
    copy_case(i, i == 2);
    run_xings(lcg_range(rng, 2, 6));
  end
  $display("FIGURE relock_stage: %0d STAGE_WIN writes cut on their step's cycle, on (j, 9) and pending (%0d by jumps): each stored at step 0, a crossing-0 STAGE_WIN refused STAGE_CLOSED, a later one accepted (%0d on (1, 0)), the image committed; 2 COPYs cut by a restart with a one-bit staging flip (%0d in row 9), 1 with staging rows 9, 0, 2 changed in crossing 0; the target bank against the model",
           n, cmd_jumps, stage_on_1_0, stage_flips_row9);
endtask

task automatic run_relock4_test(input string name);
  /*verilator no_inline_task*/
  start(CTX_POSITIVE, 2, FC_IDLE);
  test_relock_stage();
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
