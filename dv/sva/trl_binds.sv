// Bind statements for the checkers of dv/sva: top-level ports and the unit hand-over interfaces.
// The module state, commit state, banks and register bus are reached by their Test access names.

bind trl_top trl_top_checker u_top_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_valid_i     (in_valid_i),
    .in_data_i      (in_data_i),
    .fc_strobe_i    (fc_strobe_i),
    .fc_code_i      (fc_code_i),
    .lane_data_o    (lane_data_o),
    .lane_sof_o     (lane_sof_o),
    .i2c_scl_i      (i2c_scl_i),
    .i2c_sda_i      (i2c_sda_i),
    .i2c_sda_oe_o   (i2c_sda_oe_o),
    .i2c_addr_i     (i2c_addr_i),
    .alarm_o        (alarm_o),
    .quarantined_i  (u_ctx.u_quarantine.q_o),
    .reg_req_valid_i(u_i2c.reg_bus.req_valid),
    .reg_req_write_i(u_i2c.reg_bus.req_write),
    .reg_req_addr_i (u_i2c.reg_bus.req_addr),
    .reg_req_wdata_i(u_i2c.reg_bus.req_wdata),
    .reg_rsp_valid_i(u_i2c.reg_bus.rsp_valid),
    .reg_rsp_ok_i   (u_i2c.reg_bus.rsp_ok)
);

bind trl_mac trl_mac_checker u_mac_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .locked_i           (timing.locked),
    .phase_i            (timing.phase),
    .act_valid_i        (act.valid),
    .act_fmeta_i        (act.fmeta),
    .act_xmeta_i        (act.xmeta),
    .lat_valid_i        (lat.valid),
    .lat_fmeta_i        (lat.fmeta),
    .lat_xmeta_i        (lat.xmeta),
    .l1_sel_staging_i   (ctx.l1_sel_staging),
    .l2_sel_staging_i   (ctx.l2_sel_staging),
    .sel_staging_voted_i(trl_top.u_ctx.u_sel_staging.q_o)
);

bind trl_fmt trl_fmt_checker u_fmt_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .locked_i       (timing.locked),
    .phase_i        (timing.phase),
    .lat_valid_i    (lat.valid),
    .lat_latent_i   (lat.latent),
    .lat_threshold_i(lat.threshold),
    .lat_fmeta_i    (lat.fmeta),
    .lat_xmeta_i    (lat.xmeta),
    .desc_valid_i   (desc.valid),
    .desc_i         (desc.desc),
    .desc_xmeta_i   (desc.xmeta)
);

bind trl_pack trl_pack_checker u_pack_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .locked_i    (timing.locked),
    .phase_i     (timing.phase),
    .desc_valid_i(desc.valid),
    .desc_i      (desc.desc),
    .xmeta_i     (desc.xmeta),
    .lane_data_i (lane_data_o),
    .lane_sof_i  (lane_sof_o),
    .train_drop_i(health.train_drop)
);

bind trl_ctx trl_ctx_checker u_ctx_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .locked_i      (timing.locked),
    .phase_i       (timing.phase),
    .xing_start_i  (timing.xing_start),
    .bc_zero_next_i(timing.bc_zero_next),
    .row_i         (stream.row),
    .l1_sel_i      (stream.l1_sel_staging),
    .l2_sel_i      (stream.l2_sel_staging),
    .l1_word_i     (stream.l1_word),
    .l1_param_i    (stream.l1_param),
    .l1_corr_i     (stream.l1_corr),
    .l1_uncorr_i   (stream.l1_uncorr),
    .l2_word_i     (stream.l2_word),
    .l2_param_i    (stream.l2_param),
    .l2_corr_i     (stream.l2_corr),
    .l2_uncorr_i   (stream.l2_uncorr),
    .commit_err_i  (health.commit_err),
    .commit_code_i (health.commit_code),
    .wdog_trip_i   (health.wdog_trip_ctx),
    .wdog_fsm_i    (health.wdog_fsm_ctx),
    .ctx_ready_i   (health.ctx_ready),
    .req_valid_i   (trl_top.u_i2c.reg_bus.req_valid),
    .req_write_i   (trl_top.u_i2c.reg_bus.req_write),
    .req_addr_i    (trl_top.u_i2c.reg_bus.req_addr),
    .req_wdata_i   (trl_top.u_i2c.reg_bus.req_wdata),
    .rsp_valid_i   (trl_top.u_i2c.reg_bus.rsp_valid),
    .rsp_ok_i      (trl_top.u_i2c.reg_bus.rsp_ok),
    .rsp_err_i     (trl_top.u_i2c.reg_bus.rsp_err),
    .rsp_rdata_i   (trl_top.u_i2c.reg_bus.rsp_rdata),
    .state_c0_i    (u_commit.u_state.copy_q[0]),
    .state_c1_i    (u_commit.u_state.copy_q[1]),
    .state_c2_i    (u_commit.u_state.copy_q[2]),
    .target_c0_i   (u_commit_target.copy_q[0]),
    .target_c1_i   (u_commit_target.copy_q[1]),
    .target_c2_i   (u_commit_target.copy_q[2]),
    .quar_c0_i     (u_quarantine.copy_q[0]),
    .quar_c1_i     (u_quarantine.copy_q[1]),
    .quar_c2_i     (u_quarantine.copy_q[2])
);

// trl_i2c_target: bound in trl_i2c_bind.sv, which the unit bench reads as well.
