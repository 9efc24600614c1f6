// Slow-control unit: the I2C target mastering the register bus, and the register file. While the
// I2C bus is idle the target drives no request, so tests may also force reg_bus.req_*.
module trl_i2c
  import trl_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  tmr_rst_t                 rst_tmr_ni,    // one per TMR copy
    input  logic                     i2c_scl_i,
    input  logic                     i2c_sda_i,
    output logic                     i2c_sda_oe_o,
    input  logic               [6:0] i2c_addr_i,
           trl_timing_if.unit        timing,
           trl_cfg_if.regs           cfg,
           trl_ctx_acc_if.regs       ctx,
           trl_health_if.regs        health
);
  trl_reg_if reg_bus ();

  logic                     i2c_err_valid;
  logic [              7:0] i2c_err_code;
  logic [REG_ADDR_BITS-1:0] i2c_err_addr;
  logic                     i2c_wdog_trip;
  logic                     i2c_mismatch;

  trl_i2c_target u_target (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_tmr_ni  (rst_tmr_ni),
      .i2c_scl_i   (i2c_scl_i),
      .i2c_sda_i   (i2c_sda_i),
      .i2c_sda_oe_o(i2c_sda_oe_o),
      .i2c_addr_i  (i2c_addr_i),
      .bus         (reg_bus),
      .err_valid_o (i2c_err_valid),
      .err_code_o  (i2c_err_code),
      .err_addr_o  (i2c_err_addr),
      .wdog_trip_o (i2c_wdog_trip),
      .mismatch_o  (i2c_mismatch)
  );

  trl_regfile u_regfile (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rst_tmr_ni     (rst_tmr_ni),
      .timing         (timing),
      .bus            (reg_bus),
      .cfg            (cfg),
      .ctx            (ctx),
      .health         (health),
      .i2c_err_i      (i2c_err_valid),
      .i2c_code_i     (i2c_err_code),
      .i2c_addr_i     (i2c_err_addr),
      .i2c_wdog_trip_i(i2c_wdog_trip),
      .i2c_mismatch_i (i2c_mismatch)
  );
endmodule
