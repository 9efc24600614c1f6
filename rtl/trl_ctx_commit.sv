// Commit FSM of the context store: CTX_CMD acceptance and application at steps, the check, the
// orbit-boundary swap, copy and return, automatic quarantine, STAGE_CRC, RESULT and the watchdog.
// Every transition happens at a step; SWAP is entered only from ARMED, ARMED only by a passing check.
module trl_ctx_commit
  import trl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input tmr_rst_t rst_tmr_ni,  // one per TMR copy
    input logic step_i,  // step k: the edge ending (k+1, 0)
    input logic open_i,  // locked, post-reset clear done
    input logic run_i,  // locked and a phase in 0..9: the cut work may run (Phase restart)
    input logic bc_zero_i,  // with step_i: BC(k) == 0
    input logic [BC_BITS-1:0] orbit_len_i,
    // CTX_CMD and STAGE_CRC writes
    input logic [DATA_BITS-1:0] cmd_req_i,  // data of a CTX_CMD write request
    output logic cmd_ok_o,  // that command is accepted now
    input logic cmd_accept_i,  // the register file took it
    input logic cmd_commit_i,  // a CTX_CMD write commits
    input logic crc_commit_i,  // a STAGE_CRC write commits
    input logic [DATA_BITS-1:0] wr_data_i,  // data of the committing write
    output logic stage_open_o,  // STAGE_WIN, STAGE_CRC writable
    // module state (voted) and its loads
    input logic [NUM_MODULES-1:0] quarantined_i,
    input logic [NUM_MODULES-1:0] sel_staging_i,
    input logic target_valid_i,
    input logic [MODULE_IDX_BITS-1:0] target_i,
    output logic quar_en_o,
    output logic [NUM_MODULES-1:0] quar_d_o,
    output logic sel_en_o,
    output logic [NUM_MODULES-1:0] sel_d_o,
    output logic target_en_o,
    output logic target_valid_d_o,
    output logic [MODULE_IDX_BITS-1:0] target_d_o,
    output logic [NUM_MODULES-1:0] align_ok_o,
    // stream
    input logic [NUM_BANKS-1:0] xing_uncorr_i,  // with step_i: crossing k, per bank
    input logic [ROW_BITS-1:0] stage_row_i,
    input logic [CTX_WORDS-1:0][DATA_BITS-1:0] stage_data_i,
    input logic [CTX_WORDS-1:0] stage_uncorr_i,
    output logic copy_o,  // staging row presented now is copied, written next cycle if run_i
    // clear engine
    input logic clear_busy_i,
    input logic clear_free_i,
    output logic clear_start_o,  // with step_i
    output logic clear_cmd_o,
    output logic [BANK_IDX_BITS-1:0] clear_bank_o,
    // status
    output commit_state_e state_o,
    output logic crc_written_o,
    output logic [DATA_BITS-1:0] stage_crc_o,
    output logic [7:0] result_o,
    // health
    output logic commit_err_o,
    output logic [7:0] commit_code_o,
    output logic wdog_trip_o,
    output logic mismatch_o
);
  // Steps counted from entering CHECKING, ARMED or SWAP (spec: Commit, Watchdogs).
  localparam int unsigned CNT_BITS_X = BC_BITS + 1;  // ORBIT_LEN + 16 fits
  localparam logic [CNT_BITS_X-1:0] CHECK_STEPS = CNT_BITS_X'(2);  // result at step k + 2
  localparam logic [CNT_BITS_X-1:0] WDOG_CHECKING = CNT_BITS_X'(4);
  localparam logic [CNT_BITS_X-1:0] ARMED_SLACK = CNT_BITS_X'(16);  // ARMED bound ORBIT_LEN + 16
  // From SWAP at step j: the last old-select frame j-1 has left S4 at step j+3, the copy runs in
  // crossing j+4 and ends at (j+5, 1), m selects its own bank from frame j+5, the last staging frame
  // j+4 has left S4 at step j+8, staging is zeroed in crossing j+9 and STATE is IDLE at step j+9.
  localparam logic [CNT_BITS_X-1:0] COPY_STEP = CNT_BITS_X'(3);
  localparam logic [CNT_BITS_X-1:0] RETURN_STEP = CNT_BITS_X'(5);
  localparam logic [CNT_BITS_X-1:0] ZERO_STEP = CNT_BITS_X'(8);
  localparam logic [CNT_BITS_X-1:0] WDOG_SEQ = CNT_BITS_X'(24);  // SWAP to RETURN together
  localparam logic [CNT_BITS_X-1:0] CNT_MAX = '1;
  localparam logic [7:0] RESULT_WATCHDOG = ERR_WATCHDOG;

  typedef struct packed {
    logic                    valid;
    logic [CTX_ARG_BITS-1:0] arg;
    logic [CTX_OP_BITS-1:0]  op;
  } cmd_t;

  // Progress of the state entered by its own transition: a state forced by a backdoor write has
  // none of these, does not progress and waits for its watchdog.
  typedef struct packed {
    logic chk_run;       // CHECKING entered by COMMIT: the check was started
    logic armed_ok;      // ARMED entered by a passing check
    logic seq_ok;        // SWAP entered from ARMED
    logic poisoned;      // uncorrectable staging word seen from SWAP on
    logic zero_started;  // RETURN: staging zeroing started
  } flags_t;

  // Accepted, not yet applied command (spec: Commands).
  typedef struct packed {
    logic swap_block;  // ABORT or QUARANTINE of the target: no SWAP until its step
    logic abort_late;  // ABORT accepted in CHECKING or ARMED
  } accept_t;

  typedef struct packed {
    logic crc_written;
    logic [DATA_BITS-1:0] crc;
  } crc_t;

  typedef struct packed {
    logic       commit_err;
    logic [7:0] code;
    logic       wdog_trip;
  } event_t;

  function automatic logic [1:0] state_class(input commit_state_e s);
    unique case (s)
      CS_IDLE, CS_LOADING: return 2'd0;  // no watchdog
      CS_CHECKING: return 2'd1;
      CS_ARMED: return 2'd2;
      default: return 2'd3;  // SWAP .. RETURN and no state
    endcase
  endfunction

  function automatic logic in_seq(input commit_state_e s);
    return (s == CS_SWAP) || (s == CS_COPY) || (s == CS_RETURN);
  endfunction

  logic          [COMMIT_STATE_BITS-1:0] st_raw;
  commit_state_e                         st_q;
  commit_state_e                         st_d;
  logic          [       CNT_BITS_X-1:0] cnt_q;
  logic          [       CNT_BITS_X-1:0] cnt_d;
  logic          [       CNT_BITS_X-1:0] n_step;  // steps in the class at this step
  flags_t                                flags_q;
  flags_t                                flags_d;
  accept_t                               accept_q;
  accept_t                               accept_d;
  cmd_t                                  cmd_q;
  cmd_t                                  cmd_d;
  crc_t                                  crc_q;
  crc_t                                  crc_d;
  logic          [                  7:0] result_q;
  logic          [                  7:0] result_d;
  event_t                                evt_q;
  event_t                                evt_d;
  logic          [      NUM_MODULES-1:0] quar_d;
  logic          [      NUM_MODULES-1:0] sel_d;
  logic                                  tv_d;
  logic          [  MODULE_IDX_BITS-1:0] tgt_d;
  logic                                  moved;  // this step's command changed the state
  logic                                  chk_start;
  logic                                  clr_start;
  logic                                  clr_cmd;
  logic          [    BANK_IDX_BITS-1:0] clr_bank;
  logic                                  check_done;
  logic                                  pass_cut;
  logic          [                  7:0] check_code;
  logic                                  swap_block;
  logic                                  apply;
  logic          [                 10:0] mismatch;
  logic          [      CTX_OP_BITS-1:0] req_op;
  logic          [     CTX_ARG_BITS-1:0] req_arg;
  logic                                  busy_now;
  logic                                  cmd_waiting;
  logic                                  zero_start;

  assign apply = step_i && cmd_q.valid;

  // ---------------------------------------------------------------- check
  trl_ctx_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rst_tmr_ni   (rst_tmr_ni),
      .start_i      (chk_start),
      .open_i       (open_i),
      .row_i        (stage_row_i),
      .data_i       (stage_data_i),
      .uncorr_i     (stage_uncorr_i),
      .stage_crc_i  (crc_q.crc),
      .crc_written_i(crc_q.crc_written),
      .done_o       (check_done),
      .code_o       (check_code),
      .mismatch_o   (mismatch[0])
  );

  // ---------------------------------------------------------------- step 1: the command
  // The command in force from aligned crossing k, re-checked against the state. Its effect is also
  // what a request in the cycle of the step is checked against (step k is seen from (k+1, 0) on).
  commit_state_e                       st_c;
  logic          [    NUM_MODULES-1:0] quar_c;
  logic                                tv_c;
  logic          [MODULE_IDX_BITS-1:0] tgt_c;
  crc_t                                crc_c;
  logic          [                7:0] result_c;
  event_t                              evt_c;
  logic                                clr_start_c;

  always_comb begin
    st_c        = st_q;
    quar_c      = quarantined_i;
    tv_c        = target_valid_i;
    tgt_c       = target_i;
    crc_c       = crc_q;
    result_c    = result_q;
    evt_c       = '0;
    moved       = 1'b0;
    chk_start   = 1'b0;
    clr_start_c = 1'b0;
    clr_cmd     = 1'b0;
    clr_bank    = BANK_IDX_BITS'(STAGING_BANK);

    if (crc_commit_i) begin
      crc_c = '{crc_written: 1'b1, crc: wr_data_i};
    end

    if (apply) begin
      unique case (cmd_q.op)
        CTX_OP_STAGE: begin
          if (((st_q == CS_IDLE) || (st_q == CS_LOADING)) && (32'(cmd_q.arg) < NUM_MODULES)
              && clear_free_i) begin
            st_c        = CS_LOADING;
            tv_c        = 1'b0;
            tgt_c       = cmd_q.arg[MODULE_IDX_BITS-1:0];
            crc_c       = '0;
            clr_start_c = 1'b1;
            moved       = 1'b1;
          end
        end
        CTX_OP_COMMIT: begin
          if ((st_q == CS_LOADING) && (32'(cmd_q.arg) == 32'(target_i))) begin
            st_c      = CS_CHECKING;
            chk_start = 1'b1;
            moved     = 1'b1;
          end
        end
        CTX_OP_ABORT: begin
          // accepted in CHECKING or ARMED: LOADING even if a check failure came first
          if (accept_q.abort_late || (st_q == CS_CHECKING) || (st_q == CS_ARMED)) begin
            if ((st_q == CS_LOADING) || (st_q == CS_CHECKING) || (st_q == CS_ARMED)) begin
              st_c     = CS_LOADING;
              result_c = ERR_ABORT_CMD;
              moved    = 1'b1;
            end
          end else if (st_q == CS_LOADING) begin
            st_c  = CS_IDLE;
            moved = 1'b1;
          end
        end
        CTX_OP_QUARANTINE: begin
          if (32'(cmd_q.arg) < NUM_MODULES) begin
            quar_c[cmd_q.arg[MODULE_IDX_BITS-1:0]] = 1'b1;
            if (((st_q == CS_CHECKING) || (st_q == CS_ARMED))
                && (32'(cmd_q.arg) == 32'(target_i))) begin
              st_c             = CS_LOADING;
              result_c         = ERR_ABORT_QUAR;
              evt_c.commit_err = 1'b1;
              evt_c.code       = ERR_ABORT_QUAR;
              moved            = 1'b1;
            end
          end
        end
        CTX_OP_CLEAR: begin
          if ((32'(cmd_q.arg) <= STAGING_BANK) && clear_free_i) begin
            clr_start_c = 1'b1;
            clr_cmd     = 1'b1;
            clr_bank    = cmd_q.arg[BANK_IDX_BITS-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------- acceptance (request cycle)
  assign req_op = cmd_req_i[CTX_OP_BITS-1:0];
  assign req_arg = cmd_req_i[CTX_ARG_LSB+:CTX_ARG_BITS];
  // RETURN's staging zeroing starts at this step (the FSM's own transition; the watchdog wins).
  assign zero_start = step_i && !moved && (st_q == CS_RETURN) && flags_q.seq_ok
      && !flags_q.zero_started && (n_step >= ZERO_STEP) && (n_step < WDOG_SEQ) && clear_free_i
      && !clr_start_c;

  // A clear starting at this step is busy; a RETURN step that starts no zeroing leaves the
  // engine free (Commands: a request on phase 0 is checked with the step applied).
  assign busy_now = clear_busy_i || clr_start_c || zero_start;

  /* verilator lint_off UNUSEDSIGNAL */
  // CTX_CMD bits other than op and arg are ignored.
  logic unused_cmd_bits;
  assign unused_cmd_bits = ^{cmd_req_i, wr_data_i[CTX_ARG_LSB-1:CTX_OP_BITS]};
  /* verilator lint_on UNUSEDSIGNAL */

  // A committed command whose step a phase restart cut waits for step 0 of the new lock; a request
  // before that step would commit over it (Phase restart, cut work). Locked running never waits:
  // a command commits at the end of phase 9 and cmd_q is valid only on its step's cycle.
  assign cmd_waiting = cmd_q.valid && !step_i;

  always_comb begin
    cmd_ok_o = 1'b0;
    unique case (req_op)
      CTX_OP_STAGE: begin
        cmd_ok_o = (32'(req_arg) < NUM_MODULES) && ((st_c == CS_IDLE) || (st_c == CS_LOADING))
            && !busy_now;
      end
      CTX_OP_COMMIT: begin
        cmd_ok_o = (st_c == CS_LOADING) && (32'(req_arg) == 32'(tgt_c)) && !busy_now;
      end
      CTX_OP_ABORT: begin
        cmd_ok_o = (st_c == CS_LOADING) || (st_c == CS_CHECKING) || (st_c == CS_ARMED);
      end
      CTX_OP_QUARANTINE: cmd_ok_o = 32'(req_arg) < NUM_MODULES;
      CTX_OP_CLEAR: begin
        if (32'(req_arg) == STAGING_BANK) begin
          cmd_ok_o = (st_c == CS_IDLE) || (st_c == CS_LOADING);
        end else if (32'(req_arg) < NUM_MODULES) begin
          cmd_ok_o = quar_c[req_arg[MODULE_IDX_BITS-1:0]] &&
              !((state_class(st_c) != 2'd0) && (32'(tgt_c) == 32'(req_arg)));
        end
        cmd_ok_o = cmd_ok_o && !busy_now;
      end
      default: cmd_ok_o = 1'b0;
    endcase
    cmd_ok_o = cmd_ok_o && open_i && !cmd_waiting;
  end

  assign stage_open_o = open_i && (st_c == CS_LOADING) && !busy_now;

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_align
    assign align_ok_o[m] = quar_c[m]
        && !(((st_c == CS_CHECKING) || (st_c == CS_ARMED)) && (32'(tgt_c) == m));
  end

  // Accepted command: blocks SWAP from this cycle until its step.
  always_comb begin
    accept_d = accept_q;
    if (cmd_accept_i) begin
      accept_d.swap_block = (req_op == CTX_OP_ABORT)
          || ((req_op == CTX_OP_QUARANTINE) && (32'(req_arg) == 32'(tgt_c)));
      accept_d.abort_late = (req_op == CTX_OP_ABORT)
          && ((st_c == CS_CHECKING) || (st_c == CS_ARMED));
    end else if (apply) begin
      accept_d = '0;
    end
  end

  assign swap_block = accept_q.swap_block || (cmd_accept_i && accept_d.swap_block);

  // Committed command, applied at the next step made (none while unlocked).
  always_comb begin
    cmd_d = cmd_q;
    if (cmd_commit_i) begin
      cmd_d = '{
          valid: 1'b1,
          arg: wr_data_i[CTX_ARG_LSB+:CTX_ARG_BITS],
          op: wr_data_i[CTX_OP_BITS-1:0]
      };
    end else if (step_i) begin
      cmd_d = '0;
    end
  end

  // ---------------------------------------------------------------- step 2: own transition
  assign n_step = (cnt_q == CNT_MAX) ? CNT_MAX : cnt_q + CNT_BITS_X'(1);

  always_comb begin
    st_d      = st_c;
    flags_d   = flags_q;
    crc_d     = crc_c;
    result_d  = result_c;
    evt_d     = evt_c;
    quar_d    = quar_c;
    sel_d     = sel_staging_i;
    tv_d      = tv_c;
    tgt_d     = tgt_c;
    clr_start = clr_start_c;

    if (step_i) begin
      // the FSM's own transition for crossing k, unless the command moved it
      if (!moved) begin
        unique case (st_q)
          CS_IDLE, CS_LOADING: ;
          CS_CHECKING: begin
            if (flags_q.chk_run && check_done && (n_step >= CHECK_STEPS)) begin
              if (check_code == ERR_NONE) begin
                st_d             = CS_ARMED;
                flags_d.armed_ok = 1'b1;
              end else begin
                st_d             = CS_LOADING;
                result_d         = check_code;
                evt_d.commit_err = 1'b1;
                evt_d.code       = check_code;
              end
            end else if (n_step >= WDOG_CHECKING) begin
              st_d            = CS_LOADING;
              result_d        = RESULT_WATCHDOG;
              evt_d.wdog_trip = 1'b1;
            end
          end
          CS_ARMED: begin
            if (xing_uncorr_i[STAGING_BANK]) begin
              st_d             = CS_LOADING;
              result_d         = ERR_ABORT_UNCORR;
              evt_d.commit_err = 1'b1;
              evt_d.code       = ERR_ABORT_UNCORR;
            end else if (bc_zero_i && flags_q.armed_ok && !swap_block) begin
              st_d                 = CS_SWAP;
              sel_d[target_i]      = 1'b1;
              quar_d[target_i]     = 1'b0;
              tv_d                 = 1'b1;
              flags_d.seq_ok       = 1'b1;
              flags_d.poisoned     = 1'b0;
              flags_d.zero_started = 1'b0;
            end else if (n_step >= CNT_BITS_X'(orbit_len_i) + ARMED_SLACK) begin
              st_d            = CS_LOADING;
              result_d        = RESULT_WATCHDOG;
              evt_d.wdog_trip = 1'b1;
            end
          end
          default: begin  // SWAP, COPY, RETURN and no state
            if (in_seq(st_q) && xing_uncorr_i[STAGING_BANK] && !flags_q.poisoned) begin
              flags_d.poisoned = 1'b1;
              result_d         = ERR_POISON_SWAPPED;
              evt_d.commit_err = 1'b1;
              evt_d.code       = ERR_POISON_SWAPPED;
            end
            if ((st_q == CS_SWAP) && flags_q.seq_ok && (n_step >= COPY_STEP)) begin
              st_d = CS_COPY;
            end else if ((st_q == CS_COPY) && flags_q.seq_ok && (n_step >= RETURN_STEP)) begin
              st_d            = CS_RETURN;
              sel_d[target_i] = 1'b0;
            end else if ((st_q == CS_RETURN) && flags_q.seq_ok && flags_q.zero_started
                         && !clear_busy_i) begin
              st_d     = CS_IDLE;
              tv_d     = 1'b0;
              result_d = flags_d.poisoned ? ERR_POISON_SWAPPED : CTX_RESULT_COMMITTED;
            end else if (n_step >= WDOG_SEQ) begin
              // safe state: IDLE, the target quarantined on its own bank
              st_d             = CS_IDLE;
              quar_d[target_i] = 1'b1;
              sel_d[target_i]  = 1'b0;
              tv_d             = 1'b0;
              result_d         = RESULT_WATCHDOG;
              evt_d.wdog_trip  = 1'b1;
            end else if (zero_start) begin
              clr_start            = 1'b1;
              flags_d.zero_started = 1'b1;
            end
          end
        endcase
      end

      // step 3, automatic quarantine: the bank frame k of m selects, in the state left by 1, 2
      for (int unsigned m = 0; m < NUM_MODULES; m++) begin
        if (sel_d[m] && tv_d && (32'(tgt_d) == m)) begin
          quar_d[m] = quar_d[m] || xing_uncorr_i[STAGING_BANK];
        end else begin
          quar_d[m] = quar_d[m] || xing_uncorr_i[m];
        end
      end
    end

    // Flags belong to the state that set them.
    if (st_d != CS_CHECKING) begin
      flags_d.chk_run = 1'b0;
    end else if (chk_start) begin
      flags_d.chk_run = 1'b1;
    end
    if (st_d != CS_ARMED) begin
      flags_d.armed_ok = 1'b0;
    end
    if (!in_seq(st_d)) begin
      flags_d.seq_ok       = 1'b0;
      flags_d.poisoned     = 1'b0;
      flags_d.zero_started = 1'b0;
    end
  end

  // Phase restart (Timing, Phase restart, cut work). The lock drops on the cycle after the forced
  // value F, so open_i falls on F + 1. A check pass cut on or before its last row, (k+2, 1), gives
  // its result at step 1 of the new lock, as the pass again in crossing 0 would:
  //   F in crossing k+1 or on (k+2, 0)  step k+1 not made, the count is still 0
  //   F on (k+2, 1), after step k+1     the count restarts, else the result comes at step 0
  //   F after (k+2, 1)                  not cut: the count stands, the result at step 0
  typedef struct packed {
    logic open;
    logic step_1;  // step_i one cycle ago
    logic step_2;  // two cycles ago: on F + 1, the step edge right before F
  } cut_hist_t;

  cut_hist_t cut_hist_d;
  cut_hist_t cut_hist_q;

  assign cut_hist_d = '{open: open_i, step_1: step_i, step_2: cut_hist_q.step_1};

  trl_tmr_reg #(
      .WIDTH($bits(cut_hist_t))
  ) u_cut_hist (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (cut_hist_d),
      .q_o       (cut_hist_q),
      .mismatch_o(mismatch[9])
  );

  assign pass_cut = cut_hist_q.open && !open_i && cut_hist_q.step_2 && (st_q == CS_CHECKING)
      && flags_q.chk_run;

  // A COPY cut on or before its last row's write (F on (j+5, 1), after step j+4) copies again
  // from the first locked cycle. Rows presented on (0, 1) and (0, 2) were read unlocked, so the
  // redo runs to (1, 2), where rows 9 and 0 come round (cut_hist_q.step_2 high).
  logic seq_on;
  logic copy_rows;  // cnt_q in the COPY crossing, or its last write's cycle after step j+4
  logic copy_cut;
  logic copy_redo_q;
  logic copy_redo_d;

  assign seq_on = in_seq(st_q) && flags_q.seq_ok;
  assign copy_rows = (cnt_q == COPY_STEP)
      || ((cnt_q == COPY_STEP + CNT_BITS_X'(1)) && cut_hist_q.step_2);
  assign copy_cut = cut_hist_q.open && !open_i && seq_on
      && (copy_redo_q || ((st_q == CS_COPY) && copy_rows));

  always_comb begin
    copy_redo_d = copy_redo_q;
    if (copy_cut) begin
      copy_redo_d = 1'b1;
    end else if (!seq_on || (run_i && cut_hist_q.step_2)) begin
      copy_redo_d = 1'b0;
    end
  end

  trl_tmr_reg #(
      .WIDTH(1)
  ) u_copy_redo (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (copy_redo_d),
      .q_o       (copy_redo_q),
      .mismatch_o(mismatch[10])
  );

  // Nothing is copied from the forced cycle to the relock: run_i here and at the write.
  assign copy_o = run_i && seq_on && (((st_q == CS_COPY) && (cnt_q == COPY_STEP)) || copy_redo_q);

  // Steps since entering CHECKING, ARMED or SWAP; 0 in IDLE and LOADING.
  always_comb begin
    cnt_d = cnt_q;
    if ((state_class(st_d) == 2'd0) || (step_i && moved) || pass_cut) begin
      cnt_d = '0;
    end else if (step_i) begin
      cnt_d = (state_class(st_d) != state_class(st_q)) ? '0 : n_step;
    end
  end

  // ---------------------------------------------------------------- registers
  trl_tmr_reg #(
      .WIDTH($bits(commit_state_e))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (st_d != st_q),
      .d_i       (st_d),
      .q_o       (st_raw),
      .mismatch_o(mismatch[1])
  );

  assign st_q = commit_state_e'(st_raw);

  trl_tmr_reg #(
      .WIDTH(CNT_BITS_X)
  ) u_cnt (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (cnt_d),
      .q_o       (cnt_q),
      .mismatch_o(mismatch[2])
  );

  trl_tmr_reg #(
      .WIDTH($bits(flags_t))
  ) u_flags (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (flags_d),
      .q_o       (flags_q),
      .mismatch_o(mismatch[3])
  );

  trl_tmr_reg #(
      .WIDTH($bits(accept_t))
  ) u_accept (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (accept_d),
      .q_o       (accept_q),
      .mismatch_o(mismatch[4])
  );

  trl_tmr_reg #(
      .WIDTH($bits(cmd_t))
  ) u_cmd (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (cmd_d),
      .q_o       (cmd_q),
      .mismatch_o(mismatch[5])
  );

  trl_tmr_reg #(
      .WIDTH($bits(crc_t))
  ) u_crc (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (crc_d != crc_q),
      .d_i       (crc_d),
      .q_o       (crc_q),
      .mismatch_o(mismatch[6])
  );

  trl_tmr_reg #(
      .WIDTH(8)
  ) u_result (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (result_d != result_q),
      .d_i       (result_d),
      .q_o       (result_q),
      .mismatch_o(mismatch[7])
  );

  // Health events from flops, one cycle after the step.
  trl_tmr_reg #(
      .WIDTH($bits(event_t))
  ) u_evt (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (evt_d),
      .q_o       (evt_q),
      .mismatch_o(mismatch[8])
  );

  // ---------------------------------------------------------------- outputs
  // Loads only when the step changes a value, so that backdoor values stand until then.
  assign quar_en_o        = step_i && (quar_d != quarantined_i);
  assign quar_d_o         = quar_d;
  assign sel_en_o         = step_i && (sel_d != sel_staging_i);
  assign sel_d_o          = sel_d;
  assign target_en_o      = step_i && ((tv_d != target_valid_i) || (tgt_d != target_i));
  assign target_valid_d_o = tv_d;
  assign target_d_o       = tgt_d;

  assign clear_start_o    = clr_start;
  assign clear_cmd_o      = clr_cmd;
  assign clear_bank_o     = clr_bank;

  assign state_o          = st_q;
  assign crc_written_o    = crc_q.crc_written;
  assign stage_crc_o      = crc_q.crc;
  assign result_o         = result_q;
  assign commit_err_o     = evt_q.commit_err;
  assign commit_code_o    = evt_q.code;
  assign wdog_trip_o      = evt_q.wdog_trip;
  assign mismatch_o       = |mismatch;
endmodule
