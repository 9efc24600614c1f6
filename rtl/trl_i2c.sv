// Slow-control unit: the register bus and the register file. The I2C bus engine that masters
// reg_bus is not yet built; until then tests drive reg_bus by force.
module trl_i2c
  import trl_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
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

  // Idle master: continuous assignments that a test's force overrides.
  assign reg_bus.req_valid = 1'b0;
  assign reg_bus.req_write = 1'b0;
  assign reg_bus.req_addr = '0;
  assign reg_bus.req_wdata = '0;

  assign i2c_sda_oe_o = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  // I2C bus engine not yet built.
  logic unused_i2c;
  assign unused_i2c = ^{i2c_scl_i, i2c_sda_i, i2c_addr_i, reg_bus.rsp_valid, reg_bus.rsp_ok,
                        reg_bus.rsp_err, reg_bus.rsp_rdata};
  /* verilator lint_on UNUSEDSIGNAL */

  trl_regfile u_regfile (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .timing(timing),
      .bus   (reg_bus),
      .cfg   (cfg),
      .ctx   (ctx),
      .health(health)
  );
endmodule
