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
  logic [NUM_BANKS-1:0] ctx_corr;  // write-back of a corrected word, per bank (N = staging)
  logic [NUM_BANKS-1:0] ctx_uncorr;  // row newly found uncorrectable, per bank
  logic reg_err;  // register refusal recorded
  logic commit_err;  // commit check failure or abort (not ABORT_CMD): ERR_STATUS.COMMIT
  logic [7:0] commit_code;  // its code, with commit_err
  logic wdog_trip_ctx;  // commit or clear watchdog trip
  logic [WDOG_ID_BITS-1:0] wdog_fsm_ctx;  // its FSM id
  logic wdog_trip_fc;  // training or phase watchdog trip
  logic [WDOG_ID_BITS-1:0] wdog_fsm_fc;
  logic i2c_err;  // I2C partial word or time-out recorded: ERR_STATUS.I2C
  logic wdog_trip_i2c;  // I2C target watchdog trip (ERR_CODE gets I2C_TIMEOUT from the register file)
  // asynchronous errors for ERR_CODE (commit codes, watchdog), health -> register file, one cycle
  logic async_err;
  logic [7:0] async_code;
  logic [REG_ADDR_BITS-1:0] async_addr;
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
      input commit_code,
      input wdog_trip_ctx,
      input wdog_fsm_ctx,
      input wdog_trip_fc,
      input wdog_fsm_fc,
      input i2c_err,
      input wdog_trip_i2c,
      output async_err,
      output async_code,
      output async_addr,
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
  modport fc(
      output fc_code_err,
      output fc_phase_err,
      output mismatch_fc,
      output wdog_trip_fc,
      output wdog_fsm_fc
  );
  modport pack(output train_drop, output mismatch_pack);
  modport ctx(
      output ctx_corr,
      output ctx_uncorr,
      output commit_err,
      output commit_code,
      output wdog_trip_ctx,
      output wdog_fsm_ctx,
      output mismatch_ctx,
      output ctx_ready
  );
  modport regs(
      output mismatch_regs,
      output reg_err,
      output i2c_err,
      output wdog_trip_i2c,
      output rd_addr,
      input rd_data,
      input rd_hit,
      output clr,
      input err_status,
      output err_status_clr,
      input async_err,
      input async_code,
      input async_addr
  );
endinterface
