// Formal harness of trl_ctx_commit (build TRL_BUILD_FORMAL3): free commands, STAGE_CRC writes,
// staging rows and flags on the crossing schedule; module state and pending write modelled here.
// FREE_CHECK: trl_ctx_check is replaced by trl_formal_check_free, whose result is check_*_q below.
// PROGRESS: the real clear engine replaces clear_*_i; step bounds, command effects and ownership.
module trl_formal_commit
  import trl_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    lock_i,
    input logic                                    open_i,         // post-reset clear done
    input logic                                    bc_zero_i,
    input logic          [BC_BITS-1:0]             orbit_len_i,
    input logic          [DATA_BITS-1:0]           cmd_req_i,      // data of a CTX_CMD request
    input logic                                    cmd_try_i,      // a CTX_CMD write is requested
    input logic                                    crc_try_i,      // a STAGE_CRC write is requested
    input logic          [DATA_BITS-1:0]           crc_data_i,
    input logic          [NUM_BANKS-1:0]           bank_uncorr_i,  // own banks, per crossing
    input logic          [CTX_WORDS-1:0][DATA_BITS-1:0] stage_data_i,
    input logic          [CTX_WORDS-1:0]           stage_uncorr_i,
    input logic                                    clear_busy_i,
    input logic                                    clear_free_i,
    input logic                                    check_fire_i,   // FREE_CHECK: result ready now
    input logic          [7:0]                     check_code_i    // FREE_CHECK: its code
);
  localparam int unsigned LAST_PHASE = CYCLES_PER_XING - 1;

  // ---------------------------------------------------------------- reset, timing
  logic [1:0] rst_cnt_q = '0;  // formal initial state: reset for the first cycles
  logic rst_n;
  logic locked_q;
  logic first_xing_q;  // crossing 0: no step at its phase 0
  logic open_q;
  logic [PHASE_BITS-1:0] phase_q;
  logic step;
  logic [ROW_BITS-1:0] stage_row;

  assign rst_n = rst_cnt_q == 2'd3;

  always_ff @(posedge clk_i) begin
    if (!rst_n) rst_cnt_q <= rst_cnt_q + 2'd1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      first_xing_q <= 1'b1;
      open_q <= 1'b0;
      phase_q <= '0;
    end else begin
      if (!locked_q) begin
        locked_q <= lock_i;
      end else begin
        phase_q <= (phase_q == PHASE_BITS'(LAST_PHASE)) ? '0 : phase_q + PHASE_BITS'(1);
        if (phase_q == PHASE_BITS'(LAST_PHASE)) first_xing_q <= 1'b0;
        if (open_i) open_q <= 1'b1;
      end
    end
  end

  assign step = locked_q && !first_xing_q && phase_q == '0;  // step k ends (k+1, 0)
  assign stage_row = (phase_q >= PHASE_BITS'(STREAM_LAT)) ?
      ROW_BITS'(phase_q - PHASE_BITS'(STREAM_LAT)) :
      ROW_BITS'(phase_q + PHASE_BITS'(CYCLES_PER_XING - STREAM_LAT));

  // Staging uncorrectable in crossing k, given with step k (the other banks free).
  logic stage_xing_uncorr_q;
  logic stage_xing_uncorr;
  logic [NUM_BANKS-1:0] xing_uncorr;

  assign stage_xing_uncorr = stage_xing_uncorr_q || (phase_q == PHASE_BITS'(LAST_PHASE) && stage_uncorr_i != '0);
  always_ff @(posedge clk_i) begin
    if (!rst_n || phase_q == PHASE_BITS'(LAST_PHASE)) stage_xing_uncorr_q <= 1'b0;
    else if (stage_uncorr_i != '0) stage_xing_uncorr_q <= 1'b1;
  end
  always_ff @(posedge clk_i) begin
    if (phase_q == PHASE_BITS'(LAST_PHASE)) begin
      xing_uncorr <= bank_uncorr_i;
      xing_uncorr[STAGING_BANK] <= stage_xing_uncorr;
    end
  end

  // ---------------------------------------------------------------- register file: one pending write
  // A write requested on phases 0..8 commits at the end of phase 9 of its crossing, one on phase 9
  // at the end of the next crossing's phase 9.
  logic cmd_ok;
  logic stage_open;
  logic cmd_accept;
  logic crc_accept;
  logic pend_q;
  logic pend_cmd_q;  // CTX_CMD, else STAGE_CRC
  logic pend_late_q;  // requested on phase 9
  logic [DATA_BITS-1:0] pend_data_q;
  logic pend_commit;

  assign cmd_accept = locked_q && cmd_try_i && cmd_ok && !pend_q;
  assign crc_accept = locked_q && crc_try_i && !cmd_try_i && stage_open && !pend_q;
  assign pend_commit = pend_q && !pend_late_q && phase_q == PHASE_BITS'(LAST_PHASE);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      pend_cmd_q <= 1'b0;
      pend_late_q <= 1'b0;
      pend_data_q <= '0;
    end else if (cmd_accept || crc_accept) begin
      pend_q <= 1'b1;
      pend_cmd_q <= cmd_accept;
      pend_late_q <= phase_q == PHASE_BITS'(LAST_PHASE);
      pend_data_q <= cmd_accept ? cmd_req_i : crc_data_i;
    end else if (pend_commit) begin
      pend_q <= 1'b0;
    end else if (phase_q == PHASE_BITS'(LAST_PHASE)) begin
      pend_late_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- module state (voted registers)
  logic [NUM_MODULES-1:0] quar_q;
  logic [NUM_MODULES-1:0] sel_q;
  logic target_valid_q;
  logic [MODULE_IDX_BITS-1:0] target_q;
  logic quar_en;
  logic [NUM_MODULES-1:0] quar_d;
  logic sel_en;
  logic [NUM_MODULES-1:0] sel_d;
  logic target_en;
  logic target_valid_d;
  logic [MODULE_IDX_BITS-1:0] target_d;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      quar_q <= '1;  // every module quarantined after reset
      sel_q <= '0;
      target_valid_q <= 1'b0;
      target_q <= '0;
    end else begin
      if (quar_en) quar_q <= quar_d;
      if (sel_en) sel_q <= sel_d;
      if (target_en) begin
        target_valid_q <= target_valid_d;
        target_q <= target_d;
      end
    end
  end

  // ---------------------------------------------------------------- free check result
  // Port contract of trl_ctx_check: done_o and code_o hold from the result to the next start_i.
  logic check_start;
  logic check_done_q;
  logic [7:0] check_code_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || check_start) begin
      check_done_q <= 1'b0;
      check_code_q <= '0;
    end else if (!check_done_q && check_fire_i) begin
      check_done_q <= 1'b1;
      check_code_q <= check_code_i;
    end
  end

  // ---------------------------------------------------------------- clear engine
  logic clear_busy;
  logic clear_free;
  logic clear_start;
  logic clear_cmd;
  logic [BANK_IDX_BITS-1:0] clear_bank;
  logic clear_done;

`ifdef PROGRESS
  trl_ctx_clear u_clear (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .rst_tmr_ni   ({TMR_COPIES{rst_n}}),
      .step_i       (step),
      .stamp_i      (locked_q && phase_q == PHASE_BITS'(1)),
      .locked_i     (locked_q),
      .phase_i      (phase_q),
      .quarantined_i(quar_q),
      .start_i      (clear_start),
      .start_cmd_i  (clear_cmd),
      .start_bank_i (clear_bank),
      .busy_o       (clear_busy),
      .free_o       (clear_free),
      .done_o       (clear_done),
      .clear_bank_o (),
      .job_bank_o   (),
      .wr_en_o      (),
      .wr_row_o     (),
      .wdog_trip_o  (),
      .mismatch_o   ()
  );
`else
  assign clear_busy = clear_busy_i;
  assign clear_free = clear_free_i;
  assign clear_done = 1'b0;
`endif

  // ---------------------------------------------------------------- design
  commit_state_e state;
  logic crc_written;
  logic [7:0] result;

  trl_ctx_commit u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .rst_tmr_ni      ({TMR_COPIES{rst_n}}),
      .step_i          (step),
      .open_i          (open_q),
      .run_i           (locked_q),
      .bc_zero_i       (bc_zero_i),
      .orbit_len_i     (orbit_len_i),
      .cmd_req_i       (cmd_req_i),
      .cmd_ok_o        (cmd_ok),
      .cmd_accept_i    (cmd_accept),
      .cmd_commit_i    (pend_commit && pend_cmd_q),
      .crc_commit_i    (pend_commit && !pend_cmd_q),
      .wr_data_i       (pend_data_q),
      .stage_open_o    (stage_open),
      .quarantined_i   (quar_q),
      .sel_staging_i   (sel_q),
      .target_valid_i  (target_valid_q),
      .target_i        (target_q),
      .quar_en_o       (quar_en),
      .quar_d_o        (quar_d),
      .sel_en_o        (sel_en),
      .sel_d_o         (sel_d),
      .target_en_o     (target_en),
      .target_valid_d_o(target_valid_d),
      .target_d_o      (target_d),
      .align_ok_o      (),
      .xing_uncorr_i   (xing_uncorr),
      .stage_row_i     (stage_row),
      .stage_data_i    (stage_data_i),
      .stage_uncorr_i  (stage_uncorr_i),
      .copy_o          (),
      .clear_busy_i    (clear_busy),
      .clear_free_i    (clear_free),
      .clear_start_o   (clear_start),
      .clear_cmd_o     (clear_cmd),
      .clear_bank_o    (clear_bank),
      .state_o         (state),
      .crc_written_o   (crc_written),
      .stage_crc_o     (),
      .result_o        (result),
      .commit_err_o    (),
      .commit_code_o   (),
      .wdog_trip_o     (),
      .mismatch_o      ()
  );

  assign check_start = u_dut.u_check.start_i;

  // ---------------------------------------------------------------- properties
  logic checking_ok;
  logic armed_ok;
  logic swap_ok;
  logic kill_ok;
  logic uncorr_ok;
  logic history_ok;
  logic copies_ok;

  trl_formal_commit_props #(
`ifdef FREE_CHECK
      .SPEC_CHECK(1'b0)
`else
      .SPEC_CHECK(1'b1)
`endif
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .step_i        (step),
      .bc_zero_i     (bc_zero_i),
      .cmd_req_i     (cmd_req_i),
      .cmd_ok_i      (cmd_ok),
      .cmd_accept_i  (cmd_accept),
      .cmd_commit_i  (pend_commit && pend_cmd_q),
      .wr_data_i     (pend_data_q),
      .state_i       (state),
      .crc_written_i (crc_written),
      .stage_uncorr_i(stage_uncorr_i),
      .check_done_i  (u_dut.u_check.done_o),
      .check_code_i  (u_dut.u_check.code_o),
      .state_copies_i({u_dut.u_state.copy_q[2], u_dut.u_state.copy_q[1], u_dut.u_state.copy_q[0]}),
      .checking_ok_o (checking_ok),
      .armed_ok_o    (armed_ok),
      .swap_ok_o     (swap_ok),
      .history_ok_o  (history_ok),
      .kill_ok_o     (kill_ok),
      .uncorr_ok_o   (uncorr_ok),
      .copies_ok_o   (copies_ok)
  );

  // PROGRESS: these are assumed, as commit_free proves them with free clear inputs (a superset of
  // the real engine's behaviour).
`ifdef PROGRESS
`define COMMIT_RULE assume
`else
`define COMMIT_RULE assert
`endif
  always_comb begin
    // the harness's own state, for the induction
    if (rst_n) begin
      `COMMIT_RULE (phase_q < PHASE_BITS'(CYCLES_PER_XING));
      `COMMIT_RULE (locked_q || (phase_q == '0 && first_xing_q && !open_q && !pend_q));
      `COMMIT_RULE (pend_q || !pend_late_q);
      `COMMIT_RULE (!(u_props.commit_wait_q || u_props.kill_wait_q) || (pend_q && pend_cmd_q));
    end
    if (rst_n) begin
      `COMMIT_RULE (checking_ok);
      `COMMIT_RULE (armed_ok);
      `COMMIT_RULE (swap_ok);
      `COMMIT_RULE (history_ok);
      `COMMIT_RULE (kill_ok);
      `COMMIT_RULE (uncorr_ok);
`ifndef FREE_COPY
      `COMMIT_RULE (copies_ok);
`endif
    end
  end
`undef COMMIT_RULE

`ifdef PROGRESS
  logic seq_ok;
  logic seq_bound_ok;
  logic effect_ok;
  logic clear_ok;
  logic owner_ok;

  trl_formal_progress_props u_progress (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .step_i        (step),
      .cmd_accept_i  (cmd_accept),
      .cmd_req_i     (cmd_req_i),
      .cmd_commit_i  (pend_commit && pend_cmd_q),
      .wr_data_i     (pend_data_q),
      .state_i       (state),
      .state_copies_i({u_dut.u_state.copy_q[2], u_dut.u_state.copy_q[1], u_dut.u_state.copy_q[0]}),
      .result_i      (result),
      .crc_written_i (crc_written),
      .quarantined_i (quar_q),
      .sel_staging_i (sel_q),
      .target_valid_i(target_valid_q),
      .target_i      (target_q),
      .clear_start_i (clear_start),
      .clear_cmd_i   (clear_cmd),
      .clear_bank_i  (clear_bank),
      .clear_done_i  (clear_done),
      .seq_ok_o      (seq_ok),
      .seq_bound_ok_o(seq_bound_ok),
      .effect_ok_o   (effect_ok),
      .clear_ok_o    (clear_ok),
      .owner_ok_o    (owner_ok)
  );

  // Helpers for the induction, proved with the property: steps since SWAP are the FSM's own step
  // count; a waiting clear's module stays quarantined and its bank frees within 2 steps.
  logic seq_count_ok;
  logic clear_wait_ok;
  assign seq_count_ok = !u_progress.seq_on_q || !(state == CS_SWAP || state == CS_COPY ||
      state == CS_RETURN) || (32'(u_progress.seq_steps_q) == 32'(u_dut.cnt_q) && u_dut.flags_q.seq_ok);
  // A module clear waits only for steps while its module stays quarantined: one count per step, from 1 at its start.
  logic [1:0] wait_drain;
  assign wait_drain = u_clear.drain_q[u_clear.job_q.bank[MODULE_IDX_BITS-1:0]];
  assign clear_wait_ok = u_clear.state_q != 2'd3 && (u_clear.state_q != 2'd1 ||
      (32'(u_clear.job_q.bank) < NUM_MODULES && quar_q[u_clear.job_q.bank[MODULE_IDX_BITS-1:0]] &&
       32'(wait_drain) >= 32'(u_clear.wdog_q) + 1));
  // a quarantined module's frame was stamped quarantined once its crossing's stamp is past
  logic quar_drain_ok;
  always_comb begin
    quar_drain_ok = 1'b1;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      if (quar_q[m] && phase_q != PHASE_BITS'(1) && u_clear.drain_q[m] == '0) quar_drain_ok = 1'b0;
    end
  end
  // nothing runs before the post-reset clear is done; no CLEAR of the commit's own module
  logic quiet_ok;
  logic clear_target_ok;
  assign quiet_ok = open_q || (state == CS_IDLE && u_clear.state_q == 2'd0 && !u_progress.clr_wait_q &&
      !u_progress.seq_on_q);
  assign clear_target_ok = u_clear.state_q == 2'd0 || !u_clear.job_q.is_cmd ||
      32'(u_clear.job_q.bank) >= NUM_MODULES || state == CS_IDLE || state == CS_LOADING ||
      32'(target_q) != 32'(u_clear.job_q.bank);
  // an accepted CLEAR of a module waits for its step only while that module has no commit
  logic clear_pending_ok;
  logic commit_busy;
  assign commit_busy = state != CS_IDLE && state != CS_LOADING;
  assign clear_pending_ok = !(pend_q && pend_cmd_q && pend_data_q[CTX_OP_BITS-1:0] == CTX_OP_CLEAR &&
      commit_busy && 32'(pend_data_q[CTX_ARG_LSB+:CTX_ARG_BITS]) == 32'(target_q)) &&
      !(u_dut.cmd_q.valid && u_dut.cmd_q.op == CTX_OP_CLEAR && commit_busy &&
        32'(u_dut.cmd_q.arg) == 32'(target_q));
  // a CLEAR waiting for its report: the engine holds its job, its watchdog counts the same steps
  logic clear_job_ok;
  assign clear_job_ok = !u_progress.clr_wait_q || clear_done || (u_clear.state_q != 2'd0 &&
      u_clear.job_q.is_cmd && 32'(u_clear.wdog_q) == 32'(u_progress.clr_steps_q) &&
      u_progress.clr_staging_q == (32'(u_clear.job_q.bank) == STAGING_BANK));

  always_comb begin
    if (rst_n) begin
`ifdef PROGRESS_BOUND
      assert (seq_bound_ok);
      assert (seq_count_ok);
      assert (clear_wait_ok);
      assert (quar_drain_ok);
      assert (quiet_ok);
      assert (clear_target_ok);
      assert (clear_pending_ok);
`elsif PROGRESS_CLEAR
      assert (clear_ok);
      assert (clear_wait_ok);
      assert (clear_job_ok);
      assert (quar_drain_ok);
      assert (quiet_ok);
      assert (clear_target_ok);
      assert (clear_pending_ok);
`elsif PROGRESS_SEQ
      assert (seq_ok);
      assert (seq_count_ok);
`else
      assert (effect_ok);
      assert (owner_ok);
`endif
    end
  end
`endif

`ifdef COVER
  always_comb begin
    if (rst_n) cover (state == CS_SWAP);
  end
`endif
endmodule
