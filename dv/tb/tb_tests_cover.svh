// Cover-oriented test: a random walk of the commit FSM with fast commands, clears, training,
// quarantines, single-bit flips and control-register changes, steered toward the context and
// register crosses' bins this run has not hit yet. Everything against the model.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int WALK_ORBIT_SHORT_MAX = 40;  // short orbits reach a boundary on their own
localparam int WALK_ARMED_BCR = 8;  // armed this long on a long orbit: a BCR makes the boundary
localparam int WALK_TRAIN_LEN_MAX = 6;
localparam int WALK_SWAP_LAST = 8;  // SWAP at j, COPY at j + 3, RETURN j + 5 .. j + 8 (Commit timing)

logic [NUM_MODULES-1:0] walk_quar = '0;  // quarantine as the walk set it (bench's own tracking)
logic [NUM_MODULES-1:0] walk_dirty = '0;  // own bank holds an uncorrectable word (copied poison)
int walk_train_len = TRAIN_LEN_RESET;
int walk_train_until = 0;  // first crossing after the training window last started
int walk_swap_j = -1;
int walk_commit_k = -1;  // step of the last accepted COMMIT
int walk_armed_since = -1;
int walk_prev_state = 0;

// State after step x, from the timing tables after a COMMIT or a SWAP (a passing check), else as
// at the last step known.
function automatic int walk_predict_state(input int x, input int known);
  if (walk_commit_k >= 0 && x - walk_commit_k <= 2)
    return (x - walk_commit_k < 2) ? int'(CS_CHECKING) : int'(CS_ARMED);
  if (walk_swap_j >= 0 && x - walk_swap_j <= WALK_SWAP_LAST)
    return (x - walk_swap_j < 3) ? int'(CS_SWAP) : (x - walk_swap_j < 5) ? int'(CS_COPY) :
        int'(CS_RETURN);
  return known;
endfunction

function automatic int walk_code(input int cls);
  int code;
  case (cls)
    0: return (lcg_range(rng, 0, 1) == 0) ? int'(FC_IDLE) : -1;  // IDLE or a missing strobe
    1: return int'(FC_BCR);
    2: return int'(FC_RESYNC);
    3: return int'(FC_TEST);
    4: return int'(FC_LINK_RESET);
    default: begin
      do code = lcg_range(rng, 0, 255); while (fc_code_valid(code));
      return code;
    end
  endcase
endfunction

// Fast command of crossing x: the class whose predicted bins of both crosses have the fewest
// hits in this run (a quarter of the time any class). Frame x's CTX_STATUS is that after step x.
function automatic void walk_steer(input int x, input int unsigned sts, input bit long_orbit);
  int cs;
  int tm;
  int ts;
  int cb;
  int tr;
  int mods;
  int n_quar;
  int test;
  int cls;
  int best;
  int best_score;
  int score;
  int first;
  bit pattern;
  if (fc_sched.exists(x)) return;
  cs = walk_predict_state(x, st_of(sts));
  tm = (cs == int'(CS_IDLE)) ? 0 : int'((sts >> CTXS_TARGET_LSB) & 15);
  if (tm >= NUM_MODULES) tm = 0;
  ts = walk_quar[tm] ? 0 : 1;
  cb = int'(sts[CTXS_CLEAR_BUSY]);
  n_quar = $countones(walk_quar);
  mods = (n_quar == NUM_MODULES) ? 0 : (n_quar > 0) ? 1 : 2;
  pattern = 0;
  foreach (creg_pattern[k]) if ((creg_pattern[k] & 32'h07FF_FFFF) != 0) pattern = 1;
  first = lcg_range(rng, 0, COV_FC - 1);
  best = first;
  best_score = -1;
  for (int i = 0; i < COV_FC; i++) begin
    cls = (first + i) % COV_FC;
    tr = (cls == 4) ? int'(walk_train_len > 0) : int'(x < walk_train_until);
    test = (cls == 3) ? (pattern ? 2 : 1) : 0;
    score = cov_hits[(((cs*COV_TARGET+ts)*COV_FC+cls)*2+cb)*2+tr];
    for (int corr = 0; corr < CREG_CORR; corr++) begin
      score += creg_hits[(((((int'(creg_ctrl[0]) * CREG_CORR + corr) * CREG_MODS + mods) *
          CREG_ORBIT + int'(long_orbit)) * CREG_TEST + test) * CREG_COMMIT) + ((cs <= 3) ? cs : 4)];
    end
    if (best_score < 0 || score < best_score) begin
      best = cls;
      best_score = score;
    end
  end
  if (lcg_range(rng, 0, 3) == 0) best = lcg_range(rng, 0, COV_FC - 1);
  // a long orbit has its boundaries only from BCRs (BCR_VALUE 0), within the ARMED watchdog
  if (long_orbit && cs == int'(CS_ARMED) && walk_armed_since >= 0 &&
      x - walk_armed_since >= WALK_ARMED_BCR)
    best = 1;
  fc_sched[x] = walk_code(best);
  if (best == 4) walk_train_until = x + walk_train_len;
endfunction

// Bank for a CLEAR: a quarantined module other than m, else staging (refused outside IDLE and
// LOADING).
function automatic int walk_clear_bank(input int m);
  int first;
  int b;
  first = lcg_range(rng, 0, NUM_MODULES - 1);
  for (int i = 0; i < NUM_MODULES; i++) begin
    b = (first + i) % NUM_MODULES;
    if (b != m && walk_quar[b] && (walk_dirty[b] || walk_dirty == '0)) return b;
  end
  return NUM_MODULES;
endfunction

// A context command; the model gives the answer (some are refused). Requested on phases 2..6
// of a crossing with no write yet: on phase 0 of a step's cycle the answer may be open, and the
// model's settle rule does not cover a clear ending there. Returns the op.
task automatic walk_cmd(input int op, input int arg, output reg_op r);
  /*verilator no_inline_task*/
  while (xing < next_write_xing || phase < 2 || phase > 6) tick();
  r = reg_at(-1, 0, 1, REG_CTX_CMD, ctx_word(op, arg), -1);
  reg_wait_done(r);
  if (op == CTX_OP_QUARANTINE && r.model_err == 0 && arg < NUM_MODULES) walk_quar[arg] = 1'b1;
  if (op == CTX_OP_CLEAR && r.model_err == 0 && arg < NUM_MODULES) walk_dirty[arg] = 1'b0;
endtask

// CLEAR of a quarantined module other than m; with none, one is quarantined first, so its clear
// waits for its last unquarantined frame (CLEAR_BUSY for about five crossings).
task automatic walk_clear_other(input int m);
  /*verilator no_inline_task*/
  reg_op r;
  int b;
  b = walk_clear_bank(m);
  if (b == NUM_MODULES) begin
    b = (m + lcg_range(rng, 1, NUM_MODULES - 1)) % NUM_MODULES;
    walk_cmd(CTX_OP_QUARANTINE, b, r);
  end
  walk_cmd(CTX_OP_CLEAR, b, r);
endtask

task automatic test_cover_walk();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned sts;
  reg_op r;
  logic [NUM_MODULES-1:0] quar;
  int cs;
  int tgt;
  int k;
  int b;
  int requar_at;
  int n_commits;
  int n_swaps;
  int n_flips;
  int n_flips_loading;  // into staging in LOADING
  int n_flips_copy;  // into staging or the target's bank, crossings j + 2 .. j + 6 of a SWAP at j
  int draw;
  bit long_orbit;
  bit clear_in_check;
  bit keep_active;
  bit poison;
  int n_poison;
  int sw_m;
  int w;
  int bit_idx;
  set_fc_rates(1.0, 0.0, 0.0, 0.02);  // crossings the walk does not steer: no strobe
  set_state('0, '0);
  walk_quar  = '0;
  long_orbit = 0;
  orbit_setup(16);
  tgt = 0;
  requar_at = -1;
  clear_in_check = 0;
  keep_active = 0;
  poison = 0;
  n_poison = 0;
  n_commits = 0;
  n_swaps = 0;
  n_flips = 0;
  n_flips_loading = 0;
  n_flips_copy = 0;
  for (int i = 0; i < run_len; i++) begin
    run_to(xing + 1, 2);
    sts = trl_model_ctx_status_at(xing - 1);
    cs  = st_of(sts);
    if (cs != int'(CS_IDLE)) tgt = int'((sts >> CTXS_TARGET_LSB) & 15);
    if (cs == int'(CS_LOADING)) walk_swap_j = -1;
    // SWAP..RETURN first seen (an action may have taken more than a crossing): j from the model
    if (cs >= int'(CS_SWAP) && walk_swap_j < 0) begin
      walk_swap_j = trl_model_last_swap(sw_m);
      walk_quar[tgt] = 1'b0;  // released at the SWAP
      n_swaps++;
      requar_at = (!keep_active && lcg_range(rng, 0, 1) == 0) ? walk_swap_j + lcg_range(rng, 1, 4) :
          -1;
      poison = !keep_active && lcg_range(rng, 0, 7) == 0;
    end
    // a double-bit flip into staging in SWAP: POISON_SWAPPED, the target quarantined, the
    // poisoned word copied into its own bank (cleared before it is released again)
    if (poison && cs == int'(CS_SWAP)) begin
      if (trace_reg) $display("WALK crossing %0d: double flip into staging", xing);
      bank_flip(STAGING_BANK, lcg_range(rng, 0, CTX_IMAGE_WORDS - 1), CODEWORD_BITS'(3));
      walk_quar[tgt] = 1'b1;
      walk_dirty[tgt] = 1'b1;
      poison = 0;
      n_poison++;
    end
    if (cs == int'(CS_ARMED) && walk_prev_state != int'(CS_ARMED)) walk_armed_since = xing - 1;
    if (cs != int'(CS_ARMED)) walk_armed_since = -1;
    walk_prev_state = cs;
    walk_steer(xing + 1, sts, long_orbit);
    // single-bit flips: corrected frames in every state (own banks, staging now and then)
    b = (lcg_range(rng, 0, 7) == 0) ? STAGING_BANK : lcg_range(rng, 0, NUM_MODULES - 1);
    // into staging in LOADING too (a staging load in the next cycle may lose the flipped word to
    // the pending write-back, Test access) and around the COPY (the copy checks allow upsets)
    if (b >= 0 && lcg_range(rng, 0, 1) == 0) begin
      w = lcg_range(rng, 0, CTX_IMAGE_WORDS - 1);
      bit_idx = lcg_range(rng, 0, CODEWORD_BITS - 1);
      if (trace_reg)
        $display(
            "WALK crossing %0d phase %0d: flip bank %0d word %0d bit %0d, state %s",
            xing,
            phase,
            b,
            w,
            bit_idx,
            state_name(
                cs
            )
        );
      bank_flip(b, w, CODEWORD_BITS'(1) << bit_idx);
      n_flips++;
      if (cs == int'(CS_LOADING) && b == STAGING_BANK) n_flips_loading++;
      if (walk_swap_j >= 0 && xing - walk_swap_j >= 2 && xing - walk_swap_j <= 6 &&
          (b == STAGING_BANK || b == tgt))
        n_flips_copy++;
    end
    if (reg_q.size() != 0 || reg_cur != null) continue;
    draw = lcg_range(rng, 0, 99);
    case (cs)
      CS_IDLE: begin
        if (draw < 12) begin  // control registers between commits
          case (lcg_range(
              rng, 0, 3
          ))
            0: reg_write(REG_CTRL, lcg_range(rng, 0, 1), 0);
            1: reg_write(REG_TEST_PATTERN, (lcg_range(rng, 0, 1) == 0) ? 0 : lcg_next(rng), 0);
            2: begin
              long_orbit = !long_orbit;
              reg_write(REG_ORBIT_LEN, long_orbit ? lcg_range(rng, CREG_ORBIT_SHORT + 1, 4095
                        ) : lcg_range(rng, 16, WALK_ORBIT_SHORT_MAX), 0);
            end
            default:
            if (xing > walk_train_until + 1) begin
              // TRAIN_LEN 0 a third of the time: LINK_RESET with no training
              walk_train_len = (lcg_range(rng, 0, 2) == 0) ? 0 :
                  lcg_range(rng, 1, WALK_TRAIN_LEN_MAX);
              reg_write(REG_TRAIN_LEN, walk_train_len, 0);
            end
          endcase
        end else if (draw < 20 && !sts[CTXS_CLEAR_BUSY]) begin
          // quarantine profile for the next commit: none, all, or some (module-state backdoor,
          // commit FSM IDLE)
          case (lcg_range(
              rng, 0, 2
          ))
            0: quar = '0;
            1: quar = '1;
            default: quar = random_mask(50);
          endcase
          run_xings(1);  // a command requested on phase 9 shows one step later
          if (st_of(trl_model_ctx_status_at(xing - 1)) == int'(CS_IDLE)) begin
            quar = quar | walk_dirty;
            set_state(quar, '0);
            walk_quar = quar;
          end
        end else if (draw < 30) begin
          walk_cmd(CTX_OP_CLEAR, (lcg_range(rng, 0, 1) == 0) ? NUM_MODULES : walk_clear_bank(-1),
                   r);
        end else if (draw < 55) begin
          tgt = lcg_range(rng, 0, NUM_MODULES - 1);
          walk_cmd(CTX_OP_STAGE, tgt, r);
          // half the commits with every module active keep them so (no quarantine, clear, poison)
          keep_active = walk_quar == '0 && lcg_range(rng, 0, 1) == 0;
          clear_in_check = !keep_active && lcg_range(rng, 0, 2) == 0;
        end
      end
      CS_LOADING: begin
        if (draw < 8) walk_cmd(CTX_OP_CLEAR, (draw < 4) ? NUM_MODULES : walk_clear_bank(tgt), r);
        else if (draw < 10) walk_cmd(CTX_OP_ABORT, 0, r);
        else if (draw < 30 && result_of(sts) >= 'h10 && result_of(sts) <= 'h12)
          walk_cmd(CTX_OP_STAGE, tgt, r);  // the check failed: a new image
        else if (draw < 35 && clear_in_check && walk_clear_bank(tgt) == NUM_MODULES)
          walk_cmd(CTX_OP_QUARANTINE, (tgt + lcg_range(rng, 1, NUM_MODULES - 1)) % NUM_MODULES, r);
        else if (draw < 50 && !sts[CTXS_CLEAR_BUSY] && !sts[CTXS_CRC_WRITTEN]) begin
          make_image(32'h5000 + n_commits, -1, img);
          stage_fill(img, 0);
        end else if (draw < 70 && !sts[CTXS_CLEAR_BUSY] && sts[CTXS_CRC_WRITTEN]) begin
          walk_cmd(CTX_OP_COMMIT, tgt, r);
          if (r.model_err == 0) walk_commit_k = step_of(r);
          n_commits++;
          b = walk_clear_bank(tgt);
          if (r.model_err == 0 && clear_in_check && b < NUM_MODULES) begin
            // a module clear busy in CHECKING: COMMIT needs no clear busy, so it follows it
            k = step_of(r);
            ctx_cmd_at(k + 1, 2, CTX_OP_CLEAR, b, -1, r);
          end
        end
      end
      CS_CHECKING, CS_ARMED: begin
        if (keep_active) begin
          if (draw < 2) walk_cmd(CTX_OP_ABORT, 0, r);
        end else if (draw < 10) walk_clear_other(tgt);
        else if (draw < 25 && long_orbit && cs == int'(CS_ARMED) && !sts[CTXS_CLEAR_BUSY]) begin
          // a module clear, then a BCR boundary: the SWAP while the clear is busy
          walk_clear_other(tgt);
          walk_armed_since = xing - WALK_ARMED_BCR;
        end else if (draw < 27) walk_cmd(CTX_OP_ABORT, 0, r);
        else if (draw < 29) walk_cmd(CTX_OP_QUARANTINE, tgt, r);
      end
      default: begin  // SWAP, COPY, RETURN
        if (requar_at >= 0 && xing >= requar_at) begin
          walk_cmd(CTX_OP_QUARANTINE, tgt, r);
          requar_at = -1;
        end else if (!keep_active && draw < 25) walk_clear_other(tgt);
        else if (!keep_active && draw < 30)
          walk_cmd(CTX_OP_QUARANTINE, lcg_range(rng, 0, NUM_MODULES - 1), r);
      end
    endcase
  end
  $display(
      "FIGURE cover_walk: %0d commits, %0d swaps (%0d with a poisoned staging word), %0d flips over %0d crossings (%0d into staging in LOADING, %0d into staging or the target around the COPY)",
      n_commits, n_swaps, n_poison, n_flips, run_len, n_flips_loading, n_flips_copy);
endtask

task automatic run_cover_test(input string name);
  /*verilator no_inline_task*/
  mod_state_by_model = 1;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  ctx_start(-1);
  if (name == "cover_walk") test_cover_walk();
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
