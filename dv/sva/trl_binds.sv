// Bind statements for the checkers of dv/sva: top-level ports and the unit hand-over interfaces.
// The module state and register bus are reached by their Test access names.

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
