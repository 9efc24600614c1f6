// Configuration from the triplicated register file (voted values, in force for the current crossing).
interface trl_cfg_if;
  import trl_pkg::*;

  logic [NUM_MODULES-1:0][NUM_CELLS-1:0][PED_BITS-1:0]  pedestal;
  logic [NUM_MODULES-1:0][NUM_CELLS-1:0][GAIN_BITS-1:0] gain;
  logic [NUM_MODULES-1:0][ALIGN_BITS-1:0]               align_delay;
  logic [NUM_MODULES-1:0][SHIFT_BITS-1:0]               shift_in;
  logic [NUM_CELLS-1:0][CODE_BITS-1:0]                  test_pattern;
  logic [BC_BITS-1:0]                                   orbit_len;
  logic [BC_BITS-1:0]                                   bcr_value;
  logic [TRAIN_LEN_BITS-1:0]                            train_len;
  logic                                                 report_corrected;

  modport regs(
      output pedestal,
      output gain,
      output align_delay,
      output shift_in,
      output test_pattern,
      output orbit_len,
      output bcr_value,
      output train_len,
      output report_corrected
  );
  modport in(
      input pedestal,
      input gain,
      input align_delay,
      input shift_in,
      input test_pattern,
      input report_corrected
  );
  modport fc(input orbit_len, input bcr_value, input train_len);
  modport ctx(input orbit_len);  // ARMED watchdog bound
endinterface
