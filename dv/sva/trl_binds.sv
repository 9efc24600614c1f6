// Bind statements for the checkers of dv/sva: top-level ports, the unit hand-over interfaces and
// the units' own assertions (trl_<unit>_sva, which read internal signals through the bind). The
// module state, commit state, banks and register bus are reached by their Test access names.
// The I2C target's and the packer's binds are in their own files, shared with the unit benches.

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
    .reg_rsp_ok_i   (u_i2c.reg_bus.rsp_ok),
`ifdef TB_FC_NETLIST
    .phase_restart_i(1'b0)  // trl_fc is its netlist; that bench runs smoke only, no restart
`else
    .phase_restart_i(u_fc.phase_q > trl_pkg::PHASE_BITS'(trl_pkg::CYCLES_PER_XING - 1))
`endif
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


// ---------------------------------------------------------------- units' own assertions
`ifndef TB_FC_NETLIST  // trl_fc as its netlist has no internals to bind to
bind trl_fc trl_fc_sva u_fc_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fc_strobe_i   (fc_strobe_i),
    .fc_code_i     (fc_code_i),
    .locked_i      (locked_q),
    .phase_i       (phase_q),
    .phase_voted_i (phase_voted),
    .phase_due_i   (phase_due),
    .due_mismatch_i(mm_phase_due),
    .mismatch_fc_i (health.mismatch_fc),
    .phase_d_i     (phase_d),
    .phase_due_d_i (phase_due_d),
    .fc_code_err_i (health.fc_code_err),
    .fc_phase_err_i(health.fc_phase_err),
    .run_len_i     (run_q.len),
    .phase_trip_i  (phase_trip),
    .wdog_trip_i   (health.wdog_trip_fc),
    .wdog_fsm_i    (health.wdog_fsm_fc),
    .bc_zero_next_i(timing.bc_zero_next),
    .evt_en_i      (evt_en),
    .evt_bc_d_i    (evt_d.bc),
    .evt_train_d_i (evt_d.train),
    .link_reset_i  (cmd_q.link_reset),
    .train_left_i  (train_left_q),
    .train_wdog_i  (train_wdog_q),
    .train_trip_i  (train_trip)
);
`endif

bind trl_in trl_in_sva u_in_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .locked_i     (timing.locked),
    .phase_i      (timing.phase),
    .evt_test_i   (timing.evt.test),
    .act_valid_i  (act.valid),
    .ring_wr_en_i (wr_en),
    .act_en_i     (act_en),
    .act_beat_i   (act_beat),
    .act_pattern_i(act_pattern),
    .frame_err_i  (health.frame_err)
);

bind trl_ram_1r1w trl_ram_1r1w_sva #(
    .ADDR_BITS(ADDR_BITS)
) u_ram_sva (
    .clk_i  (clk_i),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .re_i   (re_i),
    .raddr_i(raddr_i)
);

bind trl_mac trl_mac_sva u_mac_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .locked_i        (timing.locked),
    .phase_i         (timing.phase),
    .next_phase_hot_i(next_phase_hot),
    .act_valid_i     (act.valid),
    .lat_valid_i     (lat.valid),
    .ctx_row_i       (ctx.row)
);

bind trl_fmt trl_fmt_sva u_fmt_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .locked_i    (timing.locked),
    .phase_i     (timing.phase),
    .lat_valid_i (lat.valid),
    .desc_valid_i(desc.valid),
    .desc_i      (desc.desc)
);

bind trl_ctx trl_ctx_sva u_ctx_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .locked_i         (timing.locked),
    .phase_i          (timing.phase),
    .row_i            (stream.row),
    .clear_done_i     (clear_done),
    .l1_show_staging_i(l1_show_staging),
    .l2_show_staging_i(l2_show_staging),
    .target_hit_i     (target_hit),
    .l1_word_i        (stream.l1_word),
    .l1_param_i       (stream.l1_param),
    .l2_word_i        (stream.l2_word),
    .l2_param_i       (stream.l2_param),
    .dec_data_i       (dec_data_q),
    .copy_wr_i        (copy_wr),
    .clear_wr_i       (clear_wr),
    .clr_wr_en_i      (clr_wr_en),
    .clr_job_bank_i   (clr_job_bank),
    .target_valid_i   (commit_target.valid),
    .target_i         (commit_target.target),
    .swr_en_i         (swr_en),
    .wb_grant_i       (wb_grant),
    .uncorr_copies_i  (u_dec_uncorr.copy_q)
);

bind trl_regarray trl_regarray_sva #(
    .ROWS        (ROWS),
    .ROW_IDX_BITS(ROW_IDX_BITS)
) u_regarray_sva (
    .clk_i   (clk_i),
    .rd_row_i(rd_row_i),
    .wr_en_i (wr_en_i),
    .wr_row_i(wr_row_i)
);

bind trl_ctx_scrub trl_ctx_scrub_sva u_scrub_sva (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_row_i (rd_row_i),
    .raw_row_i(raw_row_i),
    .dec_row_i(dec_row_i),
    .uncorr_i (uncorr_i),
    .wb_req_i (wb_req_o),
    .wb_row_i (wb_row_o),
    .wb_mask_i(wb_mask_o)
);

bind trl_ctx_acc trl_ctx_acc_sva u_acc_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .req_valid_i       (req_valid_i),
    .req_write_i       (req_write_i),
    .rsp_valid_i       (rsp_valid_o),
    .stage_win_commit_i(wr_commit_i && (wr_sel.kind == AK_STAGE_WIN)),
    .swr_valid_i       (swr_q.valid),
    .step_i            (step_i)
);

bind trl_ctx_clear trl_ctx_clear_sva u_clear_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .wr_en_i       (wr_en_o),
    .wr_row_i      (wr_row_o),
    .running_i     (running),
    .run_now_i     (run_now),
    .last_row_i    (last_row),
    .row_i         (row_q),
    .done_rise_i   (report_d.done && !report_q.done),
    .step_i        (step_i),
    .start_i       (start_i),
    .free_i        (free_o),
    .locked_i      (locked_i),
    .phase_forced_i(phase_forced)
);

bind trl_regfile trl_regfile_sva #(
    .PEND_BITS(PEND_BITS)
) u_regfile_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .locked_i        (timing.locked),
    .phase_i         (timing.phase),
    .req_valid_i     (bus.req_valid),
    .req_write_i     (bus.req_write),
    .rsp_valid_i     (bus.rsp_valid),
    .ctx_rd_start_i  (ctx_rd_start),
    .ctx_hit_i       (ctx_hit),
    .req_sel_ctx_i   (req_sel.kind == trl_regfile_pkg::RK_CTX),
    .ctx_req_valid_i (ctx.req_valid),
    .ctx_req_write_i (ctx.req_write),
    .ctx_wr_accept_i (ctx.wr_accept),
    .ctx_wr_ok_i     (ctx.wr_err == trl_pkg::ERR_NONE),
    .ctx_rsp_valid_i (ctx.rsp_valid),
    .ctx_rd_valid_i  (ctx_rd_q.valid),
    .ctx_rsp_late_i  (ctx_rsp_late),
    .ctx_wr_commit_i (ctx.wr_commit),
    .wr_accept_i     (wr_accept),
    .commit_i        (commit),
    .req_refused_i   (req_refused),
    .health_clr_i    (health.clr),
    .err_status_clr_i(health.err_status_clr),
    .err_code_clear_i(err_code_en && (err_code_d == '0)),
    .pend_en_i       (pend_en),
    .pend_valid_d_i  (pend_d.valid),
    .pend_ctx_i      (pend_q.sel.kind == trl_regfile_pkg::RK_CTX),
    .pend_i          (pend_q),
    .pend_valid_i    (pend_q.valid)
);

bind trl_health trl_health_sva #(
    .NUM_CNT(NUM_CNT)
) u_health_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cnt_i           (cnt_q),
    .cnt_clr_i       (cnt_clr),
    .cnt_hit_i       (cnt_hit),
    .err_status_hit_i(err_status_hit),
    .wdog_last_hit_i (wdog_last_hit),
    .ctx_ready_i     (health.ctx_ready),
    .cnt_event_i     (cnt_event_q),
    .err_set_i       (err_set_q),
    .async_err_i     (health.async_err),
    .async_code_i    (health.async_code),
    .async_addr_i    (health.async_addr),
    .wdog_trip_i     (wdog_trip),
    .wdog_id_i       (wdog_id),
    .wdog_last_i     (wdog_last)
);

bind trl_ctx_commit trl_ctx_commit_sva u_commit_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .step_i          (step_i),
    .bc_zero_i       (bc_zero_i),
    .st_q_i          (st_q),
    .st_d_i          (st_d),
    .armed_ok_q_i    (flags_q.armed_ok),
    .armed_ok_d_i    (flags_d.armed_ok),
    .chk_run_q_i     (flags_q.chk_run),
    .seq_ok_q_i      (flags_q.seq_ok),
    .seq_ok_d_i      (flags_d.seq_ok),
    .swap_block_i    (swap_block),
    .check_done_i    (check_done),
    .check_code_i    (check_code),
    .swap_entry_i    (step_i && (st_q == trl_pkg::CS_ARMED) && (st_d == trl_pkg::CS_SWAP)),
    .target_en_i     (target_en_o),
    .target_valid_d_i(target_valid_d_o),
    .cmd_commit_i    (cmd_commit_i),
    .cmd_commit_op_i (wr_data_i[trl_pkg::CTX_OP_BITS-1:0]),
    .cmd_commit_arg_i(wr_data_i[trl_pkg::CTX_ARG_LSB+:trl_pkg::CTX_ARG_BITS]),
    .cmd_pending_i   (cmd_q.valid),
    .cmd_op_i        (cmd_q.op),
    .cmd_arg_i       (cmd_q.arg),
    .cmd_ok_i        (cmd_ok_o),
    .chk_start_i     (chk_start),
    .clr_start_i     (clr_start),
    .clear_free_i    (clear_free_i)
);

bind trl_ctx_check trl_ctx_check_sva u_check_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start_i   (start_i),
    .take_i    (take),
    .cut_i     (in_cut),
    .rows_due_i(rows_due),
    .rewind_i  (rewind),
    .row_i     (row_i),
    .done_i    (done_o),
    .code_i    (code_o)
);
