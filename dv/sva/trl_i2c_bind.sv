// Bind of the I2C target checker, read by the top-level bench and the unit bench (dv/unit), which
// has trl_i2c_target alone.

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
