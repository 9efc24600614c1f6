// Context store checker, bound to trl_ctx: commit states in order, clears that leave nothing,
// stream views that show only the bank the commit target allows, and refusal and result codes.
// Written from the specification (Context store operations, Streams and selects, Refusals).
module trl_ctx_checker
  import trl_pkg::*;
(
    input logic                                                          clk_i,
    input logic                                                          rst_ni,
    // timing
    input logic                                                          locked_i,
    input logic [       PHASE_BITS-1:0]                                  phase_i,
    input logic                                                          xing_start_i,
    input logic                                                          bc_zero_next_i,
    // stream
    input logic [         ROW_BITS-1:0]                                  row_i,
    input logic [      NUM_MODULES-1:0]                                  l1_sel_i,
    input logic [      NUM_MODULES-1:0]                                  l2_sel_i,
    input logic [      NUM_MODULES-1:0][   DATA_BITS-1:0]                l1_word_i,
    input logic [      NUM_MODULES-1:0][   DATA_BITS-1:0]                l1_param_i,
    input logic [      NUM_MODULES-1:0][             1:0]                l1_corr_i,
    input logic [      NUM_MODULES-1:0][             1:0]                l1_uncorr_i,
    input logic [      NUM_MODULES-1:0][CTX_L2_WORDS-1:0][DATA_BITS-1:0] l2_word_i,
    input logic [      NUM_MODULES-1:0][   DATA_BITS-1:0]                l2_param_i,
    input logic [      NUM_MODULES-1:0][  CTX_L2_WORDS:0]                l2_corr_i,
    input logic [      NUM_MODULES-1:0][  CTX_L2_WORDS:0]                l2_uncorr_i,
    // health
    input logic                                                          commit_err_i,
    input logic [                  7:0]                                  commit_code_i,
    input logic                                                          wdog_trip_i,
    input logic [     WDOG_ID_BITS-1:0]                                  wdog_fsm_i,
    input logic                                                          ctx_ready_i,
    // register bus (Test access: u_i2c.reg_bus)
    input logic                                                          req_valid_i,
    input logic                                                          req_write_i,
    input logic [    REG_ADDR_BITS-1:0]                                  req_addr_i,
    input logic [        DATA_BITS-1:0]                                  req_wdata_i,
    input logic                                                          rsp_valid_i,
    input logic                                                          rsp_ok_i,
    input logic [                  7:0]                                  rsp_err_i,
    input logic [        DATA_BITS-1:0]                                  rsp_rdata_i,
    // triplicated state, three copies each (Test access)
    input logic [COMMIT_STATE_BITS-1:0]                                  state_c0_i,
    input logic [COMMIT_STATE_BITS-1:0]                                  state_c1_i,
    input logic [COMMIT_STATE_BITS-1:0]                                  state_c2_i,
    input logic [    MODULE_IDX_BITS:0]                                  target_c0_i,
    input logic [    MODULE_IDX_BITS:0]                                  target_c1_i,
    input logic [    MODULE_IDX_BITS:0]                                  target_c2_i,
    input logic [      NUM_MODULES-1:0]                                  quar_c0_i,
    input logic [      NUM_MODULES-1:0]                                  quar_c1_i,
    input logic [      NUM_MODULES-1:0]                                  quar_c2_i
);
  // Bank codewords and the clear FSM state are read by their Test access names below:
  // trl_ctx.g_bank[b].u_bank.mem_q[18 r + w] and trl_ctx.u_clear.u_state.copy_q[i].

  localparam int unsigned LAST_PHASE = CYCLES_PER_XING - 1;
  localparam int unsigned CHECK_CYCLES = 2 * CYCLES_PER_XING;  // COMMIT at step k, result at k + 2
  localparam int unsigned SWAP_TO_IDLE_CYCLES = 16 * CYCLES_PER_XING;
  localparam int unsigned RUN_BITS = 16;
  localparam int unsigned CNT_BITS_X = 8;  // crossing counters of the uncertainty windows
  localparam int unsigned CLEAR_WAIT_XINGS = 4;  // module clear: s >= u + 4 (frame u has left S4)
  localparam int unsigned CLEAR_UNSURE_XINGS = 8;  // module clear: 6 crossings + the 10 rows + margin
  localparam int unsigned STAGE_UNSURE_XINGS = 3;
  localparam int unsigned FORCE_UNSURE_XINGS = 40;
  localparam int unsigned RESULT_GUARD_CYCLES = 40;  // reads this close to a result event are skipped
  localparam logic [7:0] RESULT_UNKNOWN_MARK = 8'hFF;
  localparam logic [REG_ADDR_BITS-1:0] REG_CTX_RSVD = 16'h008C;
  localparam logic [REG_ADDR_BITS-1:0] CTX_SPACE_END = 16'h8000;
  localparam int unsigned WIN_BANK_SHIFT = 10;  // 0x400 per bank window
  localparam int unsigned STAGE_WIN_BANK = 15;  // 0x7C00 = 0x4000 + 0x400 * 15

  // ---------------------------------------------------------------- SECDED (Context bank and image)
  typedef logic [CHECK_BITS-1:0][DATA_BITS-1:0] check_masks_t;

  function automatic check_masks_t make_masks();
    check_masks_t masks;
    masks = '0;
    for (int i = 0; i < DATA_BITS; i++) begin
      for (int j = 0; j < CHECK_BITS; j++) masks[j][i] = SECDED_COLUMN[i][j];
    end
    return masks;
  endfunction

  localparam check_masks_t CHECK_MASK = make_masks();

  typedef struct packed {
    logic uncorr;
    logic corr;
    logic [DATA_BITS-1:0] data;
  } dec_t;

  function automatic logic [CHECK_BITS-1:0] check_of(input logic [DATA_BITS-1:0] data);
    logic [CHECK_BITS-1:0] c;
    for (int j = 0; j < CHECK_BITS; j++) c[j] = ^(data & CHECK_MASK[j]);
    return c;
  endfunction

  function automatic dec_t decode(input logic [CODEWORD_BITS-1:0] cw);
    dec_t res;
    logic [CHECK_BITS-1:0] syn;
    res.data = cw[DATA_BITS-1:0];
    res.corr = 1'b0;
    res.uncorr = 1'b0;
    syn = cw[CODEWORD_BITS-1:DATA_BITS] ^ check_of(cw[DATA_BITS-1:0]);
    if (syn != '0) begin
      if ($onehot(syn)) begin
        res.corr = 1'b1;  // check-bit error, data correct
      end else begin
        res.uncorr = 1'b1;
        for (int i = 0; i < DATA_BITS; i++) begin
          if (SECDED_COLUMN[i] == syn) begin
            res.data[i] = ~res.data[i];
            res.corr = 1'b1;
            res.uncorr = 1'b0;
          end
        end
      end
    end
    return res;
  endfunction

  // The copy: corrected data re-encoded, the raw codeword where uncorrectable.
  function automatic logic [CODEWORD_BITS-1:0] copy_of(input logic [CODEWORD_BITS-1:0] cw);
    dec_t d;
    d = decode(cw);
    if (d.uncorr) return cw;
    return {check_of(d.data), d.data};
  endfunction

  function automatic logic [COMMIT_STATE_BITS-1:0] vote3s(input logic [COMMIT_STATE_BITS-1:0] a,
                                                          input logic [COMMIT_STATE_BITS-1:0] b,
                                                          input logic [COMMIT_STATE_BITS-1:0] c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // ---------------------------------------------------------------- settle, phase, voted state
  logic [RUN_BITS-1:0] up_cnt_q;  // cycles since reset, saturating
  logic settled;  // locked for a few cycles after the post-reset clear
  logic flags_on;
  logic [COMMIT_STATE_BITS-1:0] st;
  logic st_forced;  // copies differ: a backdoor write (or upset) this cycle
  logic [MODULE_IDX_BITS:0] tgt;
  logic [NUM_MODULES-1:0] quar;
  logic [2:0] ready_sr_q;

  assign st = vote3s(state_c0_i, state_c1_i, state_c2_i);
  assign st_forced = (state_c0_i != state_c1_i) || (state_c0_i != state_c2_i);
  assign tgt = (target_c0_i & target_c1_i) | (target_c0_i & target_c2_i) |
      (target_c1_i & target_c2_i);
  assign quar = (quar_c0_i & quar_c1_i) | (quar_c0_i & quar_c2_i) | (quar_c1_i & quar_c2_i);

  // A forced phase (Phase restart): its cycle and the next show no stream rule; the lock drops
  // after it, so the checks settle again on the new lock.
  logic forced;
  logic restart;
  trl_sva_restart #(
      .WINDOW(1)
  ) u_restart (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .forced_o (forced),
      .restart_o(restart)
  );

  logic [3:0] locked_sr_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_sr_q <= '0;
      ready_sr_q  <= '0;
    end else begin
      locked_sr_q <= {locked_sr_q[2:0], locked_i && ctx_ready_i};
      ready_sr_q  <= {ready_sr_q[1:0], ctx_ready_i};
    end
  end
  assign settled  = &locked_sr_q && !restart;
  assign flags_on = &ready_sr_q;

  // Clear FSM copies: a disagreement is a forced state or an upset; the state is the voted one,
  // so a single-copy upset is no state change.
  logic clr_forced;
  logic [7:0] clr_state;  // voted, zero-extended: compared for change only
  assign clr_forced = (trl_ctx.u_clear.u_state.copy_q[0] != trl_ctx.u_clear.u_state.copy_q[1]) ||
      (trl_ctx.u_clear.u_state.copy_q[0] != trl_ctx.u_clear.u_state.copy_q[2]);
  assign clr_state = 8'(trl_ctx.u_clear.u_state.q_o);

  // ================================================================ stream snapshots
  // Row r is read at the end of phase r and presented on phase r + 2; a read one cycle later
  // (phase r + 1) is accepted too, as the data are the same unless the row is written between.
  typedef dec_t [CTX_WORDS-1:0] dec_row_t;
  logic [ROW_BITS-1:0] rd_row_a;  // row read this cycle, presented in two cycles
  logic [ROW_BITS-1:0] rd_row_b;  // row presented in the next cycle
  dec_row_t snap_a1_q[NUM_BANKS];
  dec_row_t snap_a2_q[NUM_BANKS];
  dec_row_t snap_b1_q[NUM_BANKS];
  logic [ROW_BITS-1:0] row_a1_q;
  logic [ROW_BITS-1:0] row_a2_q;

  assign rd_row_a = ROW_BITS'(phase_i);
  assign rd_row_b = (phase_i == 0) ? ROW_BITS'(LAST_PHASE) : ROW_BITS'(phase_i - 1'b1);

  // Decoded at the edge, once a cycle: as combinational logic every bank's decode ran on each of
  // the simulator's evaluation passes.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rd
    dec_row_t row_a_q;
    dec_row_t row_b_q;
    always_ff @(posedge clk_i) begin
      for (int w = 0; w < CTX_WORDS; w++) begin
        row_a_q[w] <= decode(trl_ctx.g_bank[b].u_bank.mem_q[CTX_WORDS*int'(rd_row_a)+w]);
        row_b_q[w] <= decode(trl_ctx.g_bank[b].u_bank.mem_q[CTX_WORDS*int'(rd_row_b)+w]);
      end
    end
    assign snap_a1_q[b] = row_a_q;
    assign snap_b1_q[b] = row_b_q;
  end

  always_ff @(posedge clk_i) begin
    snap_a2_q <= snap_a1_q;
    row_a1_q  <= rd_row_a;
    row_a2_q  <= row_a1_q;
  end

  // Staging rows found uncorrectable, per row, from the latest read.
  logic [CTX_ROWS-1:0] stg_row_bad_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stg_row_bad_q <= '0;
    end else begin
      stg_row_bad_q[rd_row_a] <= 1'b0;
      for (int w = 0; w < CTX_WORDS; w++) begin
        if (decode(trl_ctx.g_bank[STAGING_BANK].u_bank.mem_q[CTX_WORDS*int'(rd_row_a)+w]).uncorr)
          stg_row_bad_q[rd_row_a] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- no path between contexts
  logic [NUM_MODULES-1:0] names_now;
  logic [NUM_MODULES-1:0] names_q1;
  logic [NUM_MODULES-1:0] names_q2;
  logic [NUM_MODULES-1:0] l1_bad;
  logic [NUM_MODULES-1:0] l2_bad;
  logic [NUM_MODULES-1:0] l1_shows_staging;  // target reading staging while its own bank differs
  logic [NUM_MODULES-1:0] l2_shows_own;  // target without select reading its own bank, staging differs

  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      names_now[m] = tgt == {1'b1, MODULE_IDX_BITS'(m)};
    end
  end

  always_ff @(posedge clk_i) begin
    names_q1 <= names_now;
    names_q2 <= names_q1;
  end

  function automatic logic l1_match(input int m, input dec_row_t r);
    logic ok;
    ok = l1_word_i[m] == r[0].data && l1_param_i[m] == r[CTX_PARAM_WORD].data;
    if (flags_on) begin
      ok = ok && l1_corr_i[m] == {r[CTX_PARAM_WORD].corr, r[0].corr} &&
          l1_uncorr_i[m] == {r[CTX_PARAM_WORD].uncorr, r[0].uncorr};
    end
    return ok;
  endfunction

  function automatic logic l2_match(input int m, input dec_row_t r);
    logic ok;
    ok = l2_param_i[m] == r[CTX_PARAM_WORD].data;
    for (int w = 0; w < CTX_L2_WORDS; w++) ok = ok && l2_word_i[m][w] == r[1+w].data;
    if (flags_on) begin
      ok = ok && l2_corr_i[m][CTX_L2_WORDS] == r[CTX_PARAM_WORD].corr &&
          l2_uncorr_i[m][CTX_L2_WORDS] == r[CTX_PARAM_WORD].uncorr;
      for (int w = 0; w < CTX_L2_WORDS; w++) begin
        ok = ok && l2_corr_i[m][w] == r[1+w].corr && l2_uncorr_i[m][w] == r[1+w].uncorr;
      end
    end
    return ok;
  endfunction

  function automatic logic rows_differ(input dec_row_t a, input dec_row_t b);
    logic d;
    d = 1'b0;
    for (int w = 0; w < CTX_WORDS; w++) d = d || a[w].data != b[w].data;
    return d;
  endfunction

  always_comb begin
    logic stable;
    logic own_ok1;
    logic stg_ok1;
    logic own_ok2;
    logic stg_ok2;
    for (int m = 0; m < NUM_MODULES; m++) begin
      stable  = names_now[m] == names_q1[m] && names_now[m] == names_q2[m];
      own_ok1 = l1_match(m, snap_a2_q[m]) || l1_match(m, snap_b1_q[m]);
      stg_ok1 = l1_match(m, snap_a2_q[STAGING_BANK]) || l1_match(m, snap_b1_q[STAGING_BANK]);
      own_ok2 = l2_match(m, snap_a2_q[m]) || l2_match(m, snap_b1_q[m]);
      stg_ok2 = l2_match(m, snap_a2_q[STAGING_BANK]) || l2_match(m, snap_b1_q[STAGING_BANK]);
      if (!stable) begin
        l1_bad[m] = !(own_ok1 || stg_ok1);
        l2_bad[m] = !(own_ok2 || stg_ok2);
      end else begin
        l1_bad[m] = (names_now[m] && l1_sel_i[m]) ? !stg_ok1 : !own_ok1;
        l2_bad[m] = (names_now[m] && l2_sel_i[m]) ? !stg_ok2 : !own_ok2;
      end
      l1_shows_staging[m] = stable && names_now[m] && l1_sel_i[m] && stg_ok1 &&
          rows_differ(snap_a2_q[m], snap_a2_q[STAGING_BANK]);
      l2_shows_own[m] = stable && names_now[m] && !l2_sel_i[m] && own_ok2 &&
          rows_differ(snap_a2_q[m], snap_a2_q[STAGING_BANK]);
    end
  end

  a_stream_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled) row_i == row_a2_q)
  else
    $error(
        "stream row %0d on phase %0d, expected (phase - 2) mod 10 = %0d", row_i, phase_i, row_a2_q
    );

  a_view_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled) l1_bad == '0 && l2_bad == '0)
  else
    $error(
        "stream view not from the bank allowed (l1 bad %b, l2 bad %b; target %b, l1 sel %b, l2 sel %b, row %0d)",
        l1_bad,
        l2_bad,
        tgt,
        l1_sel_i,
        l2_sel_i,
        row_i
    );

  c_view_staging :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) l1_shows_staging != '0);

  c_view_own_while_target :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) l2_shows_own != '0);

  // ================================================================ register bus bookkeeping
  // Write buffer: an accepted write requested on phases 0..8 of crossing j commits at the end of
  // (j, 9) and refuses the other writes of crossing j; one requested on phase 9 commits at the
  // end of (j + 1, 9): a write of crossing j + 1 may get either answer.
  logic [RUN_BITS-1:0] xcnt_q;  // crossing number since the lock, wraps; +1 at the end of phase 0
  logic [RUN_BITS-1:0] cur_x;  // crossing of this cycle
  logic wb_valid_q;
  logic wb_p9_q;
  logic [RUN_BITS-1:0] wb_xing_q;  // crossing of the pending write
  logic rq_pend_q;
  logic rq_write_q;
  logic [REG_ADDR_BITS-1:0] rq_addr_q;
  logic [DATA_BITS-1:0] rq_data_q;
  logic [PHASE_BITS-1:0] rq_phase_q;
  logic [RUN_BITS-1:0] rq_xing_q;
  logic [1:0] rq_steps_q;  // steps still to pass before the request's command is applied
  logic rq_check_q;  // a write whose answer the checker predicts
  logic rq_post_q;  // requested on phase 0: the state after that cycle's step may be used too
  logic [15:0][7:0] rq_codes_q;  // answers allowed: [7:0] state of the request cycle, [15:8] after
  logic [6:0] rq_states_q;  // commit states seen while the request is outstanding
  logic rq_quiet_q;  // no result event while outstanding
  logic rq_after_clear_q;  // requested a crossing after the tracked clear's step, none since
  logic rq_after_cmd_q;  // no command pending, or applied this crossing or while outstanding
  logic [6:0] xst_q;  // commit states held since phase 0 of this crossing
  logic [6:0] xst_now;
  logic [RUN_BITS-1:0] apply_age_q;  // cycles since the last command was applied
  logic [RUN_BITS-1:0] clr_age_q;  // cycles since the tracked clear's step
  logic [COMMIT_STATE_BITS-1:0] rq_state_q;  // state at the request
  logic [1:0] rq_abort_q;  // 1 ABORT, 2 QUARANTINE of the target, requested in CHECKING or ARMED;
                           // 0 again for a step-cycle QUARANTINE whose step swapped
  logic rq_swap_q;  // SWAP entered while such a request was outstanding
  logic rq_due_q;  // ... requested on the cycle of a step that was to SWAP
  logic rq_locked_q;  // requested while locked: an answer after a forced value still counts
  logic cut_q;  // a forced value since the last step: a command pending now had its step cut
  logic cut_wait;  // a cut command waits for step 0 of the new lock: CTX_CMD refused
  logic sw_pend_q;  // an accepted STAGE_WIN write waiting for its step
  logic [1:0] sw_steps_q;  // steps still to pass before it is stored
  logic sw_cut_wait;  // a cut STAGE_WIN write waits for step 0: STAGE_WIN refused

  // Tracked context state: TARGET, clear busy windows, pending commands.
  logic [MODULE_IDX_BITS-1:0] target_q;  // CTX_STATUS.TARGET outside IDLE
  logic clear_sure_q;  // a clear (or staging zeroing) is certainly running
  logic [CNT_BITS_X-1:0] clear_unsure_q;  // crossing starts left in which it may be running
  logic clr_ever_q;
  logic [BANK_IDX_BITS-1:0] clr_bank_q;  // CLEAR_BANK of the last applied CLEAR
  logic [7:0] result_q;  // expected RESULT, RESULT_UNKNOWN_MARK when not known
  logic [RUN_BITS-1:0] result_age_q;  // cycles since the last result event
  logic poison_in_run_q;
  logic [1:0] commit_err_sr_q;

  // Commands accepted, waiting for their step: at most two (a phase-9 write and the next one).
  localparam int unsigned CMD_SLOTS = 2;
  logic [CMD_SLOTS-1:0] cmd_pend_q;
  logic [CMD_SLOTS-1:0][1:0] cmd_steps_q;  // applied at the end of the step cycle when 1
  logic [CMD_SLOTS-1:0][DATA_BITS-1:0] cmd_data_q;
  logic [CMD_SLOTS-1:0][1:0] cmd_abort_q;  // as rq_abort_q
  logic abort_pend;
  logic abort_held;  // ... but for one requested on a SWAP step's own cycle: its answer decides

  function automatic logic is_ctx_addr(input logic [REG_ADDR_BITS-1:0] a);
    return (a >= REG_CTX_CMD && a <= REG_CTX_RSVD + 3) || (a >= REG_CTX_WIN && a < CTX_SPACE_END);
  endfunction

  function automatic logic is_align_addr(input logic [REG_ADDR_BITS-1:0] a);
    return a >= REG_ALIGN_DELAY && a < REG_ALIGN_DELAY + 16'd64;
  endfunction

  // Answer to a write by the refusal rules, lowest code first; 0 = accepted.
  function automatic logic [7:0] ctx_write_code(
      input logic [REG_ADDR_BITS-1:0] a, input logic [DATA_BITS-1:0] d,
      input logic [COMMIT_STATE_BITS-1:0] s, input logic [MODULE_IDX_BITS-1:0] t,
      input logic [NUM_MODULES-1:0] q, input logic clear_busy, input logic write_busy,
      input logic cmd_cut, input logic stage_cut);
    logic [7:0] code;
    int unsigned op;
    int unsigned arg;
    int unsigned b;
    int unsigned w;
    logic committing;  // STATE CHECKING .. RETURN
    logic loading_open;
    code = ERR_NONE;
    op = int'(d[CTX_OP_BITS-1:0]);
    arg = int'(d[CTX_ARG_LSB+:CTX_ARG_BITS]);
    committing = s == CS_CHECKING || s == CS_ARMED || s == CS_SWAP || s == CS_COPY ||
        s == CS_RETURN;
    loading_open = s == CS_LOADING && !clear_busy;
    if (a[1:0] != 2'b00) begin
      code = ERR_RESERVED_ADDR;
    end else if (is_align_addr(a)) begin
      b = int'(a[7:2]) - int'(REG_ALIGN_DELAY[7:2]);
      if (b >= NUM_MODULES) code = ERR_RESERVED_ADDR;
      else if (!q[b] || ((s == CS_CHECKING || s == CS_ARMED) && int'(t) == b))
        code = ERR_ALIGN_ACTIVE;
    end else if (a == REG_CTX_CMD) begin
      case (op)
        int'(CTX_OP_STAGE):
        if (!(arg < NUM_MODULES && (s == CS_IDLE || s == CS_LOADING) && !clear_busy))
          code = ERR_CMD_REFUSED;
        int'(CTX_OP_COMMIT):
        if (!(s == CS_LOADING && arg == int'(t) && !clear_busy)) code = ERR_CMD_REFUSED;
        int'(CTX_OP_ABORT):
        if (!(s == CS_LOADING || s == CS_CHECKING || s == CS_ARMED)) code = ERR_CMD_REFUSED;
        int'(CTX_OP_QUARANTINE): if (!(arg < NUM_MODULES)) code = ERR_CMD_REFUSED;
        int'(CTX_OP_CLEAR): begin
          if (arg == STAGING_BANK) begin
            if (!((s == CS_IDLE || s == CS_LOADING) && !clear_busy)) code = ERR_CMD_REFUSED;
          end else if (arg < NUM_MODULES) begin
            if (!(q[arg] && !(committing && int'(t) == arg) && !clear_busy)) code = ERR_CMD_REFUSED;
          end else begin
            code = ERR_CMD_REFUSED;
          end
        end
        default: code = ERR_CMD_REFUSED;
      endcase
      if (cmd_cut) code = ERR_CMD_REFUSED;  // Phase restart, cut work
    end else if (a == REG_CTX_STATUS) begin
      code = ERR_READ_ONLY;
    end else if (a == REG_STAGE_CRC) begin
      if (!loading_open) code = ERR_STAGE_CLOSED;
    end else if (a == REG_CTX_RSVD) begin
      code = ERR_RESERVED_ADDR;
    end else begin
      b = int'(a[13:WIN_BANK_SHIFT]);  // 0x4000 .. 0x7FFF
      w = int'(a[WIN_BANK_SHIFT-1:2]);
      if (w >= CTX_IMAGE_WORDS) code = ERR_RESERVED_ADDR;
      else if (b < NUM_MODULES) code = ERR_BANK_ACTIVE;
      else if (b == STAGE_WIN_BANK)
        code = (loading_open && !stage_cut) ? ERR_NONE : ERR_STAGE_CLOSED;
      else code = ERR_RESERVED_ADDR;
    end
    if (write_busy && (code == ERR_NONE || code > ERR_WRITE_BUSY)) code = ERR_WRITE_BUSY;
    return code;
  endfunction

  logic req_wr;
  logic req_checked;
  logic clear_maybe;
  logic wb_sure;
  logic wb_maybe;
  logic [NUM_MODULES-1:0] quar_q1;
  logic [7:0][7:0] codes_now;
  logic [7:0][7:0] codes_post;
  logic [7:0] answer;
  logic answer_ok;  // the write answer is one of those allowed
  logic sts_rsp;  // CTX_STATUS read answered this cycle
  logic [DATA_BITS-1:0] sts;
  logic step_now;  // this cycle ends with a step
  logic rsp_cmd;  // an accepted CTX_CMD answered this cycle
  logic rsp_apply;  // ... whose step is this cycle or has passed already
  logic rsp_stage;  // an accepted STAGE_WIN write answered this cycle
  logic [CMD_SLOTS:0] cmd_apply;  // applied at the end of this cycle: queue entries, the answer
  logic [CMD_SLOTS:0][DATA_BITS-1:0] cmd_apply_data;
  logic [CMD_SLOTS:0][1:0] cmd_apply_abort;
  logic [MODULE_IDX_BITS-1:0] req_arg;
  logic [1:0] req_abort;
  logic [DATA_BITS-1:0] applied_data;  // the command applied at the end of this cycle

  assign req_wr = req_valid_i && req_write_i;
  assign req_checked = req_wr && settled && (is_ctx_addr(req_addr_i) || is_align_addr(req_addr_i));
  assign clear_maybe = clear_sure_q || clear_unsure_q != '0;
  assign step_now = xing_start_i && locked_i;
  // a command whose step a forced value cut is applied at step 0 of the new lock; a CTX_CMD
  // requested before that step's cycle is refused (on that cycle it sees the command applied)
  assign cut_wait = cut_q && cmd_pend_q != '0 && !step_now;
  assign sw_cut_wait = cut_q && sw_pend_q && !step_now;  // likewise for STAGE_WIN
  assign cur_x = step_now ? xcnt_q + 1'b1 : xcnt_q;
  assign wb_sure = wb_valid_q && !wb_p9_q && wb_xing_q == cur_x;
  assign wb_maybe = wb_sure || (wb_valid_q && wb_p9_q && wb_xing_q + 1'b1 == cur_x);

  always_ff @(posedge clk_i) quar_q1 <= quar;

  // The state a command leaves at its step (before the FSM's own transition).
  typedef struct packed {
    logic [COMMIT_STATE_BITS-1:0] s;
    logic [MODULE_IDX_BITS-1:0]   t;
    logic [NUM_MODULES-1:0]       q;
    logic                         cb;
  } ctx_view_t;

  function automatic ctx_view_t with_cmd(input ctx_view_t v, input logic [DATA_BITS-1:0] d);
    ctx_view_t   r;
    int unsigned arg;
    r   = v;
    arg = int'(d[CTX_ARG_LSB+:CTX_ARG_BITS]);
    case (d[CTX_OP_BITS-1:0])
      CTX_OP_STAGE: begin
        r.s  = CS_LOADING;
        r.t  = MODULE_IDX_BITS'(arg);
        r.cb = 1'b1;
      end
      CTX_OP_COMMIT: r.s = CS_CHECKING;
      CTX_OP_ABORT: r.s = (v.s == CS_LOADING) ? CS_IDLE : CS_LOADING;
      CTX_OP_QUARANTINE: begin
        if (arg < NUM_MODULES) r.q[arg] = 1'b1;
        if ((v.s == CS_CHECKING || v.s == CS_ARMED) && int'(v.t) == arg) r.s = CS_LOADING;
      end
      CTX_OP_CLEAR: r.cb = 1'b1;
      default: ;
    endcase
    return r;
  endfunction

  // Allowed answers: clear busy known or not, write buffer known or not, module state of this or
  // the previous cycle. A request on phase 0 of crossing k + 1 is checked with the command of
  // step k applied (the edge ending that cycle).
  logic cmd_now;
  assign cmd_now = step_now && cmd_apply[CMD_SLOTS-1:0] != '0;

  always_comb begin
    ctx_view_t v;
    for (int i = 0; i < 8; i++) begin
      v = '{st, target_q, i[0] ? quar_q1 : quar, i[1] ? clear_maybe : clear_sure_q};
      if (cmd_now) v = with_cmd(v, applied_data);
      codes_now[i] = ctx_write_code(req_addr_i, req_wdata_i, v.s, v.t, v.q, v.cb,
                                    i[2] ? wb_maybe : wb_sure, cut_wait, sw_cut_wait);
    end
  end

  // Whether it also sees the FSM's own transition of step k is not specified: the answers by
  // the state one cycle later are allowed as well.
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      codes_post[i] = ctx_write_code(
        rq_addr_q,
        rq_data_q,
        st,
        target_q,
        i[0] ? quar_q1 : quar,
        i[1] ? clear_maybe : clear_sure_q,
        i[2] ? wb_maybe : wb_sure,
        cut_wait,
        sw_cut_wait
      );
    end
  end

  always_comb begin
    answer = rsp_ok_i ? ERR_NONE : rsp_err_i;
    answer_ok = 1'b0;
    for (int i = 0; i < 16; i++) if (rq_codes_q[i] == answer) answer_ok = 1'b1;
  end

  assign sts_rsp = rsp_valid_i && rq_pend_q && !rq_write_q && rq_addr_q == REG_CTX_STATUS;
  assign xst_now = (step_now ? 7'd0 : xst_q) | (7'(1) << st);
  assign sts = rsp_rdata_i;

  assign req_arg = MODULE_IDX_BITS'(req_wdata_i[CTX_ARG_LSB+:CTX_ARG_BITS]);
  always_comb begin
    req_abort = 2'd0;
    if (req_wr && req_addr_i == REG_CTX_CMD && (st == CS_CHECKING || st == CS_ARMED)) begin
      if (req_wdata_i[CTX_OP_BITS-1:0] == CTX_OP_ABORT) req_abort = 2'd1;
      else if (req_wdata_i[CTX_OP_BITS-1:0] == CTX_OP_QUARANTINE &&
               req_wdata_i[CTX_ARG_LSB+:CTX_ARG_BITS] == CTX_ARG_BITS'(target_q))
        req_abort = 2'd2;
    end
  end

  assign rsp_cmd = rsp_valid_i && rq_pend_q && rq_write_q && rsp_ok_i && rq_locked_q &&
      rq_addr_q == REG_CTX_CMD;
  assign rsp_apply = rsp_cmd && (rq_steps_q == 2'd0 || (step_now && rq_steps_q == 2'd1));
  assign rsp_stage = rsp_valid_i && rq_pend_q && rq_write_q && rsp_ok_i && rq_locked_q &&
      rq_addr_q >= REG_STAGE_WIN && rq_addr_q < REG_STAGE_WIN + REG_ADDR_BITS'(4 * CTX_IMAGE_WORDS);

  always_comb begin
    for (int i = 0; i < CMD_SLOTS; i++) begin
      cmd_apply[i] = cmd_pend_q[i] && step_now && cmd_steps_q[i] == 2'd1;
      cmd_apply_data[i] = cmd_data_q[i];
      cmd_apply_abort[i] = cmd_abort_q[i];
    end
    cmd_apply[CMD_SLOTS] = rsp_apply;
    cmd_apply_data[CMD_SLOTS] = rq_data_q;
    cmd_apply_abort[CMD_SLOTS] = rq_abort_q;
  end

  always_comb begin
    abort_pend = rq_pend_q && rq_abort_q != 2'd0;
    abort_held = rq_pend_q && !rq_due_q && rq_abort_q != 2'd0;
    for (int i = 0; i < CMD_SLOTS; i++) begin
      if (cmd_pend_q[i] && cmd_abort_q[i] != 2'd0) begin
        abort_pend = 1'b1;
        abort_held = 1'b1;
      end
    end
  end
  // ================================================================ commit state runs
  logic [COMMIT_STATE_BITS-1:0] st_q;
  logic [RUN_BITS-1:0] run_q;  // cycles the previous state had lasted, including the last
  logic [RUN_BITS-1:0] run_len;  // of the present state, this cycle included
  logic st_enter;  // the state changed into this cycle
  logic st_enter_fsm;  // ... by the FSM (copies agree)
  logic tainted_q;  // a forced state in this run: sequence checks off until IDLE or LOADING
  logic checking_legit_q;  // the present CHECKING run was entered from LOADING by the FSM
  logic stg_bad_run_q;  // an uncorrectable staging row seen since CHECKING
  logic step_q;  // the previous cycle ended with a step
  logic bc_zero_q;  // bc_zero_next of that step
  logic [RUN_BITS-1:0] swap_run_q;  // cycles in SWAP .. RETURN
  logic swap_due;  // must_swap but for a request on this cycle
  logic must_swap;
  logic abort_applied_q;  // an ABORT-like command was applied at the previous edge
  logic wdog_recent_q;
  logic run_rs_q;  // a phase restart in the previous cycle's run: its length in cycles is open

  logic enter_fsm;  // entered by the FSM, sequence checks on
  assign st_enter = st != st_q;
  assign st_enter_fsm = st_enter && !st_forced;
  assign enter_fsm = st_enter_fsm && !tainted_q;
  assign run_len = st_enter ? RUN_BITS'(1) : (run_q == '1) ? run_q : run_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_q <= CS_IDLE;
      run_q <= '0;
      run_rs_q <= 1'b0;
      tainted_q <= 1'b0;
      checking_legit_q <= 1'b0;
      stg_bad_run_q <= 1'b0;
      step_q <= 1'b0;
      bc_zero_q <= 1'b0;
      swap_run_q <= '0;
      abort_applied_q <= 1'b0;
      wdog_recent_q <= 1'b0;
    end else begin
      st_q <= st;
      run_q <= run_len;
      run_rs_q <= forced || (run_rs_q && !st_enter);
      step_q <= step_now;
      bc_zero_q <= bc_zero_next_i;
      abort_applied_q <= 1'b0;
      for (int i = 0; i <= CMD_SLOTS; i++) begin
        if (cmd_apply[i] && cmd_apply_abort[i] != 2'd0) abort_applied_q <= 1'b1;
      end
      wdog_recent_q <= wdog_trip_i;
      if (st_forced) tainted_q <= 1'b1;
      else if (st_enter && (st == CS_IDLE || st == CS_LOADING)) tainted_q <= 1'b0;
      if (st_enter) checking_legit_q <= st == CS_CHECKING && st_q == CS_LOADING && !st_forced;
      if (st_enter && st == CS_CHECKING) stg_bad_run_q <= 1'b0;
      else if (stg_row_bad_q != '0) stg_bad_run_q <= 1'b1;
      // locked cycles only: no step while unlocked after a phase restart
      if (st == CS_SWAP || st == CS_COPY || st == CS_RETURN) swap_run_q <= swap_run_q + RUN_BITS'(locked_i);
      else swap_run_q <= '0;
    end
  end

  // ARMED at a step with BC = 0, at least one crossing after ARMED began (j >= k + 3), nothing
  // that aborts it: the step must SWAP. An ABORT or QUARANTINE of the target requested on the
  // step's own cycle may be checked before the FSM's transition and block it, or after it; its
  // answer decides which (a_no_swap_while_answered, a_swap_if_refused), so a_no_swap_after_abort
  // leaves it out.
  assign swap_due = st == CS_ARMED && step_now && bc_zero_next_i && run_len >= RUN_BITS'(CYCLES_PER_XING) &&
      !abort_pend && !stg_bad_run_q && stg_row_bad_q == '0 && !tainted_q &&
      !st_forced;
  assign must_swap = swap_due && req_abort == 2'd0;


  a_swap_from_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      enter_fsm && st == CS_SWAP |-> st_q == CS_ARMED && step_q && bc_zero_q &&
          run_q >= RUN_BITS'(CYCLES_PER_XING))
  else
    $error(
        "SWAP entered from state %0d after %0d cycles (step %0d, BC = 0 %0d)",
        st_q,
        run_q,
        step_q,
        bc_zero_q
    );

  a_armed_from_checking :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      enter_fsm && st == CS_ARMED |-> st_q == CS_CHECKING && checking_legit_q &&
          (run_q == RUN_BITS'(CHECK_CYCLES) || run_rs_q) && step_q)
  else
    $error(
        "ARMED entered from state %0d after %0d cycles (a full pass is %0d, CHECKING from LOADING %0d)",
        st_q,
        run_q,
        CHECK_CYCLES,
        checking_legit_q
    );

  a_checking_from_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      enter_fsm && st == CS_CHECKING |-> st_q == CS_LOADING && step_q)
  else $error("CHECKING entered from state %0d (step %0d)", st_q, step_q);

  a_copy_return_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      enter_fsm && (st == CS_COPY || st == CS_RETURN) |->
          (st == CS_COPY ? st_q == CS_SWAP : st_q == CS_COPY))
  else $error("state %0d entered from %0d", st, st_q);

  a_must_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled) must_swap |=> st == CS_SWAP)
  else $error("ARMED at a step with BC = 0 and nothing pending did not SWAP (state %0d)", st);

  a_no_swap_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      st_enter && st == CS_SWAP |-> !abort_held && !abort_applied_q)
  else $error("SWAP entered with an ABORT or QUARANTINE of the target accepted before its step");

  a_abort_to_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      abort_applied_q && !tainted_q && !st_forced |-> st == CS_LOADING)
  else $error("ABORT or QUARANTINE of the target accepted in CHECKING or ARMED left state %0d", st);

  a_idle_within_16 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      !tainted_q |-> swap_run_q <= RUN_BITS'(SWAP_TO_IDLE_CYCLES))
  else $error("SWAP .. RETURN lasted more than 16 crossings");

  c_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) enter_fsm && st == CS_SWAP);
  c_armed :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) enter_fsm && st == CS_ARMED);
  c_checking :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) enter_fsm && st == CS_CHECKING);
  c_copy_return :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) enter_fsm && st == CS_RETURN);
  c_must_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) must_swap);
  c_abort_on_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) swap_due && req_abort != 2'd0);
  c_abort_before_boundary :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      st == CS_ARMED && step_now && bc_zero_next_i && abort_pend);
  c_abort_applied :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) abort_applied_q);
  c_idle_after_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      enter_fsm && st == CS_IDLE && st_q == CS_RETURN);

  // ================================================================ clears
  // The tracked clear is the last applied CLEAR: every row of its bank has been seen zero since
  // the step when CLEAR_DONE reads 1, and the bank is zero when the clear FSM returns to the
  // state it left at the step. A row counts as zero with at most one word of at most two bits
  // set: a test's flip may land in a row right after the clear wrote it (the stale image has
  // every word non-zero).
  logic clr_trk_q;  // tracking, until CLEAR_DONE is seen
  logic clr_step_q;  // the step of the tracked clear has passed
  logic [CTX_ROWS-1:0] clr_rows_q;  // rows of its bank seen zero since the step
  logic clr_zero_once_q;
  logic [7:0] clr_pre_q;  // clear FSM state at the step
  logic [7:0] clr_state_step_q;  // clear FSM state in the cycle of the last step
  logic clr_departed_q;
  logic clr_fsm_seen_q;  // its first return checked (later ones are other zeroings)
  logic clr_back;
  logic [NUM_BANKS-1:0] zero_en;
  logic [NUM_BANKS-1:0] zero_now;
  logic [NUM_BANKS-1:0][CTX_ROWS-1:0] row_zero;
  logic stg_trk_q;  // STAGE zeroing: staging all zero by phase 1 of crossing k + 2
  logic [CTX_ROWS-1:0] stg_rows_q;
  logic stg_zero_once_q;
  logic [1:0] stg_xings_q;
  logic stg_due;
  logic clr_cmd_apply;
  logic stage_cmd_apply;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_zero
    logic [CTX_ROWS-1:0] rz;
    always_comb begin
      int n_set;
      logic [CODEWORD_BITS-1:0] cw;
      n_set = 0;
      cw = '0;
      for (int r = 0; r < CTX_ROWS; r++) begin
        rz[r] = 1'b0;
        if (zero_en[b]) begin
          n_set = 0;
          rz[r] = 1'b1;
          for (int w = 0; w < CTX_WORDS; w++) begin
            cw = trl_ctx.g_bank[b].u_bank.mem_q[CTX_WORDS*r+w];
            if (cw != '0) begin
              n_set++;
              if ($countones(cw) > 2) rz[r] = 1'b0;
            end
          end
          if (n_set > 1) rz[r] = 1'b0;
        end
      end
    end
    assign row_zero[b] = rz;
    assign zero_now[b] = &rz;
  end

  always_comb begin
    zero_en = '0;
    if (clr_trk_q) zero_en[clr_bank_q] = 1'b1;
    if (clr_cmd_apply) zero_en[applied_data[CTX_ARG_LSB+:BANK_IDX_BITS]] = 1'b1;
    if (stg_trk_q || st == CS_RETURN || st_q == CS_RETURN) zero_en[STAGING_BANK] = 1'b1;
  end

  always_comb begin
    applied_data = '0;
    clr_cmd_apply = 1'b0;
    stage_cmd_apply = 1'b0;
    for (int i = 0; i <= CMD_SLOTS; i++) begin
      if (cmd_apply[i]) begin
        applied_data = cmd_apply_data[i];
        clr_cmd_apply = cmd_apply_data[i][CTX_OP_BITS-1:0] == CTX_OP_CLEAR;
        stage_cmd_apply = cmd_apply_data[i][CTX_OP_BITS-1:0] == CTX_OP_STAGE;
      end
    end
  end

  always_ff @(posedge clk_i) if (step_now) clr_state_step_q <= clr_state;

  assign clr_back = clr_trk_q && clr_step_q && clr_departed_q && !clr_fsm_seen_q && !clr_forced &&
      clr_state == clr_pre_q;
  assign stg_due = stg_trk_q && step_now && stg_xings_q == 2'd1;  // (k+2, 0): rows at (k+1, r)

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clr_trk_q <= 1'b0;
      clr_step_q <= 1'b0;
      clr_rows_q <= '0;
      clr_zero_once_q <= 1'b0;
      clr_pre_q <= '0;
      clr_departed_q <= 1'b0;
      clr_fsm_seen_q <= 1'b0;
      clr_ever_q <= 1'b0;
      clr_bank_q <= '0;
      stg_trk_q <= 1'b0;
      stg_rows_q <= '0;
      stg_zero_once_q <= 1'b0;
      stg_xings_q <= '0;
    end else begin
      if (clr_cmd_apply) begin
        clr_trk_q <= 1'b1;
        clr_step_q <= 1'b1;
        clr_rows_q <= '0;
        clr_zero_once_q <= 1'b0;
        // a command answered after its step is applied late: the state of the step's cycle
        clr_pre_q <= step_now ? clr_state : clr_state_step_q;
        clr_departed_q <= 1'b0;
        clr_fsm_seen_q <= 1'b0;
        clr_ever_q <= 1'b1;
        clr_bank_q <= BANK_IDX_BITS'(applied_data[CTX_ARG_LSB+:CTX_ARG_BITS]);
      end else if (clr_trk_q) begin
        clr_rows_q <= clr_rows_q | row_zero[clr_bank_q];
        if (&(clr_rows_q | row_zero[clr_bank_q])) clr_zero_once_q <= 1'b1;
        if (clr_state != clr_pre_q) clr_departed_q <= 1'b1;
        if (clr_back) clr_fsm_seen_q <= 1'b1;
        if (sts_rsp && rq_after_clear_q && sts[CTXS_CLEAR_DONE]) clr_trk_q <= 1'b0;
        if (clr_forced) clr_trk_q <= 1'b0;
      end
      if (stage_cmd_apply) begin
        stg_trk_q <= 1'b1;
        stg_rows_q <= '0;
        stg_zero_once_q <= 1'b0;
        stg_xings_q <= 2'd1;
      end else if (stg_trk_q) begin
        stg_rows_q <= stg_rows_q | row_zero[STAGING_BANK];
        if (&(stg_rows_q | row_zero[STAGING_BANK])) stg_zero_once_q <= 1'b1;
        if (step_now && stg_xings_q != 0) stg_xings_q <= stg_xings_q - 1'b1;
        if (stg_due) stg_trk_q <= 1'b0;
      end
    end
  end

  // Clear timing: start step s = the command's step k for staging; for bank b < N the first
  // step >= k with s >= u + 4, u the last frame of b stamped unquarantined. Row r is written at
  // the end of (s+1, r): no row of the bank turns zero before (s+1, 1) (frames still read it),
  // every row is zero by (s+2, 0).
  logic [NUM_MODULES-1:0][RUN_BITS-1:0] last_unq_q;  // checker crossing number of that frame
  logic [RUN_BITS-1:0] clr_s_q;
  logic [CTX_ROWS-1:0] clr_z0_q;  // rows already zero at the step
  logic clr_timed_q;  // the timing of the tracked clear is still being checked
  logic clr_early;
  logic clr_due;
  logic [RUN_BITS-1:0] clr_s_new;
  logic [BANK_IDX_BITS-1:0] clr_b_new;

  assign clr_b_new = BANK_IDX_BITS'(applied_data[CTX_ARG_LSB+:CTX_ARG_BITS]);
  always_comb begin
    clr_s_new = cur_x - 1'b1;  // k: this cycle is (k+1, 0)
    if (clr_b_new < BANK_IDX_BITS'(NUM_MODULES) &&
        last_unq_q[MODULE_IDX_BITS'(clr_b_new)] + RUN_BITS'(CLEAR_WAIT_XINGS) > clr_s_new)
      clr_s_new = last_unq_q[MODULE_IDX_BITS'(clr_b_new)] + RUN_BITS'(CLEAR_WAIT_XINGS);
  end
  assign clr_early = clr_timed_q && !clr_forced &&
      (cur_x < clr_s_q + 1'b1 || (cur_x == clr_s_q + 1'b1 && phase_i == '0)) &&
      (row_zero[clr_bank_q] & ~clr_z0_q) != '0;
  assign clr_due = clr_timed_q && !clr_forced && step_now && cur_x == clr_s_q + RUN_BITS'(2);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_unq_q  <= '0;
      clr_s_q     <= '0;
      clr_z0_q    <= '0;
      clr_timed_q <= 1'b0;
    end else begin
      if (locked_i && phase_i == PHASE_BITS'(1)) begin
        for (int m = 0; m < NUM_MODULES; m++) if (!quar[m]) last_unq_q[m] <= cur_x - 1'b1;
      end
      if (clr_cmd_apply) begin
        clr_s_q     <= clr_s_new;
        clr_z0_q    <= row_zero[clr_b_new];
        clr_timed_q <= 1'b1;
      end else if (clr_due || clr_forced || forced) begin
        clr_timed_q <= 1'b0;  // a clear cut by a phase restart: row timing open, zero still checked
      end
    end
  end

  a_clear_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled) !clr_early)
  else
    $error(
        "bank %0d row written zero before (s+1, 0) of its clear (s = %0d, now %0d): rows %b",
        clr_bank_q,
        clr_s_q,
        cur_x,
        row_zero[clr_bank_q] & ~clr_z0_q
    );

  a_clear_rows_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      clr_due |-> &(clr_rows_q | row_zero[clr_bank_q]) && zero_now[clr_bank_q])
  else
    $error(
        "bank %0d not zero at (s+2, 0) of its clear (rows seen %b)",
        clr_bank_q,
        clr_rows_q | row_zero[clr_bank_q]
    );

  c_clear_on_time :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) clr_due);
  c_module_clear_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      clr_due && clr_bank_q < BANK_IDX_BITS'(NUM_MODULES) && clr_z0_q == '0);

  // Commit timing table: COPY at step j + 3, RETURN at j + 5, IDLE at j + 9 (later only while a
  // module clear holds the clear engine).
  logic mclr_busy;
  logic ret_held_q;
  assign mclr_busy = clr_timed_q && clr_bank_q < BANK_IDX_BITS'(NUM_MODULES);
  always_ff @(posedge clk_i) begin
    if (!rst_ni) ret_held_q <= 1'b0;
    else if (st_enter && st == CS_RETURN) ret_held_q <= mclr_busy;
    else if (st == CS_RETURN && mclr_busy) ret_held_q <= 1'b1;
  end

  a_copy_at_j3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      enter_fsm && st == CS_COPY |-> (run_q == RUN_BITS'(3 * CYCLES_PER_XING) || run_rs_q) && step_q)
  else $error("COPY entered after %0d cycles of SWAP (step j + 3: 30)", run_q);

  a_return_at_j5 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      enter_fsm && st == CS_RETURN |-> (run_q == RUN_BITS'(2 * CYCLES_PER_XING) || run_rs_q) && step_q)
  else $error("RETURN entered after %0d cycles of COPY (step j + 5: 20)", run_q);

  a_idle_at_j9 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      enter_fsm && st == CS_IDLE && st_q == CS_RETURN |->
          run_q == RUN_BITS'(4 * CYCLES_PER_XING) || run_rs_q ||
          (ret_held_q && run_q > RUN_BITS'(4 * CYCLES_PER_XING)))
  else
    $error("IDLE entered after %0d cycles of RETURN (step j + 9: 40; held %0d)", run_q, ret_held_q);

  c_return_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      enter_fsm && st == CS_IDLE && st_q == CS_RETURN && ret_held_q);

  a_clear_done_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      sts_rsp && clr_trk_q && rq_after_clear_q && sts[CTXS_CLEAR_DONE] |->
          &(clr_rows_q | row_zero[clr_bank_q]))
  else
    $error(
        "CLEAR_DONE read 1 before every row of bank %0d was written zero (rows %b)",
        clr_bank_q,
        clr_rows_q | row_zero[clr_bank_q]
    );

  a_clear_fsm_done_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      clr_back |-> &(clr_rows_q | row_zero[clr_bank_q]) && zero_now[clr_bank_q])
  else
    $error(
        "clear FSM back in its idle state with bank %0d not zero (rows seen %b, now %b)",
        clr_bank_q,
        clr_rows_q | row_zero[clr_bank_q],
        row_zero[clr_bank_q]
    );

  a_stage_zeroes :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      stg_due |-> &(stg_rows_q | row_zero[STAGING_BANK]))
  else $error("staging not all zero by the end of the crossing after the STAGE step");

  a_return_zeroes :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      enter_fsm && st == CS_IDLE && st_q == CS_RETURN |-> zero_now[STAGING_BANK])
  else $error("RETURN ended with staging not all zero");

  c_clear_done_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      sts_rsp && clr_trk_q && rq_after_clear_q && sts[CTXS_CLEAR_DONE]);
  c_clear_fsm_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) clr_back);
  c_clear_busy_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      sts_rsp && clr_trk_q && rq_after_clear_q && sts[CTXS_CLEAR_BUSY] && !sts[CTXS_CLEAR_DONE]);
  c_stage_zeroed :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) stg_due);

  // COPY: staging rows presented (j+4, 1) .. (j+5, 0) are written into m's bank a cycle later,
  // row (phase - 3) mod 10 at the end of (j+4, 2) .. (j+5, 1), each word the copy of staging as
  // read at the end of phase r (corrected data re-encoded, the raw codeword where uncorrectable).
  // Compared at the write port, so an upset in either bank after the read does not matter.
  typedef logic [CTX_WORDS-1:0][CODEWORD_BITS-1:0] code_row_t;
  code_row_t stg_read_q[CTX_ROWS];  // staging row r as read at the end of phase r
  logic [ROW_BITS-1:0] copy_row;
  logic copy_wr_due;
  logic [NUM_MODULES-1:0] copy_wr_bad;

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < CTX_WORDS; w++) begin
      stg_read_q[rd_row_a][w] <=
          trl_ctx.g_bank[STAGING_BANK].u_bank.mem_q[CTX_WORDS*int'(rd_row_a)+w];
    end
  end

  assign copy_row = ROW_BITS'((int'(phase_i) + CTX_ROWS - 3) % CTX_ROWS);
  assign copy_wr_due = st == CS_COPY && st_q == CS_COPY && !tainted_q && !run_rs_q &&
      run_len >= RUN_BITS'(2) && run_len <= RUN_BITS'(CTX_ROWS + 1);

  for (genvar b = 0; b < NUM_MODULES; b++) begin : g_copy_wr
    logic bad;
    always_comb begin
      bad = 1'b0;
      if (copy_wr_due && tgt == {1'b1, MODULE_IDX_BITS'(b)}) begin
        if (!trl_ctx.g_bank[b].u_bank.wr_en_i || trl_ctx.g_bank[b].u_bank.wr_row_i != copy_row ||
            trl_ctx.g_bank[b].u_bank.wr_mask_i != '1)
          bad = 1'b1;
        for (int w = 0; w < CTX_WORDS; w++) begin
          if (trl_ctx.g_bank[b].u_bank.wr_data_i[w] != copy_of(stg_read_q[copy_row][w])) bad = 1'b1;
        end
      end
    end
    assign copy_wr_bad[b] = bad;
  end

  a_copy_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled) copy_wr_bad == '0)
  else $error("copy write into module %b's bank is not staging row %0d's copy", copy_wr_bad, copy_row);

  // At RETURN the target's own bank holds the copy of staging as the copy read it: every word
  // decodes to the copy's data, and a word uncorrectable when read is its raw codeword; the own
  // bank may have taken a correctable upset since, and staging any upset.
  code_row_t copy_src_q[CTX_ROWS];  // staging rows as the copy read them
  logic [CTX_ROWS-1:0] copy_src_rows_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || st != CS_COPY) begin
      copy_src_rows_q <= '0;
    end else if (copy_wr_due) begin
      copy_src_q[copy_row] <= stg_read_q[copy_row];
      copy_src_rows_q[copy_row] <= 1'b1;
    end
  end

  function automatic logic copy_differs(input logic [CODEWORD_BITS-1:0] own,
                                        input logic [CODEWORD_BITS-1:0] src);
    dec_t d_own;
    dec_t d_src;
    d_own = decode(own);
    d_src = decode(src);
    if (d_src.uncorr) return $countones(own ^ src) > 1;
    return d_own.uncorr || d_own.data != d_src.data;
  endfunction

  logic [NUM_MODULES-1:0] copy_bad;
  logic copy_due;
  assign copy_due = enter_fsm && st == CS_RETURN && st_q == CS_COPY && copy_src_rows_q == '1;
  for (genvar b = 0; b < NUM_MODULES; b++) begin : g_copy
    logic bad;
    always_comb begin
      bad = 1'b0;
      if (copy_due && tgt == {1'b1, MODULE_IDX_BITS'(b)}) begin
        for (int i = 0; i < CTX_IMAGE_WORDS; i++) begin
          if (copy_differs(
                  trl_ctx.g_bank[b].u_bank.mem_q[i], copy_src_q[i/CTX_WORDS][i%CTX_WORDS]
              ))
            bad = 1'b1;
        end
      end
    end
    assign copy_bad[b] = bad;
  end

  a_copy_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled) copy_bad == '0)
  else $error("own bank of module %b differs from the copy of staging at RETURN", copy_bad);

  c_copy_checked :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled) copy_due);

  // ================================================================ codes
  a_commit_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_err_i |-> commit_code_i inside {ERR_CHECK_UNCORR, ERR_CHECK_CRC, ERR_CHECK_RANGE,
                                             ERR_ABORT_QUAR, ERR_ABORT_UNCORR, ERR_POISON_SWAPPED})
  else $error("commit_err with code %02h", commit_code_i);

  c_commit_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_err_i);
  c_commit_poison :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      commit_err_i && commit_code_i == ERR_POISON_SWAPPED);

  a_ctx_write_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i && rq_pend_q && rq_check_q |-> answer_ok)
  else
    $error(
        "write %04h data %08h (phase %0d, state %0d, target %0d): answer %02h, the rules give %02h/%02h/%02h/%02h (after the step %02h/%02h)",
        rq_addr_q,
        rq_data_q,
        rq_phase_q,
        rq_state_q,
        target_q,
        answer,
        rq_codes_q[0],
        rq_codes_q[1],
        rq_codes_q[2],
        rq_codes_q[3],
        rq_codes_q[8],
        rq_codes_q[9]
    );

  c_refused_cmd :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i && rq_pend_q && rq_check_q && answer == ERR_CMD_REFUSED);
  c_refused_stage_closed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i && rq_pend_q && rq_check_q && answer == ERR_STAGE_CLOSED);
  c_refused_bank_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i && rq_pend_q && rq_check_q && answer == ERR_BANK_ACTIVE);
  c_refused_align_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i && rq_pend_q && rq_check_q && answer == ERR_ALIGN_ACTIVE &&
          (rq_state_q == CS_CHECKING || rq_state_q == CS_ARMED));

  // CTX_STATUS, read at crossing resolution: STATE one held since phase 0 of the request's
  // crossing; TARGET, CLEAR_BANK, RESULT as tracked when nothing changed from there on.
  logic [COMMIT_STATE_BITS-1:0] sts_state;
  assign sts_state = sts[COMMIT_STATE_BITS-1:0];

  a_status_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      sts_rsp |-> sts_state <= CS_RETURN && rq_states_q[sts_state])
  else
    $error(
        "CTX_STATUS.STATE %0d, states seen while the read was outstanding %b",
        sts_state,
        rq_states_q
    );

  a_status_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      sts_rsp && rq_after_cmd_q && $onehot(
      rq_states_q
  ) |-> sts[CTXS_TARGET_LSB+:4] == ((sts_state == CS_IDLE) ? 4'd0 : 4'(target_q)))
  else
    $error(
        "CTX_STATUS.TARGET %0d, tracked %0d (state %0d)",
        sts[CTXS_TARGET_LSB+:4],
        target_q,
        sts_state
    );

  a_status_clear_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      sts_rsp && rq_after_cmd_q && clr_ever_q |->
          sts[CTXS_CLEAR_BANK_LSB+:4] == 4'(clr_bank_q))
  else $error("CTX_STATUS.CLEAR_BANK %0d, last CLEAR %0d", sts[CTXS_CLEAR_BANK_LSB+:4], clr_bank_q);

  a_status_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      sts_rsp && rq_quiet_q && result_age_q > RUN_BITS'(RESULT_GUARD_CYCLES) &&
          result_q != RESULT_UNKNOWN_MARK |-> sts[CTXS_RESULT_LSB+:8] == result_q)
  else
    $error(
        "CTX_STATUS.RESULT %02h, expected %02h from the commit events",
        sts[CTXS_RESULT_LSB+:8],
        result_q
    );

  c_status_result_checked :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      sts_rsp && rq_quiet_q && result_age_q > RUN_BITS'(RESULT_GUARD_CYCLES) &&
          result_q != RESULT_UNKNOWN_MARK && result_q != CTX_RESULT_NONE);

  // ================================================================ bookkeeping registers
  logic result_event;
  logic [7:0] result_new;
  logic abort_cmd_applied_q;  // an ABORT accepted in CHECKING or ARMED was applied

  always_comb begin
    result_event = 1'b0;
    result_new   = result_q;
    if (abort_cmd_applied_q) begin
      // ABORT_CMD, unless a code arrives at the same time (which then wins or not: unknown)
      result_event = 1'b1;
      result_new   = (commit_err_i || commit_err_sr_q != '0) ? RESULT_UNKNOWN_MARK : ERR_ABORT_CMD;
    end
    if (commit_err_i) begin
      result_event = 1'b1;
      result_new = (abort_cmd_applied_q || commit_err_sr_q != '0) ? RESULT_UNKNOWN_MARK :
          commit_code_i;
    end
    if (wdog_trip_i && wdog_fsm_i == WDOG_COMMIT) begin
      result_event = 1'b1;
      result_new = (st == CS_CHECKING || st == CS_ARMED || st_q == CS_CHECKING ||
                    st_q == CS_ARMED) ? ERR_WATCHDOG : RESULT_UNKNOWN_MARK;
    end
    if (st_enter_fsm && st == CS_IDLE && st_q == CS_RETURN) begin
      result_event = 1'b1;
      result_new = (poison_in_run_q || (commit_err_i && commit_code_i == ERR_POISON_SWAPPED)) ?
          ERR_POISON_SWAPPED : CTX_RESULT_COMMITTED;
      if (tainted_q) result_new = RESULT_UNKNOWN_MARK;
    end
    if (st_forced) begin
      result_event = 1'b1;
      result_new   = RESULT_UNKNOWN_MARK;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      xcnt_q <= '0;
      xst_q <= '0;
      apply_age_q <= '1;
      clr_age_q <= '0;
      wb_valid_q <= 1'b0;
      wb_p9_q <= 1'b0;
      wb_xing_q <= '0;
      rq_pend_q <= 1'b0;
      rq_write_q <= 1'b0;
      rq_addr_q <= '0;
      rq_data_q <= '0;
      rq_phase_q <= '0;
      rq_xing_q <= '0;
      rq_steps_q <= '0;
      rq_check_q <= 1'b0;
      rq_post_q <= 1'b0;
      rq_codes_q <= '0;
      rq_states_q <= '0;
      rq_quiet_q <= 1'b0;
      rq_after_clear_q <= 1'b0;
      rq_after_cmd_q <= 1'b0;
      rq_state_q <= CS_IDLE;
      rq_abort_q <= '0;
      rq_swap_q <= 1'b0;
      rq_due_q <= 1'b0;
      rq_locked_q <= 1'b0;
      cut_q <= 1'b0;
      sw_pend_q <= 1'b0;
      sw_steps_q <= '0;
      target_q <= '0;
      clear_sure_q <= 1'b0;
      clear_unsure_q <= '0;
      result_q <= CTX_RESULT_NONE;
      result_age_q <= '0;
      poison_in_run_q <= 1'b0;
      commit_err_sr_q <= '0;
      cmd_pend_q <= '0;
      cmd_steps_q <= '0;
      cmd_data_q <= '0;
      cmd_abort_q <= '0;
      abort_cmd_applied_q <= 1'b0;
    end else begin
      if (step_now) xcnt_q <= xcnt_q + 1'b1;
      if (forced) cut_q <= 1'b1;
      else if (step_now) cut_q <= 1'b0;
      // STAGE_WIN writes waiting for their step (no step while unlocked)
      if (sw_pend_q && step_now) begin
        if (sw_steps_q <= 2'd1) sw_pend_q <= 1'b0;
        sw_steps_q <= sw_steps_q - 1'b1;
      end
      if (rsp_stage && rq_steps_q != 2'd0 && !(step_now && rq_steps_q == 2'd1)) begin
        sw_pend_q  <= 1'b1;
        sw_steps_q <= step_now ? rq_steps_q - 1'b1 : rq_steps_q;
      end
      xst_q <= xst_now;
      if (cmd_apply != '0) apply_age_q <= '0;
      else if (apply_age_q != '1) apply_age_q <= apply_age_q + 1'b1;
      if (clr_cmd_apply) clr_age_q <= '0;
      else if (clr_age_q != '1) clr_age_q <= clr_age_q + 1'b1;
      commit_err_sr_q <= {commit_err_sr_q[0], commit_err_i};
      // request
      if (req_valid_i) begin
        rq_pend_q <= 1'b1;
        rq_write_q <= req_write_i;
        rq_addr_q <= req_addr_i;
        rq_data_q <= req_wdata_i;
        rq_phase_q <= phase_i;
        rq_xing_q <= cur_x;
        // in force from this aligned crossing (phases 0..8) or the next: applied at its step
        // crossing starts after the request cycle to pass (a phase-0 request's own one not counted)
        rq_steps_q <= (phase_i == PHASE_BITS'(LAST_PHASE)) ? 2'd2 : 2'd1;
        rq_check_q <= req_checked;
        rq_post_q <= step_now;
        rq_codes_q <= {codes_now, codes_now};
        rq_states_q <= xst_now;
        rq_quiet_q <= !result_event;
        rq_after_clear_q <= clr_trk_q && cmd_apply == '0 && clr_age_q >= RUN_BITS'(CYCLES_PER_XING);
        rq_after_cmd_q <= cmd_pend_q == '0 && cmd_apply == '0 && !clear_maybe &&
            apply_age_q > RUN_BITS'(CYCLES_PER_XING);
        rq_state_q <= st;
        rq_abort_q <= req_abort;
        rq_swap_q <= 1'b0;
        rq_due_q <= swap_due && req_abort != 2'd0;
        rq_locked_q <= locked_i;
      end else if (rq_pend_q) begin
        rq_post_q <= 1'b0;
        if (rq_post_q) rq_codes_q[15:8] <= codes_post;
        rq_states_q[st] <= 1'b1;
        if (result_event) rq_quiet_q <= 1'b0;
        if (cmd_apply != '0) begin
          rq_after_cmd_q   <= 1'b0;
          rq_after_clear_q <= 1'b0;
        end
        if (step_now && rq_steps_q != 2'd0) rq_steps_q <= rq_steps_q - 1'b1;
        // a QUARANTINE of the target requested on the step's own cycle and checked after its SWAP
        // is a plain one (accepted either way); an ABORT then is refused, so it keeps its class
        if (st_enter && st == CS_SWAP && rq_abort_q != 2'd0) begin
          if (rq_due_q && rq_abort_q == 2'd2) rq_abort_q <= 2'd0;
          else rq_swap_q <= 1'b1;
        end
      end
      // response: an accepted write holds the buffer, an accepted command waits for its step
      if (forced) wb_valid_q <= 1'b0;  // a pending write commits on the next cycle (Phase restart)
      if (rsp_valid_i && rq_pend_q) begin
        rq_pend_q <= 1'b0;
        if (rq_write_q && rsp_ok_i && locked_i && !forced) begin  // forced: commits next cycle
          wb_valid_q <= 1'b1;
          wb_p9_q <= rq_phase_q == PHASE_BITS'(LAST_PHASE);
          wb_xing_q <= rq_xing_q;
        end
        if (rsp_cmd && !rsp_apply) begin
          for (int i = CMD_SLOTS - 1; i >= 0; i--) begin
            if (!cmd_pend_q[i]) begin
              cmd_pend_q[i]  <= 1'b1;
              cmd_data_q[i]  <= rq_data_q;
              cmd_abort_q[i] <= rq_abort_q;
              cmd_steps_q[i] <= (step_now) ? rq_steps_q - 1'b1 : rq_steps_q;
            end
          end
        end
      end
      // queued commands
      for (int i = 0; i < CMD_SLOTS; i++) begin
        if (cmd_pend_q[i] && step_now) begin
          if (cmd_steps_q[i] == 2'd1) cmd_pend_q[i] <= 1'b0;
          else cmd_steps_q[i] <= cmd_steps_q[i] - 1'b1;
        end
      end
      // effects at the step: TARGET, clear busy windows
      abort_cmd_applied_q <= 1'b0;
      for (int i = 0; i <= CMD_SLOTS; i++) begin
        if (cmd_apply[i] && cmd_apply_abort[i] == 2'd1) abort_cmd_applied_q <= 1'b1;
      end
      if (stage_cmd_apply) begin
        target_q <= MODULE_IDX_BITS'(applied_data[CTX_ARG_LSB+:CTX_ARG_BITS]);
        clear_sure_q <= 1'b1;
        clear_unsure_q <= CNT_BITS_X'(STAGE_UNSURE_XINGS);
      end else if (clr_cmd_apply) begin
        clear_sure_q   <= 1'b1;
        clear_unsure_q <= CNT_BITS_X'(CLEAR_UNSURE_XINGS);
      end else begin
        // sure only until the bank under zeroing is first seen all zero
        if ((clr_trk_q && (clr_zero_once_q || zero_now[clr_bank_q])) ||
            (stg_trk_q && (stg_zero_once_q || zero_now[STAGING_BANK])) ||
            (!clr_trk_q && !stg_trk_q))
          clear_sure_q <= 1'b0;
        if (step_now && clear_unsure_q != '0) clear_unsure_q <= clear_unsure_q - 1'b1;
        // RETURN's staging zeroing starts at step j + 8 at the earliest (the step edge ending
        // RETURN's cycle 30) or later behind a module clear: open from there until after RETURN
        if (((st == CS_RETURN && (run_len >= RUN_BITS'(3 * CYCLES_PER_XING - 1) || tainted_q ||
              run_rs_q || st_forced)) || (st_q == CS_RETURN && st != CS_RETURN)) &&
            clear_unsure_q < CNT_BITS_X'(2))
          clear_unsure_q <= CNT_BITS_X'(2);
        if (clr_forced) clear_unsure_q <= CNT_BITS_X'(FORCE_UNSURE_XINGS);
      end
      // result
      if (result_event) begin
        result_q <= result_new;
        result_age_q <= '0;
      end else if (result_age_q != '1) begin
        result_age_q <= result_age_q + 1'b1;
      end
      if (st_enter && st == CS_SWAP) poison_in_run_q <= 1'b0;
      else if (commit_err_i && commit_code_i == ERR_POISON_SWAPPED) poison_in_run_q <= 1'b1;
    end
  end

  // An ABORT or QUARANTINE of the target stops the SWAP from the cycle it is accepted (but for a
  // QUARANTINE on a SWAP step's own cycle checked after that step's SWAP: rq_abort_q).
  a_no_swap_while_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      rsp_valid_i && rq_pend_q && rq_abort_q != 2'd0 && rsp_ok_i |-> !rq_swap_q)
  else $error("SWAP entered after an ABORT or QUARANTINE of the target was requested and accepted");

  // Refused, it blocks nothing: the step it was requested on must have swapped.
  a_swap_if_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      rsp_valid_i && rq_pend_q && rq_due_q && !rsp_ok_i |-> rq_swap_q || (st_enter && st == CS_SWAP))
  else
    $error(
        "ABORT or QUARANTINE of the target requested on a boundary step's cycle refused, and no SWAP at that step"
    );

  c_abort_answered_armed :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !settled)
      rsp_valid_i && rq_pend_q && rq_abort_q != 2'd0 && rsp_ok_i && rq_state_q == CS_ARMED);

  logic unused_ok;
  assign unused_ok = ^{quar_c0_i, row_a1_q, rq_data_q, req_arg};
endmodule
