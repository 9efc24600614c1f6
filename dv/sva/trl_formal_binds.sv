// Binds of the formal-proof properties into the commit FSM (trl_formal_props.sv), the check and the
// context store (trl_formal_ctx_props.sv), so the Verilator sims check what SymbiYosys proves; the
// packer's are bound in trl_formal_pack_bind.sv.

bind trl_ctx_commit trl_formal_commit_props #(
    .SPEC_CHECK  (1'b1),
    .FORCE_EXEMPT(1'b1)  // ctx_wdog_force writes two copies of the state
) u_formal_commit (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .step_i        (step_i),
    .bc_zero_i     (bc_zero_i),
    .cmd_req_i     (cmd_req_i),
    .cmd_ok_i      (cmd_ok_o),
    .cmd_accept_i  (cmd_accept_i),
    .cmd_commit_i  (cmd_commit_i),
    .wr_data_i     (wr_data_i),
    .state_i       (state_o),
    .crc_written_i (crc_written_o),
    .stage_uncorr_i(stage_uncorr_i),
    .check_done_i  (u_check.done_o),
    .check_code_i  (u_check.code_o),
    .state_copies_i({u_state.copy_q[2], u_state.copy_q[1], u_state.copy_q[0]}),
    .checking_ok_o (),
    .armed_ok_o    (),
    .swap_ok_o     (),
    .history_ok_o  (),
    .kill_ok_o     (),
    .uncorr_ok_o   (),
    .copies_ok_o   ()
);

// Context store (trl_formal_ctx_props.sv): the check against its plain reference, the commit FSM's
// step bounds and command effects, the views and their ownership.
bind trl_ctx_check trl_formal_check_props #(
    .REF_CRC(1'b1)
) u_formal_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_i),
    .open_i         (open_i),
    .row_i          (row_i),
    .data_i         (data_i),
    .uncorr_i       (uncorr_i),
    .stage_crc_i    (stage_crc_i),
    .crc_written_i  (crc_written_i),
    .done_i         (done_o),
    .code_i         (code_o),
    .crc_update_i   (s1_q.take),
    .crc_restart_i  (restart),
    .crc_rewind_i   (rewind),
    .crc_q_i        (crc_q),
    .crc_d_i        (crc_d),
    .crc_step_o     (),
    .row_update_ok_o(),
    .update_ok_o    (),
    .crc_hold_ok_o  (),
    .result_ok_o    (),
    .contract_ok_o  ()
);

bind trl_ctx trl_formal_progress_props #(
    .FORCE_EXEMPT(1'b1)  // forced states, module state and target written by backdoor
) u_formal_progress (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .step_i        (step[STEP_COMMIT]),
    .cmd_accept_i  (cmd_accept),
    .cmd_req_i     (acc.req_wdata),
    .cmd_commit_i  (cmd_commit),
    .wr_data_i     (acc.wr_data),
    .state_i       (commit_state),
    .state_copies_i({u_commit.u_state.copy_q[2], u_commit.u_state.copy_q[1], u_commit.u_state.copy_q[0]}),
    .result_i      (result),
    .crc_written_i (crc_written),
    .quarantined_i (quarantined),
    .sel_staging_i (sel_staging),
    .target_valid_i(commit_target.valid),
    .target_i      (commit_target.target),
    .clear_start_i (clr_start),
    .clear_cmd_i   (clr_cmd),
    .clear_bank_i  (clr_start_bank),
    .clear_done_i  (clr_done),
    .seq_ok_o      (),
    .seq_bound_ok_o(),
    .effect_ok_o   (),
    .clear_ok_o    (),
    .owner_ok_o    ()
);

bind trl_ctx trl_formal_view_props #(
    .FORCE_EXEMPT(1'b1)  // select or target written by backdoor
) u_formal_view (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .locked_i      (timing.locked),
    .phase_i       (timing.phase),
    .row_i         (stream.row),
    .l1_sel_i      (stream.l1_sel_staging),
    .l2_sel_i      (stream.l2_sel_staging),
    .l1_word_i     (stream.l1_word),
    .l1_param_i    (stream.l1_param),
    .l1_uncorr_i   (stream.l1_uncorr),
    .l2_word_i     (stream.l2_word),
    .l2_param_i    (stream.l2_param),
    .l2_uncorr_i   (stream.l2_uncorr),
    .bank_data_i   (dec_data_q),
    .bank_uncorr_i (dec_uncorr_q),
    .flags_on_i    (clear_done),
    .target_valid_i(commit_target.valid),
    .target_i      (commit_target.target),
    .sel_staging_i (sel_staging),
    .target_en_i   (target_en),
    .sel_en_i      (sel_en),
    .state_i       (commit_state),
    .view_ok_o     (),
    .owner_ok_o    (),
    .row_ok_o      ()
);
