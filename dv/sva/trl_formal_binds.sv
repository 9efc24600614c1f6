// Binds of the formal-proof properties (trl_formal_props.sv) into the packer and the commit FSM,
// so the Verilator sims check what SymbiYosys proves at N = 3.

bind trl_pack trl_formal_pack_props #(
    // D_m width of the build (Packer, deficit table)
    .LEVEL_BITS((trl_pkg::NUM_MODULES == 12) ? 18 : (trl_pkg::NUM_MODULES == 4) ? 7 : 6)
) u_formal_pack (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .desc_valid_i (desc.valid),
    .desc_i       (desc.desc),
    .xmeta_i      (desc.xmeta),
    .lane_data_i  (lane_data_o),
    .lane_sof_i   (lane_sof_o),
    .level_c0_i   (u_alloc.u_level.copy_q[0]),
    .level_c1_i   (u_alloc.u_level.copy_q[1]),
    .level_c2_i   (u_alloc.u_level.copy_q[2]),
    .start_c0_i   (u_alloc.u_start.copy_q[0]),
    .start_c1_i   (u_alloc.u_start.copy_q[1]),
    .start_c2_i   (u_alloc.u_start.copy_q[2]),
    .sof_ok_o     (),
    .frame_check_o(),
    .train_check_o(),
    .fit_ok_o     (),
    .min_ok_o     (),
    .once_ok_o    (),
    .cap_ok_o     (),
    .train_ok_o   (),
    .level_ok_o   (),
    .start_ok_o   ()
);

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
