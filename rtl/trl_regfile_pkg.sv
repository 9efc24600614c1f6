// Register file internals shared by trl_regfile and its read pipeline trl_regfile_read: decoded
// register kinds, the selection of a request and the stored field widths.
package trl_regfile_pkg;
  import trl_pkg::*;

  localparam int unsigned CELL_IDX_BITS = $clog2(NUM_CELLS);
  localparam int unsigned ADDR_MOD_BITS = 4;  // module field of the indexed addresses
  localparam int unsigned CODES_PER_TP = 3;
  localparam int unsigned TP_BITS = CODES_PER_TP * CODE_BITS;
  localparam int unsigned CAL_BITS = GAIN_BITS + PED_BITS;  // stored as {gain, pedestal}
  localparam int unsigned CAL_GAIN_LSB = 16;  // GAIN field of the CAL register
  localparam int unsigned ERR_FIELD_BITS = 8;
  localparam int unsigned ERR_CODE_BITS = REG_ADDR_BITS + ERR_FIELD_BITS;  // {address, code}
  localparam int unsigned RSP_STAGES = 3;  // request to response, non-context registers, cycles

  typedef enum logic [4:0] {
    RK_RESERVED,
    RK_ID,
    RK_BUILD,
    RK_CTRL,
    RK_ORBIT_LEN,
    RK_BCR_VALUE,
    RK_TRAIN_LEN,
    RK_ERR_STATUS,
    RK_ERR_CODE,
    RK_FC_STATUS,
    RK_MOD_STATE,
    RK_TEST_PATTERN,
    RK_ALIGN_DELAY,
    RK_SHIFT_IN,
    RK_CAL,
    RK_HEALTH,        // counters of trl_health
    RK_WDOG_LAST,     // read-only register of trl_health
    RK_CTX            // forwarded to trl_ctx
  } reg_kind_e;

  typedef struct packed {
    reg_kind_e                kind;
    logic [ADDR_MOD_BITS-1:0] mod_idx;  // ALIGN_DELAY, SHIFT_IN, CAL
    logic [CELL_IDX_BITS-1:0] index;    // TEST_PATTERN register, CAL cell
  } reg_sel_t;
endpackage
