// Context store tests for the paths the other tests leave open: range rules per row kind, check
// failures and their order, ABORT and refused commands per commit state, uncorrectable staging
// after SWAP, forced-state watchdogs. Frames and register reads against the model throughout.

/* verilator lint_off WIDTHEXPAND */
// Codes of the Refusals table and the Watchdogs table.
localparam int SPEC_STAGE_CLOSED = 'h08;
localparam int SPEC_CMD_REFUSED = 'h09;
localparam int SPEC_CHECK_UNCORR = 'h10;
localparam int SPEC_CHECK_CRC = 'h11;
localparam int SPEC_CHECK_RANGE = 'h12;
localparam int SPEC_ABORT_CMD = 'h13;
localparam int SPEC_POISON_SWAPPED = 'h16;
localparam int SPEC_WDOG_COMMIT = 1;
localparam int SPEC_WDOG_CLEAR = 2;
localparam int SPEC_CLEAR_WDOG_XINGS = 32;
localparam int SPEC_SEQ_WDOG_XINGS = 24;
localparam int RANGE_KINDS = 13;
localparam int REFUSED_CMDS = 11;

// ================================================================ range rules per row kind
// One field of a valid image broken per kind (Commit, range check); row, slot and value drawn.
function automatic string range_break(inout int unsigned img[CTX_IMAGE_WORDS], input int kind,
                                      inout longint unsigned state);
  int r;
  int w;
  int s;
  int i;
  int unsigned half;
  case (kind)
    0: begin  // layer-1 weight -32
      r = lcg_range(state, 0, L1_TAPS - 1);
      s = lcg_range(state, 0, L1_FILTERS - 1);
      i = CTX_WORDS * r;
      img[i] = (img[i] & ~(32'h3F << (6 * s))) | (32'h20 << (6 * s));
      return $sformatf("row %0d word 0 slot %0d = -32", r, s);
    end
    1: begin  // slot 4 of word 0
      r = lcg_range(state, 0, L1_TAPS - 1);
      img[CTX_WORDS*r] |= lcg_range(state, 1, 31) << 24;
      return $sformatf("row %0d word 0 slot 4 set", r);
    end
    2: begin  // reserved bits of word 0
      r = lcg_range(state, 0, L1_TAPS - 1);
      s = lcg_range(state, 30, 31);
      img[CTX_WORDS*r] |= 32'h1 << s;
      return $sformatf("row %0d word 0 bit %0d", r, s);
    end
    3: begin  // row 9 has no tap
      s = lcg_range(state, 0, 4);
      img[CTX_WORDS*9] |= lcg_range(state, 1, 31) << (6 * s);
      return $sformatf("row 9 word 0 slot %0d set", s);
    end
    4: begin  // layer-2 weight -32, a used slot
      r = lcg_range(state, 0, CTX_ROWS - 1);
      w = lcg_range(state, 1, CTX_L2_WORDS - 1);
      s = lcg_range(state, 0, 4);
      i = CTX_WORDS * r + w;
      img[i] = (img[i] & ~(32'h3F << (6 * s))) | (32'h20 << (6 * s));
      return $sformatf("row %0d word %0d slot %0d = -32", r, w, s);
    end
    5: begin  // reserved bits of a layer-2 word
      r = lcg_range(state, 0, CTX_ROWS - 1);
      w = lcg_range(state, 1, CTX_L2_WORDS);
      s = lcg_range(state, 30, 31);
      img[CTX_WORDS*r+w] |= 32'h1 << s;
      return $sformatf("row %0d word %0d bit %0d", r, w, s);
    end
    6: begin  // lane 76 at rows 8 and 9
      r = lcg_range(state, 8, 9);
      img[CTX_WORDS*r+16] |= lcg_range(state, 1, 31) << 6;
      return $sformatf("row %0d lane 76 set", r);
    end
    7: begin  // lanes 77..79
      r = lcg_range(state, 0, CTX_ROWS - 1);
      s = lcg_range(state, 2, 4);
      img[CTX_WORDS*r+16] |= lcg_range(state, 1, 31) << (6 * s);
      return $sformatf("row %0d lane %0d set", r, 75 + s);
    end
    8, 9: begin  // bias above 16383 or below -16384
      r = lcg_range(state, 0, 7);
      s = lcg_range(state, 0, 1);
      half = (kind == 8) ? lcg_range(state, 16384, 32767) : lcg_range(state, 32768, 49151);
      i = CTX_WORDS * r + CTX_PARAM_WORD;
      img[i] = (img[i] & ~(32'hFFFF << (16 * s))) | (half << (16 * s));
      return $sformatf("row %0d bias %0d = %0d", r, 2 * r + s, (kind == 8) ? int'(half) : int'(half) - 65536);
    end
    10: begin  // reserved bits of parameter word 8
      s = lcg_range(state, 8, 31);
      img[CTX_WORDS*8+CTX_PARAM_WORD] |= 32'h1 << s;
      return $sformatf("parameter word 8 bit %0d", s);
    end
    11: begin  // reserved bits of parameter word 9
      s = lcg_range(state, 6, 31);
      img[CTX_WORDS*9+CTX_PARAM_WORD] |= 32'h1 << s;
      return $sformatf("parameter word 9 bit %0d", s);
    end
    default: begin  // lane 75 or, at rows 0..7, lane 76: used slots of word 16 at -32
      r = lcg_range(state, 0, 7);
      s = lcg_range(state, 0, 1);
      i = CTX_WORDS * r + 16;
      img[i] = (img[i] & ~(32'h3F << (6 * s))) | (32'h20 << (6 * s));
      return $sformatf("row %0d lane %0d = -32", r, 75 + s);
    end
  endcase
endfunction

// Every limit met at its edge: weights -31 in the kinds above, biases -16384 and 16383 (bits
// [31:30] of parameter words are bias bits), shifts 15, THRESHOLD 63 (0x3F, the -32 pattern does
// not apply to parameter words).
function automatic void range_edges(inout int unsigned img[CTX_IMAGE_WORDS]);
  for (int r = 0; r < CTX_ROWS; r++) begin
    if (r < L1_TAPS) img[CTX_WORDS*r] = (img[CTX_WORDS*r] & ~32'h3F) | 32'h21;
    for (int w = 1; w <= CTX_L2_WORDS; w++) img[CTX_WORDS*r+w] = (img[CTX_WORDS*r+w] & ~32'h3F) | 32'h21;
    if (r < 8) begin
      img[CTX_WORDS*r+16] = (img[CTX_WORDS*r+16] & ~32'hFC0) | (32'h21 << 6);
      img[CTX_WORDS*r+CTX_PARAM_WORD] = 32'h3FFF_C000;
    end
  end
  img[CTX_WORDS*8+CTX_PARAM_WORD] = 32'hFF;
  img[CTX_WORDS*9+CTX_PARAM_WORD] = 32'h3F;
endfunction

// RESULT and ERR_CODE after a failed or aborted commit: the code the specification gives; ERR_CODE
// (captured when 0) holds err_code at CTX_CMD, 0 for ABORT_CMD. ERR_CODE and ERR_STATUS cleared.
task automatic expect_result(input int want, input int err_code, input string what);
  /*verilator no_inline_task*/
  int unsigned v;
  ctx_status(v);
  $display("FIGURE %s: STATE %s, RESULT %02h", what, state_name(st_of(v)), result_of(v));
  if (result_of(v) != want) fail($sformatf("%s: RESULT %02h, expected %02h", what, result_of(v), want));
  reg_read(REG_ERR_CODE, v, 0);
  if (v != ((err_code == 0) ? 0 : {REG_CTX_CMD, 8'h00, 8'(err_code)}))
    fail($sformatf("%s: ERR_CODE %08h, expected code %02h", what, v, err_code));
  reg_write(REG_ERR_CODE, 0, 0);
  reg_write(REG_ERR_STATUS, 32'hFF, 0);
endtask

// Staging (backdoor) with img and STAGE_CRC crc, COMMIT m on (x, 2); LOADING awaited.
task automatic check_once(input int m, input int unsigned img[CTX_IMAGE_WORDS], input int unsigned crc,
                          input int flip_word, input string what, input int want);
  /*verilator no_inline_task*/
  int unsigned v;
  int k;
  int j;
  bank_load(STAGING_BANK, img);
  reg_write(REG_STAGE_CRC, crc, 0);
  if (flip_word >= 0) bank_flip(STAGING_BANK, flip_word, CODEWORD_BITS'(3) << lcg_range(rng, 0, DATA_BITS - 2));
  commit_at(m, xing + 1, k, j);
  run_to(k + 3, 2);
  poll_state(CS_LOADING, 2, v);
  expect_result(want, want, what);
endtask

// Every range kind alone (CHECK_RANGE), then with a wrong STAGE_CRC (CHECK_CRC), with an
// uncorrectable word as well (CHECK_UNCORR); a wrong CRC alone; the edge image passes (ARMED) and
// is aborted. Staging by backdoor; module state at the start.
task automatic test_ctx_cov_range();
  /*verilator no_inline_task*/
  int unsigned base[CTX_IMAGE_WORDS];
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  longint unsigned state;
  string what;
  int m;
  int k;
  int j;
  int kind;
  reg_op op;
  orbit_setup(40);
  state = seed_state(seed, 32'h5E01);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  make_image(32'h5000, -1, base);
  stage_open(m);
  for (int c = 0; c < RANGE_KINDS + 4; c++) begin
    img  = base;
    kind = (c < RANGE_KINDS) ? c : lcg_range(state, 0, RANGE_KINDS - 1);
    what = range_break(img, kind, state);
    case (c - RANGE_KINDS)
      0: check_once(m, img, trl_model_image_crc(img) ^ 32'h8000_0000, -1,
                    {"ctx_cov_range wrong STAGE_CRC, ", what}, SPEC_CHECK_CRC);
      1: check_once(m, base, trl_model_image_crc(base) + 1, -1, "ctx_cov_range wrong STAGE_CRC only",
                    SPEC_CHECK_CRC);
      2: check_once(m, img, ~trl_model_image_crc(img), lcg_range(state, 0, CTX_IMAGE_WORDS - 1),
                    {"ctx_cov_range uncorrectable, wrong STAGE_CRC, ", what}, SPEC_CHECK_UNCORR);
      3: check_once(m, img, trl_model_image_crc(img), lcg_range(state, 0, CTX_IMAGE_WORDS - 1),
                    {"ctx_cov_range uncorrectable, ", what}, SPEC_CHECK_UNCORR);
      default: check_once(m, img, trl_model_image_crc(img), -1, {"ctx_cov_range ", what}, SPEC_CHECK_RANGE);
    endcase
  end
  img = base;
  range_edges(img);
  bank_load(STAGING_BANK, img);
  reg_write(REG_STAGE_CRC, trl_model_image_crc(img), 0);
  commit_at(m, commit_xing_for(3), k, j);
  run_to(k + 4, 2);
  ctx_status(v);
  if (st_of(v) != CS_ARMED) fail($sformatf("edge image: CTX_STATUS %08h, expected ARMED", v));
  ctx_cmd_at(k + 4, 4, CTX_OP_ABORT, 0, 0, op);
  run_to(k + 6, 2);
  poll_state(CS_LOADING, 2, v);
  expect_result(SPEC_ABORT_CMD, 0, "ctx_cov_range edge image passed, ABORT in ARMED");
endtask

// ================================================================ uncorrectable during CHECKING
// A double flip in staging (context backdoor) at the check's edges: row 9 read on (k+1, 9), the
// pass's last row (CHECK_UNCORR); row 0 flipped just after the pass read it, presented again on
// (k+2, 2) while still CHECKING (the model's answer: caught once ARMED). Then ABORT in CHECKING,
// and ABORT on (k+2, 9), applied at step k+3 after the check result, with a failing and a
// passing check: LOADING, RESULT ABORT_CMD either way, ERR_CODE keeps the check's code.
task automatic test_ctx_cov_checking();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int k;
  int j;
  int w;
  reg_op op;
  orbit_setup(40);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  make_image(32'h5100, -1, img);
  stage_open(m);
  for (int c = 0; c < 2; c++) begin
    stage_fill(img, 0);
    commit_at(m, commit_xing_for(4), k, j);
    if (c == 0) begin
      run_to(k + 2, 0);  // lands in (k+1, 9), the cycle row 9 is read
      w = CTX_WORDS * 9 + lcg_range(rng, 0, CTX_WORDS - 1);
    end else begin
      run_to(k + 1, 2);  // lands in (k+1, 1), after row 0's read
      w = lcg_range(rng, 0, CTX_WORDS - 1);
    end
    bank_flip(STAGING_BANK, w, CODEWORD_BITS'(3) << lcg_range(rng, 0, DATA_BITS - 2));
    run_to(k + 4, 2);
    poll_state(CS_LOADING, 2, v);
    $display("FIGURE ctx_cov_checking: staging word %0d uncorrectable from %s: RESULT %02h", w,
             pick(c == 0, "(k+1, 9), the pass's row 9", "(k+1, 1), after the pass's row 0"),
             result_of(v));
    if (c == 0 && result_of(v) != SPEC_CHECK_UNCORR)
      fail($sformatf("uncorrectable row 9 in the pass: RESULT %02h", result_of(v)));
    reg_write(REG_ERR_CODE, 0, 0);
    reg_write(REG_ERR_STATUS, 32'hFF, 0);
  end
  // ABORT in CHECKING, applied at step k + 1
  stage_fill(img, 0);
  commit_at(m, xing + 1, k, j);
  ctx_cmd_at(k + 1, 4, CTX_OP_ABORT, 0, 0, op);
  run_to(k + 3, 2);
  poll_state(CS_LOADING, 2, v);
  expect_result(SPEC_ABORT_CMD, 0, "ctx_cov_checking ABORT in CHECKING");
  // ABORT requested on phase 9 of crossing k + 2: the check result comes first
  for (int c = 0; c < 2; c++) begin
    reg_write(REG_STAGE_CRC, trl_model_image_crc(img) ^ ((c == 0) ? 32'h1 : 32'h0), 0);
    commit_at(m, commit_xing_for(4), k, j);
    ctx_cmd_at(k + 2, 9, CTX_OP_ABORT, 0, 0, op);
    if (op.req_xing != k + 2 || op.req_phase != 9) fail("ABORT not requested on (k+2, 9)");
    run_to(k + 5, 2);
    poll_state(CS_LOADING, 2, v);
    expect_result(SPEC_ABORT_CMD, (c == 0) ? SPEC_CHECK_CRC : 0, pick(
                  c == 0, "ctx_cov_checking ABORT after a failed check", "ctx_cov_checking ABORT after a passed check"));
  end
endtask

// ================================================================ commands per commit state
// Commands the Commands table refuses in every state from CHECKING to RETURN; m the target
// (quarantined before its COMMIT, released at SWAP), u a released module.
function automatic int unsigned refused_cmd(input int i, input int m, input int u);
  case (i % REFUSED_CMDS)
    0: return ctx_word(CTX_OP_STAGE, m);
    1: return ctx_word(CTX_OP_STAGE, u);
    2: return ctx_word(CTX_OP_COMMIT, m);
    3: return ctx_word(CTX_OP_CLEAR, STAGING_BANK);
    4: return ctx_word(CTX_OP_CLEAR, m);
    5: return ctx_word(CTX_OP_CLEAR, u);
    6: return ctx_word(CTX_OP_QUARANTINE, NUM_MODULES);
    7: return ctx_word(CTX_OP_STAGE, NUM_MODULES);
    8: return ctx_word(CTX_OP_CLEAR, NUM_MODULES + 1);
    9: return ctx_word(0, m);
    default: return ctx_word(6 + (i / REFUSED_CMDS) % 10, m);  // ops 6..15
  endcase
endfunction

// Write requested on (x, p) with the specification's code; it must land there.
task automatic write_on(input int x, input int p, input int addr, input int unsigned data,
                        input int code, input string what);
  /*verilator no_inline_task*/
  reg_op op;
  op = reg_at(x, p, 1, addr, data, code);
  op.busy_ok = 1;  // refused writes hold no write buffer; an accepted one comes last in its crossing
  reg_wait_done(op);
  if (op.req_xing != x || op.req_phase != p)
    fail($sformatf("%s: write %04h %08h requested (%0d, %0d), planned (%0d, %0d)", what, addr, data,
                   op.req_xing, op.req_phase, x, p));
endtask

// IDLE; LOADING while the STAGE zeroing is busy (crossing s + 1); CHECKING (crossings k + 1,
// k + 2); ARMED; SWAP (j + 1 .. j + 3), COPY (j + 4, j + 5), RETURN (j + 6 .. j + 9): two
// refused requests a crossing on phases 1 and 6, ABORT refused from SWAP on. QUARANTINE of the
// target in SWAP is accepted and does not stop the commit; CLEAR of it is refused until IDLE,
// then accepted. Staging by backdoor; module state at the start.
task automatic test_ctx_cov_cmds();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int u;
  int k;
  int j;
  int n;
  int x;
  int n_refused;
  int n_busy;
  int unsigned cmd;
  reg_op op;
  logic [NUM_MODULES-1:0] q;
  orbit_setup(20);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  u = (m + 1) % NUM_MODULES;
  n_refused = 0;
  // IDLE: ABORT, COMMIT, the refusals of every state, ops 7..15
  x = xing + 1;
  for (int i = 0; i < 17; i++) begin
    cmd = (i == 0) ? ctx_word(CTX_OP_ABORT, 0) : (i == 1) ? ctx_word(CTX_OP_COMMIT, m)
        : (i < 8) ? refused_cmd(i + 3, m, u) : ctx_word(i - 1, m);
    write_on(x + i / 2, (i % 2 == 0) ? 1 : 6, REG_CTX_CMD, cmd, SPEC_CMD_REFUSED, "IDLE");
    n_refused++;
  end
  write_on(xing + 1, 4, REG_STAGE_CRC, 1, SPEC_STAGE_CLOSED, "IDLE");
  // LOADING, STAGE zeroing busy in the crossing after each STAGE
  ctx_cmd(CTX_OP_QUARANTINE, m, 0);
  for (int i = 0; i < 3; i++) begin
    x = xing + 1;
    write_on(x, 3, REG_CTX_CMD, ctx_word(CTX_OP_STAGE, m), 0, "STAGE");
    case (i)
      0: begin
        write_on(x + 1, 2, REG_CTX_CMD, ctx_word(CTX_OP_STAGE, m), SPEC_CMD_REFUSED, "clear busy");
        write_on(x + 1, 6, REG_CTX_CMD, ctx_word(CTX_OP_COMMIT, m), SPEC_CMD_REFUSED, "clear busy");
      end
      1: begin
        write_on(x + 1, 2, REG_CTX_CMD, ctx_word(CTX_OP_CLEAR, STAGING_BANK), SPEC_CMD_REFUSED, "clear busy");
        write_on(x + 1, 6, REG_CTX_CMD, ctx_word(CTX_OP_CLEAR, m), SPEC_CMD_REFUSED, "clear busy");
      end
      default: begin
        write_on(x + 1, 2, REG_STAGE_CRC, 1, SPEC_STAGE_CLOSED, "clear busy");
        write_on(x + 1, 6, REG_STAGE_WIN + 4 * lcg_range(rng, 0, CTX_IMAGE_WORDS - 1), 1,
                 SPEC_STAGE_CLOSED, "clear busy");
      end
    endcase
    n_refused += 2;
    run_xings(1);
  end
  write_on(xing + 1, 4, REG_CTX_CMD, ctx_word(CTX_OP_COMMIT, u), SPEC_CMD_REFUSED, "LOADING, not the target");
  make_image(32'h5300, -1, img);
  stage_fill(img, 0);
  // CHECKING and ARMED, ended by ABORT, until every refused command was seen in both
  n = 0;
  while (n < 2 * REFUSED_CMDS) begin
    commit_at(m, commit_xing_for(3), k, j);
    for (x = k + 1; x < j - 1 && n < 2 * REFUSED_CMDS; x++) begin
      write_on(x, 1, REG_CTX_CMD, refused_cmd(n, m, u), SPEC_CMD_REFUSED, state_name((x <= k + 2) ? 2 : 3));
      write_on(x, 6, REG_STAGE_WIN, 1, SPEC_STAGE_CLOSED, state_name((x <= k + 2) ? 2 : 3));
      n++;
      n_refused += 2;
    end
    ctx_cmd_at(j - 1, 4, CTX_OP_ABORT, 0, 0, op);
    run_to(j + 1, 2);
    poll_state(CS_LOADING, 2, v);
    if (result_of(v) != SPEC_ABORT_CMD) fail($sformatf("RESULT %02h after ABORT in ARMED", result_of(v)));
  end
  // SWAP, COPY, RETURN
  commit_at(m, commit_xing_for(2), k, j);
  n = 0;
  for (x = j + 1; x <= j + 9; x++) begin
    cmd = (x % 3 == 0) ? ctx_word(CTX_OP_ABORT, 0) : refused_cmd(n, m, u);
    write_on(x, 1, REG_CTX_CMD, cmd, SPEC_CMD_REFUSED, state_name((x <= j + 3) ? 4 : (x <= j + 5) ? 5 : 6));
    if (x == j + 1) write_on(x, 6, REG_CTX_CMD, refused_cmd(n + 1, m, u), SPEC_CMD_REFUSED, "SWAP");
    else if (x == j + 2) write_on(x, 6, REG_CTX_CMD, ctx_word(CTX_OP_QUARANTINE, m), 0, "SWAP");
    else write_on(x, 6, REG_CTX_CMD, ctx_word(CTX_OP_CLEAR, m), SPEC_CMD_REFUSED, "commit to m");
    n += 2;
    n_refused += 2;
  end
  commit_finish(m, k, j, CTX_RESULT_COMMITTED, "ctx_cov_cmds commit, target quarantined in SWAP");
  read_quar(q);
  if (!q[m]) fail($sformatf("MOD_STATE %b: QUARANTINE %0d in SWAP lost", q, m));
  ctx_cmd_at(-1, 0, CTX_OP_CLEAR, m, 0, op);
  poll_clear_done(step_of(op), 10, v, n_busy);
  $display("FIGURE ctx_cov_cmds: %0d refused requests from IDLE to RETURN, MOD_STATE %b after the commit, CLEAR %0d done",
           n_refused, q, m);
endtask

// ================================================================ uncorrectable staging after SWAP
// A double flip in a staging word (context backdoor) in SWAP, COPY (a row the copy reads after it)
// and RETURN: POISON_SWAPPED with ERR_CODE at CTX_CMD; the commit runs to IDLE. Quarantine and
// frames from the model.
task automatic test_ctx_cov_poison();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  logic [NUM_MODULES-1:0] q;
  int m;
  int k;
  int j;
  int w;
  int fx;
  int p;
  string names[3] = '{"SWAP", "COPY", "RETURN"};
  orbit_setup(16);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  for (int c = 0; c < 3; c++) begin
    make_image(32'h5400 + c, -1, img);
    stage_open(m);
    stage_fill(img, 0);
    commit_at(m, commit_xing_for(1), k, j);
    fx = (c == 0) ? j + 1 : (c == 1) ? j + 4 : j + 7;
    p  = lcg_range(rng, 1, 9);
    run_to(fx, p);  // lands in (fx, p - 1)
    // COPY: a row read from then on, so the copy takes the raw word (Commit, SWAP, COPY, RETURN)
    w = (c == 1) ? CTX_WORDS * lcg_range(rng, p - 1, 8) + lcg_range(rng, 0, CTX_WORDS - 1)
        : lcg_range(rng, 0, CTX_IMAGE_WORDS - 1);
    bank_flip(STAGING_BANK, w, CODEWORD_BITS'(3) << lcg_range(rng, 0, DATA_BITS - 2));
    commit_finish(m, k, j, SPEC_POISON_SWAPPED, $sformatf("ctx_cov_poison in %s", names[c]));
    read_quar(q);
    $display("FIGURE ctx_cov_poison: staging word %0d uncorrectable in %s (crossing %0d, SWAP %0d): MOD_STATE %b",
             w, names[c], fx, j, q);
    reg_read(REG_ERR_CODE, v, 0);
    if (v != {REG_CTX_CMD, 8'h00, 8'(SPEC_POISON_SWAPPED)}) fail($sformatf("ERR_CODE %08h", v));
    reg_write(REG_ERR_CODE, 0, 0);
    reg_write(REG_ERR_STATUS, 32'hFF, 0);
  end
endtask

// ================================================================ forced-state watchdogs
// Clear FSM: two copies of u_clear.u_state written to no state (3) and to WAIT with its job on an
// active module's bank (Test access). The model has no call for it: CLEAR_BUSY, the trip within
// 32 crossings, CLEAR_DONE 0, WDOG_LAST 2, WDOG_TRIP_CNT, ERR_CODE and ERR_STATUS are checked
// against the Watchdogs table, then cleared (before the commit trips, which the model knows, set
// WDOG_LAST 1 again). Commit FSM: SWAP, COPY, RETURN and ARMED written the same way
// (trl_model_commit_force): the trip, state and module state against the model; RESULT after a
// SWAP..RETURN trip is not given by the model and is printed. A commit ends the test.
task automatic test_ctx_cov_wdog();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int unsigned model_v;
  int f;
  int trip;
  int m;
  int k;
  int j;
  int st;
  int bound;
  logic [NUM_MODULES-1:0] q;
  int forced[4] = '{CS_SWAP, CS_COPY, CS_RETURN, CS_ARMED};
  orbit_setup(16);
  for (int c = 0; c < 2; c++) begin
    run_to(xing + 1, 5);
    f = xing;
    dut_write(DW_CLEAR_STATE, 0, 0, 0, 0, 0, (c == 0) ? 3 : 1);  // copies 0 and 1
    trip = -1;
    for (int n = 0; n < SPEC_CLEAR_WDOG_XINGS + 4 && trip < 0; n++) begin
      run_to(xing + 1, 2);
      reg_read_unchecked(REG_CTX_STATUS, v, model_v);
      if (!v[CTXS_CLEAR_BUSY]) trip = xing;
    end
    $display("FIGURE ctx_cov_wdog: clear FSM forced to %0d in crossing %0d, CLEAR_BUSY 0 read in crossing %0d, CTX_STATUS %08h",
             (c == 0) ? 3 : 1, f, trip, v);
    if (trip < f + SPEC_CLEAR_WDOG_XINGS || trip > f + SPEC_CLEAR_WDOG_XINGS + 2)
      fail($sformatf("forced clear state: CLEAR_BUSY 0 in crossing %0d, bound %0d crossings from %0d",
                     trip, SPEC_CLEAR_WDOG_XINGS, f));
    if (v[CTXS_CLEAR_DONE]) fail("CLEAR_DONE 1 after the clear watchdog");
    if (((v ^ model_v) & ~(32'h1 << CTXS_CLEAR_BUSY)) != 0)
      fail($sformatf("CTX_STATUS %08h, the model %08h besides CLEAR_BUSY", v, model_v));
    reg_read_unchecked(REG_WDOG_LAST, v, model_v);
    if (v != SPEC_WDOG_CLEAR) fail($sformatf("WDOG_LAST %0d after the clear watchdog", v));
    reg_read_unchecked(REG_WDOG_TRIP_CNT, v, model_v);
    if (v != 1) fail($sformatf("WDOG_TRIP_CNT %0d after the clear watchdog", v));
    reg_read_unchecked(REG_ERR_CODE, v, model_v);
    if (v != {16'(SPEC_WDOG_LAST_ADDR), 8'h00, 8'(SPEC_ERR_WATCHDOG)}) fail($sformatf("ERR_CODE %08h", v));
    reg_read_unchecked(REG_ERR_STATUS, v, model_v);
    if (!v[ERRS_WDOG] || !v[ERRS_VOTER]) fail($sformatf("ERR_STATUS %02h without WDOG and VOTER", v));
    reg_write(REG_WDOG_TRIP_CNT, 0, 0);
    reg_write(REG_ERR_CODE, 0, 0);
    reg_write(REG_VOTER_MISMATCH_CNT, 0, 0);
    reg_write(REG_ERR_STATUS, 32'hFF, 0);
  end
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  make_image(32'h5500, -1, img);
  cov_off_from = xing;
  cov_off_to = 1 << 30;
  foreach (forced[c]) begin
    stage_open(m);
    stage_fill(img, 0);
    reg_write(REG_ERR_CODE, 0, 0);
    run_to(xing + 1, 5);
    f = xing;
    dut_write(DW_COMMIT_STATE, 0, 0, 0, 0, 0, forced[c]);  // copies 0 and 1
    trl_model_commit_force(f, 4, forced[c]);  // lands in (f, 4)
    bound = (forced[c] == CS_ARMED) ? orb_len + 16 : SPEC_SEQ_WDOG_XINGS;
    trip = -1;
    for (int n = 0; n < bound + 4 && trip < 0; n++) begin
      run_to(xing + 1, 2);
      reg_read_unchecked(REG_CTX_STATUS, v, model_v);
      st = st_of(v);
      if (st == CS_IDLE || st == CS_LOADING) trip = xing;
      else if (st != forced[c]) fail($sformatf("forced %0d: CTX_STATUS %08h in crossing %0d", forced[c], v, xing));
    end
    run_xings(2);
    reg_read_unchecked(REG_CTX_STATUS, v, model_v);
    read_quar(q);
    $display("FIGURE ctx_cov_wdog: commit FSM forced to %0d in crossing %0d, %s read in crossing %0d (bound %0d), RESULT %02h (model %02h), MOD_STATE %b",
             forced[c], f, state_name(st_of(v)), trip, bound, result_of(v), result_of(model_v), q);
    if (trip < 0 || trip > f + bound + 2) fail($sformatf("forced %0d: no trip within %0d crossings", forced[c], bound));
    if (((v ^ model_v) & ~(32'hFF << CTXS_RESULT_LSB)) != 0)
      fail($sformatf("CTX_STATUS %08h, the model %08h besides RESULT", v, model_v));
    if (forced[c] == CS_ARMED && result_of(v) != SPEC_ERR_WATCHDOG)
      fail($sformatf("RESULT %02h after the ARMED watchdog", result_of(v)));
    reg_read(REG_WDOG_LAST, v, 0);
    if (v != SPEC_WDOG_COMMIT) fail($sformatf("WDOG_LAST %0d", v));
    reg_read(REG_ERR_CODE, v, 0);
    if (v != {16'(SPEC_WDOG_LAST_ADDR), 8'h00, 8'(SPEC_ERR_WATCHDOG)}) fail($sformatf("ERR_CODE %08h", v));
    reg_read(REG_VOTER_MISMATCH_CNT, v, 0);  // one voter-mismatch cycle (Test access)
    if (v != 1) fail($sformatf("VOTER_MISMATCH_CNT %0d after writing two copies once", v));
    reg_write(REG_VOTER_MISMATCH_CNT, 0, 0);
  end
  cov_off_to = xing + 1;
  ctx_cmd(CTX_OP_ABORT, 0, 0);
  run_xings(2);
  stage_open(m);
  stage_fill(img, 0);
  commit_at(m, commit_xing_for(1), k, j);
  commit_finish(m, k, j, CTX_RESULT_COMMITTED, "ctx_cov_wdog commit after the trips");
endtask

// ================================================================ BCR, RESYNC with clear busy and training
// Context cross bins of a BCR in SWAP (target quarantined by QUARANTINE in SWAP) and in COPY
// (target released at the SWAP), each while a module clear of another bank b is busy and the
// frame is a training frame (Commit timing: SWAP after steps j..j+2, COPY after j+3, j+4;
// Clear: a module clear starts at s >= u + 4, u the last frame of b stamped unquarantined, and is
// busy from its command's step). b is quarantined one step before its CLEAR, so the clear waits
// for two steps and is busy over both crossings of the bin. Training: LINK_RESET at j - 4 with
// TRAIN_LEN 16. Then RESYNC in SWAP the same way, with training and without (no LINK_RESET).
// Staging by backdoor; frames and reads against the model; the run fails if its bin stays unhit.
function automatic int ctx_bin(input int cs, input int ts, input int fcc, input int cb, input int tr);
  return (((cs * COV_TARGET + ts) * COV_FC + fcc) * 2 + cb) * 2 + tr;
endfunction

task automatic test_ctx_cov_bcr_clear();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int b;
  int k;
  int j;
  int n_busy;
  int bin;
  reg_op op;
  reg_op clr;
  string names[4] = '{"SWAP, target quarantined", "COPY, target active",
                      "SWAP, target quarantined, RESYNC", "SWAP, target quarantined, RESYNC, no training"};
  int code;
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  b = (m + lcg_range(rng, 1, NUM_MODULES - 1)) % NUM_MODULES;
  make_image(32'h5600, -1, img);
  for (int c = 0; c < 4; c++) begin
    code = (c < 2) ? int'(FC_BCR) : int'(FC_RESYNC);
    orbit_setup(24);  // the BCRs below move the orbit: its origin again
    stage_open(m);
    stage_fill(img, 0);
    commit_at(m, commit_xing_for(8), k, j);
    if (c != 3) fc_sched[j-4] = FC_LINK_RESET;  // frames j - 4 .. j + 11 training (TRAIN_LEN 16)
    if (c != 1) begin
      fc_sched[j+1] = code;
      fc_sched[j+2] = code;
      ctx_cmd_at(j - 1, 3, CTX_OP_QUARANTINE, b, 0, op);
      ctx_cmd_at(j, 3, CTX_OP_CLEAR, b, 0, clr);  // starts at step j + 2, busy after j .. j + 2
      ctx_cmd_at(j + 1, 3, CTX_OP_QUARANTINE, m, 0, op);  // frames j + 1.. of m quarantined
    end else begin
      fc_sched[j+3] = FC_BCR;
      fc_sched[j+4] = FC_BCR;
      ctx_cmd_at(j + 1, 3, CTX_OP_QUARANTINE, b, 0, op);
      ctx_cmd_at(j + 2, 3, CTX_OP_CLEAR, b, 0, clr);  // starts at step j + 4, busy after j + 2 .. j + 4
    end
    commit_finish(m, k, j, CTX_RESULT_COMMITTED, {"ctx_cov_bcr_clear ", names[c]});
    poll_clear_done(step_of(clr), 10, v, n_busy);
    run_xings(LATENCY_XINGS + 2);  // the bin's frames sampled
    bin = (c == 1) ? ctx_bin(CS_COPY, 1, 1, 1, 1) : ctx_bin(CS_SWAP, 0, (c < 2) ? 1 : 2, 1, int'(c != 3));
    $display("FIGURE ctx_cov_bcr_clear: %s with CLEAR %0d busy: %0d frames in the bin", names[c], b,
             cov_hits[bin]);
    if (cov_hits[bin] == 0) fail($sformatf("%s, clear busy: bin not reached", names[c]));
    // b (cleared) and m back to their banks and released while IDLE
    reload_bank(b);
    if (c != 1) reload_bank(m);
    set_state('0, '0);
  end
endtask

// ================================================================ register cross in CHECKING, ARMED
// Register cross bins with every module active, TEST commands with a nonzero TEST_PATTERN and a
// corrected frame: CTRL.REPORT_CORRECTED clear in CHECKING on a short and a long orbit, set in
// ARMED on a short one; then CHECKING on a short orbit with no corrected frame (no flip). CHECKING holds frames k and k + 1 of a COMMIT at step k, ARMED from
// k + 2 (Commit timing); a single-bit flip into an own layer-2 word of row 4..9 landing on
// (t+3, 4) is presented in frame t's layer-2 view (Streams and selects; Scrub and upsets), the
// model gives the flags. Staging by backdoor; the commit ends by ABORT.
task automatic test_ctx_cov_corr_test();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int x;
  int k;
  int j;
  int t0;
  int bin;
  bit rc;
  bit long_orbit;
  string names[4] = '{"CHECKING, short orbit, REPORT_CORRECTED 0, corrected frame",
                      "CHECKING, long orbit, REPORT_CORRECTED 0, corrected frame",
                      "ARMED, short orbit, REPORT_CORRECTED 1, corrected frame",
                      "CHECKING, short orbit, REPORT_CORRECTED 0, no corrected frame"};
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  make_image(32'h5700, -1, img);
  reg_write(REG_TEST_PATTERN + 4 * lcg_range(rng, 0, TEST_PATTERN_REGS - 1),
            32'(lcg_range(rng, 1, 32'h07FF_FFFF)), 0);
  for (int c = 0; c < 4; c++) begin
    rc = c == 2;
    long_orbit = c == 1;
    reg_write(REG_CTRL, 32'(rc), 0);
    orbit_setup(long_orbit ? 600 : 40);
    stage_open(m);
    stage_fill(img, 0);
    x = commit_xing_for(12);
    t0 = (c == 2) ? x + 2 : x;  // the bin's first frame: CHECKING from k = x, ARMED from x + 2
    fc_sched[t0] = FC_TEST;
    fc_sched[t0+1] = FC_TEST;
    commit_at(m, x, k, j);
    if (k != x) fail($sformatf("COMMIT requested for step %0d, applied at %0d", x, k));
    for (int t = t0; t < t0 + 2 && c != 3; t++) begin
      run_to(t + 3, 5);  // lands in (t+3, 4)
      bank_flip((m + 1 + t) % NUM_MODULES, CTX_WORDS * lcg_range(rng, 4, 9) + lcg_range(rng, 1, CTX_L2_WORDS),
                CODEWORD_BITS'(1) << lcg_range(rng, 0, CODEWORD_BITS - 1));
    end
    run_to(k + 8, 2);
    ctx_cmd(CTX_OP_ABORT, 0, 0);  // ARMED back to LOADING
    run_to(xing + 2, 2);
    poll_state(CS_LOADING, 2, v);
    ctx_cmd(CTX_OP_ABORT, 0, 0);  // LOADING to IDLE
    run_xings(LATENCY_XINGS + 2);
    bin = (((((int'(rc) * CREG_CORR + int'(c != 3)) * CREG_MODS + 2) * CREG_ORBIT + int'(long_orbit)) *
           CREG_TEST + 2) * CREG_COMMIT) + ((c == 2) ? 3 : 2);
    $display("FIGURE ctx_cov_corr_test: %s, all active, TEST with a pattern: %0d frames in the bin",
             names[c], creg_hits[bin]);
    if (creg_hits[bin] == 0) fail($sformatf("%s: register cross bin not reached", names[c]));
  end
endtask

// ================================================================ dispatch
function automatic bit ctx_cov_test_known(input string name);
  case (name)
    "ctx_cov_range", "ctx_cov_checking", "ctx_cov_cmds", "ctx_cov_poison", "ctx_cov_wdog",
        "ctx_cov_bcr_clear", "ctx_cov_corr_test":
    return 1;
    default: return 0;
  endcase
endfunction

task automatic run_ctx_cov_test(input string name);
  /*verilator no_inline_task*/
  mod_state_by_model = 1;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  ctx_start(-1);
  set_state('0, '0);
  case (name)
    "ctx_cov_range": test_ctx_cov_range();
    "ctx_cov_checking": test_ctx_cov_checking();
    "ctx_cov_cmds": test_ctx_cov_cmds();
    "ctx_cov_poison": test_ctx_cov_poison();
    "ctx_cov_wdog": test_ctx_cov_wdog();
    "ctx_cov_bcr_clear": test_ctx_cov_bcr_clear();
    "ctx_cov_corr_test": test_ctx_cov_corr_test();
    default: ;
  endcase
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
