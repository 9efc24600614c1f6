// Health events from the units to trl_health, and the counter read/clear port of the register file.
interface trl_health_if;
  import trl_pkg::*;

  // events, one-cycle pulses
  logic [NUM_MODULES-1:0] frame_err;  // arrival with a missing beat
  logic fc_code_err;  // strobe with a code outside the table
  logic fc_phase_err;  // strobe off phase 0 after lock
  logic train_drop;  // one lane frame replaced by training (N packets dropped)
  logic mismatch_fc;  // voter mismatch in a unit's triplicated state
  logic mismatch_in;
  logic mismatch_mac;
  logic mismatch_fmt;
  logic mismatch_ctx;
  logic mismatch_pack;
  logic mismatch_regs;
  logic [NUM_MODULES-1:0] ctx_corr;  // corrected-word event of a module's bank
  logic [NUM_MODULES-1:0] ctx_uncorr;  // uncorrectable-word event
  logic reg_err;  // register refusal recorded
  logic commit_err;  // commit check failure or abort
  logic wdog_trip;
  logic [3:0] wdog_fsm;  // FSM id of the trip
  logic i2c_err;
  logic ctx_ready;  // post-reset bank clear done: events count from here on
  // register file access: combinational read, one-cycle clear pulse
  logic [REG_ADDR_BITS-1:0] rd_addr;
  logic [DATA_BITS-1:0] rd_data;
  logic rd_hit;  // rd_addr is a health register
  logic clr;  // write to the register at rd_addr (clears it)
  logic [ERR_STATUS_BITS-1:0] err_status;  // sticky, to REG_ERR_STATUS
  logic [ERR_STATUS_BITS-1:0] err_status_clr;  // write-1-to-clear from the register file

  modport health(
      input frame_err,
      input fc_code_err,
      input fc_phase_err,
      input train_drop,
      input mismatch_fc,
      input mismatch_in,
      input mismatch_mac,
      input mismatch_fmt,
      input mismatch_ctx,
      input mismatch_pack,
      input mismatch_regs,
      input ctx_corr,
      input ctx_uncorr,
      input reg_err,
      input commit_err,
      input wdog_trip,
      input wdog_fsm,
      input i2c_err,
      input ctx_ready,
      input rd_addr,
      output rd_data,
      output rd_hit,
      input clr,
      output err_status,
      input err_status_clr
  );
  modport in(output frame_err, output mismatch_in);
  modport mac(output mismatch_mac);
  modport fmt(output mismatch_fmt);
  modport fc(output fc_code_err, output fc_phase_err, output mismatch_fc);
  modport pack(output train_drop, output mismatch_pack);
  modport ctx(
      output ctx_corr,
      output ctx_uncorr,
      output commit_err,
      output wdog_trip,
      output wdog_fsm,
      output mismatch_ctx,
      output ctx_ready
  );
  modport regs(
      output mismatch_regs,
      output reg_err,
      output i2c_err,
      output rd_addr,
      input rd_data,
      input rd_hit,
      output clr,
      input err_status,
      output err_status_clr
  );
endinterface
