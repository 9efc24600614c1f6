// Binds of the I2C target checker and of the target's and filter's own assertions, read by the
// top-level bench and the unit bench (dv/unit), which has trl_i2c_target alone.

bind trl_i2c_target trl_i2c_checker u_i2c_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .i2c_scl_i   (i2c_scl_i),
    .i2c_sda_i   (i2c_sda_i),
    .i2c_sda_oe_o(i2c_sda_oe_o),
    .i2c_addr_i  (i2c_addr_i),
    .req_valid_i (bus.req_valid),
    .req_write_i (bus.req_write),
    .req_addr_i  (bus.req_addr),
    .req_wdata_i (bus.req_wdata),
    .rsp_valid_i (bus.rsp_valid),
    .rsp_ok_i    (bus.rsp_ok),
    .rsp_err_i   (bus.rsp_err),
    .rsp_rdata_i (bus.rsp_rdata),
    .err_valid_i (err_valid_o),
    .err_code_i  (err_code_o),
    .err_addr_i  (err_addr_o),
    .wdog_trip_i (wdog_trip_o),
    .mismatch_i  (mismatch_o)
);

bind trl_i2c_target trl_i2c_target_sva u_target_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .i2c_sda_oe_i(i2c_sda_oe_o),
    .drive_q_i   (ctl_q.drive),
    .drive_d_i   (ctl_d.drive),
    .in_rx_ack_i (ctl_q.state == ST_RX_ACK),
    .in_tx_i     (ctl_q.state == ST_TX),
    .in_idle_i   (ctl_q.state == ST_IDLE),
    .in_quiet_i  ((ctl_q.state == ST_IDLE) || (ctl_q.state == ST_IGNORE) || (ctl_q.state == ST_HOLD)),
    .req_i       (ctl_q.req),
    .wait_rsp_i  (ctl_q.wait_rsp),
    .read_i      (ctl_q.read),
    .kind_data_i (ctl_q.kind == BK_DATA),
    .lane_last_i (ctl_q.lane == LAST_LANE),
    .lane_zero_i (ctl_q.lane == '0),
    .bits_zero_i (ctl_q.bits == '0),
    .ptr_i       (ctl_q.ptr),
    .scl_i       (scl),
    .sda_i       (sda),
    .sda_edge_i  (sda_edge),
    .scl_fall_i  (scl_fall),
    .scl_edge_i  (scl_edge),
    .start_cond_i(start_cond),
    .stop_cond_i (stop_cond),
    .trip_i      (trip),
    .rsp_now_i   (rsp_now),
    .rsp_lost_i  (rsp_lost),
    .wdog_trip_i (wdog_trip_o),
    .err_code_i  (err_code_o)
);

bind trl_i2c_filter trl_i2c_filter_sva #(
    .DELAY        (DELAY),
    .SPIKE_SAMPLES(SPIKE_SAMPLES)
) u_filter_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .sample_i   (delayed),
    .has_level_i(filt_q.has_level),
    .level_i    (level_o),
    .edge_i     (edge_o)
);
