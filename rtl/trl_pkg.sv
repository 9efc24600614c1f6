// Trelleborg-AE shared definitions: build sizes, formats, register map and error codes.
// The build is selected by one define: TRL_BUILD_SMALL (N = 4), TRL_BUILD_FORMAL3 (N = 3), else large (N = 12).
package trl_pkg;

`ifdef TRL_BUILD_SMALL
  localparam int unsigned NUM_MODULES = 4;
`elsif TRL_BUILD_FORMAL3
  localparam int unsigned NUM_MODULES = 3;
`else
  localparam int unsigned NUM_MODULES = 12;
`endif

  // ---------------------------------------------------------------- builds
  localparam int unsigned MOD_BITS = 4;  // module id field in the packet header
  localparam int unsigned NUM_LANES = (NUM_MODULES == 12) ? 4 : (NUM_MODULES == 4) ? 2 : 1;
  localparam int unsigned LANE_BITS = 16;
  localparam int unsigned LINK_BITS = 160 * NUM_LANES;  // C, bits per crossing
  localparam int unsigned LINK_WORDS = LINK_BITS / LANE_BITS;
  localparam int unsigned HDR_BITS = 16;
  localparam int unsigned MAP_BITS = 12;
  localparam int unsigned LATENT_BITS = 6;
  localparam int unsigned BASE_PKT_BITS = HDR_BITS + MAP_BITS;  // 28
  localparam int unsigned MAX_PKT_BITS = BASE_PKT_BITS + 12 * LATENT_BITS;  // 100
  localparam int unsigned GUARANTEE_BITS = LINK_BITS / NUM_MODULES;  // G (elaboration-time constant)
  localparam int unsigned KEEP_MIN = (GUARANTEE_BITS - BASE_PKT_BITS) / LATENT_BITS;  // K
  localparam int unsigned NUM_BANKS = NUM_MODULES + 1;
  localparam int unsigned STAGING_BANK = NUM_MODULES;
  localparam int unsigned MODULE_IDX_BITS = (NUM_MODULES > 1) ? $clog2(NUM_MODULES) : 1;
  localparam int unsigned BANK_IDX_BITS = $clog2(NUM_BANKS);
  localparam int unsigned TMR_COPIES = 3;
  typedef logic [TMR_COPIES-1:0] tmr_rst_t;

  // ---------------------------------------------------------------- timing
  localparam int unsigned CYCLES_PER_XING = 10;
  localparam int unsigned PHASE_BITS = 4;
  localparam int unsigned PHASE_RELOCK_RUN = 4;  // off-phase strobes in a row on one phase: restart
  localparam int unsigned BC_BITS = 12;
  localparam int unsigned ORBIT_LEN_RESET = 3564;
  localparam int unsigned TRAIN_LEN_BITS = 8;
  localparam int unsigned TRAIN_LEN_RESET = 16;
  localparam logic [LANE_BITS-1:0] TRAIN_WORD = 16'hC35A;
  localparam int unsigned LATENCY_XINGS = 6;

  // ---------------------------------------------------------------- input
  localparam int unsigned NUM_BEATS = 8;
  localparam int unsigned CODES_PER_BEAT = 6;
  localparam int unsigned NUM_CELLS = NUM_BEATS * CODES_PER_BEAT;  // 48
  localparam int unsigned CODE_BITS = 9;
  localparam int unsigned BEAT_BITS = CODES_PER_BEAT * CODE_BITS;  // 54
  localparam int unsigned RING_SLOTS = 16;
  localparam int unsigned SLOT_BITS = 4;
  localparam int unsigned ALIGN_BITS = 4;
  localparam int unsigned VALUE_BITS = 20;
  localparam int unsigned PED_BITS = 10;
  localparam int unsigned GAIN_BITS = 10;
  localparam int unsigned SHIFT_BITS = 4;
  localparam int unsigned ACT_BITS = 8;

  // ---------------------------------------------------------------- network
  localparam int unsigned MAP_DIM = 8;
  localparam int unsigned L1_FILTERS = 4;
  localparam int unsigned L1_DIM = 4;  // output is L1_FILTERS x L1_DIM x L1_DIM
  localparam int unsigned L1_TAPS = 9;
  localparam int unsigned L1_OUTPUTS = L1_FILTERS * L1_DIM * L1_DIM;  // 64
  localparam int unsigned NUM_LATENTS = 12;
  localparam int unsigned L2_MACS = L1_OUTPUTS * NUM_LATENTS;  // 768
  localparam int unsigned L1_LANES = 64;
  localparam int unsigned L2_LANES = 80;
  localparam int unsigned LANES_PER_MODULE = L1_LANES + L2_LANES;  // 144
  localparam int unsigned WEIGHT_BITS = 6;
  localparam int unsigned BIAS_BITS = 16;  // stored field; range check limits it to 15 significant bits
  localparam int unsigned ACC_BITS = 20;
  localparam int unsigned RANK_BITS = 4;
  localparam int unsigned COUNT_BITS = 4;
  localparam int unsigned LEN_BITS = 7;

  // ---------------------------------------------------------------- context store
  localparam int unsigned CTX_ROWS = 10;
  localparam int unsigned CTX_WORDS = 18;  // per row: 0 layer 1, 1..16 layer 2, 17 parameters
  localparam int unsigned CTX_L2_WORDS = 16;
  localparam int unsigned CTX_PARAM_WORD = 17;
  localparam int unsigned CTX_IMAGE_WORDS = CTX_ROWS * CTX_WORDS;  // 180
  localparam int unsigned WEIGHTS_PER_WORD = 5;
  localparam int unsigned DATA_BITS = 32;
  localparam int unsigned CHECK_BITS = 7;
  localparam int unsigned CODEWORD_BITS = DATA_BITS + CHECK_BITS;  // {check, data}
  localparam int unsigned ROW_BITS = $clog2(CTX_ROWS);
  localparam int unsigned STREAM_LAT = 2;  // row (phase - STREAM_LAT) mod 10 is presented
  // SECDED column of data bit i: the i-th 7-bit value of weight 3, ascending.
  // verilog_format: off  (eight to a line, as the specification lists them)
  localparam logic [CHECK_BITS-1:0] SECDED_COLUMN[DATA_BITS] = '{
      7'd7,  7'd11, 7'd13, 7'd14, 7'd19, 7'd21, 7'd22, 7'd25,
      7'd26, 7'd28, 7'd35, 7'd37, 7'd38, 7'd41, 7'd42, 7'd44,
      7'd49, 7'd50, 7'd52, 7'd56, 7'd67, 7'd69, 7'd70, 7'd73,
      7'd74, 7'd76, 7'd81, 7'd82, 7'd84, 7'd88, 7'd97, 7'd98
  };
  // verilog_format: on

  // ---------------------------------------------------------------- fast commands
  localparam logic [7:0] FC_IDLE = 8'hA5;
  localparam logic [7:0] FC_BCR = 8'hAA;
  localparam logic [7:0] FC_RESYNC = 8'h96;
  localparam logic [7:0] FC_TEST = 8'hF0;
  localparam logic [7:0] FC_LINK_RESET = 8'h55;

  // ---------------------------------------------------------------- metadata
  // Per aligned crossing, shared by every module's frame.
  typedef struct packed {
    logic               valid;             // aligned crossing >= 0 after lock
    logic [BC_BITS-1:0] bc;
    logic               test;              // frames replaced by TEST_PATTERN
    logic               resync;            // packer start restarts on this crossing, deficits kept
    logic               train;             // lane frame carries the training word
    logic               report_corrected;  // CTRL.REPORT_CORRECTED in force
  } xing_meta_t;

  // Per module and aligned crossing.
  typedef struct packed {
    logic quarantined;  // module state at the stamp
    logic sel_staging;  // frame reads the staging bank (own bank otherwise)
    logic poison;       // an uncorrectable word was read for this frame
    logic corrected;    // a corrected word was read for this frame
  } frame_meta_t;

  // Per module packet descriptor, trl_fmt to trl_pack.
  typedef struct packed {
    logic [NUM_LATENTS-1:0][LATENT_BITS-1:0] latent;
    logic [NUM_LATENTS-1:0] present;  // latent > threshold
    logic [NUM_LATENTS-1:0][RANK_BITS-1:0]   rank;      // among present: value descending, lower index first
    logic [COUNT_BITS-1:0] count;  // n = popcount(present)
    logic [LEN_BITS-1:0] len;  // 16 when header only, else 28 + 6n
    logic header_only;  // quarantined or poisoned: Q set
    logic c_flag;  // report_corrected && corrected
  } pkt_desc_t;

  // ---------------------------------------------------------------- register map (byte addresses)
  localparam int unsigned REG_ADDR_BITS = 16;
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_ORBIT_LEN = 16'h000C;
  localparam logic [15:0] REG_BCR_VALUE = 16'h0010;
  localparam logic [15:0] REG_TRAIN_LEN = 16'h0014;
  localparam logic [15:0] REG_ERR_STATUS = 16'h0018;
  localparam logic [15:0] REG_ERR_CODE = 16'h001C;
  localparam logic [15:0] REG_FC_STATUS = 16'h0020;
  localparam logic [15:0] REG_MOD_STATE = 16'h0024;
  localparam logic [15:0] REG_TEST_PATTERN = 16'h0040;  // 16 registers, 3 codes each
  localparam int unsigned TEST_PATTERN_REGS = 16;
  localparam logic [15:0] REG_CTX_CMD = 16'h0080;
  localparam logic [15:0] REG_CTX_STATUS = 16'h0084;
  localparam logic [15:0] REG_STAGE_CRC = 16'h0088;
  localparam logic [15:0] REG_ALIGN_DELAY = 16'h0100;  // + 4 m
  localparam logic [15:0] REG_SHIFT_IN = 16'h0140;  // + 4 m
  localparam logic [15:0] REG_FRAME_ERR_CNT = 16'h0200;  // + 4 m
  localparam logic [15:0] REG_CORR_CNT = 16'h0240;  // + 4 m
  localparam logic [15:0] REG_UNCORR_CNT = 16'h0280;  // + 4 m
  localparam logic [15:0] REG_FC_CODE_ERR_CNT = 16'h02C0;
  localparam logic [15:0] REG_FC_PHASE_ERR_CNT = 16'h02C4;
  localparam logic [15:0] REG_TRAIN_DROP_CNT = 16'h02C8;
  localparam logic [15:0] REG_VOTER_MISMATCH_CNT = 16'h02CC;
  localparam logic [15:0] REG_WDOG_TRIP_CNT = 16'h02D0;
  localparam logic [15:0] REG_WDOG_LAST = 16'h02D4;
  localparam logic [15:0] REG_CAL = 16'h1000;  // + 0x100 m + 4 c
  localparam logic [15:0] REG_CTX_WIN = 16'h4000;  // + 0x400 b + 4 w, active banks
  localparam logic [15:0] REG_STAGE_WIN = 16'h7C00;  // + 4 w
  localparam logic [31:0] ID_VALUE = 32'h54524C31;  // "TRL1"
  localparam int unsigned CNT_BITS = 16;

  // ---------------------------------------------------------------- error codes (ERR_CODE[7:0])
  typedef enum logic [7:0] {
    ERR_NONE           = 8'h00,
    ERR_RESERVED_ADDR  = 8'h01,  // write to a reserved address
    ERR_READ_ONLY      = 8'h02,  // write to a read-only register
    ERR_ALIGN_ACTIVE   = 8'h03,  // ALIGN_DELAY write to a module that is not quarantined
    ERR_WRITE_BUSY     = 8'h04,  // second write in one crossing
    ERR_PARTIAL_STOP   = 8'h05,  // partial word at STOP
    ERR_PARTIAL_RSTART = 8'h06,  // partial word at repeated START
    ERR_BANK_ACTIVE    = 8'h07,  // write to an active context bank
    ERR_STAGE_CLOSED   = 8'h08,  // staging write outside LOADING
    ERR_CMD_REFUSED    = 8'h09,  // CTX_CMD not allowed in the present state
    ERR_READ_RESERVED  = 8'h0A,  // read of a reserved address (returns 0)
    ERR_CHECK_UNCORR   = 8'h10,  // commit check: uncorrectable staging word
    ERR_CHECK_CRC      = 8'h11,  // commit check: CRC-32 differs from STAGE_CRC
    ERR_CHECK_RANGE    = 8'h12,  // commit check: weight, bias, shift, reserved bit or unused slot
    ERR_ABORT_CMD      = 8'h13,  // commit aborted by ABORT
    ERR_ABORT_QUAR     = 8'h14,  // commit aborted by QUARANTINE of its target
    ERR_ABORT_UNCORR   = 8'h15,  // armed commit aborted: uncorrectable staging word
    ERR_POISON_SWAPPED = 8'h16,  // uncorrectable staging word after SWAP: target quarantined
    ERR_WATCHDOG       = 8'h20,  // an FSM watchdog tripped (WDOG_LAST has the FSM id)
    ERR_I2C_TIMEOUT    = 8'h21   // I2C transaction held beyond its bound
  } err_code_e;

  // ERR_STATUS sticky bits (write 1 to clear); alarm_o is their OR.
  localparam int unsigned ERRS_REG = 0;  // any register refusal (codes 0x01 to 0x0A)
  localparam int unsigned ERRS_FC = 1;  // invalid or off-phase fast command
  localparam int unsigned ERRS_FRAME = 2;  // missing input beat
  localparam int unsigned ERRS_VOTER = 3;  // voter mismatch
  localparam int unsigned ERRS_UNCORR = 4;  // uncorrectable context word
  localparam int unsigned ERRS_COMMIT = 5;  // commit check failure or abort
  localparam int unsigned ERRS_WDOG = 6;  // watchdog trip
  localparam int unsigned ERRS_I2C = 7;  // I2C partial word or time-out
  localparam int unsigned ERR_STATUS_BITS = 8;

  // ---------------------------------------------------------------- context store operations
  localparam int unsigned CTX_OP_BITS = 4;
  localparam int unsigned CTX_ARG_LSB = 8;  // CTX_CMD [11:8]
  localparam int unsigned CTX_ARG_BITS = 4;
  typedef enum logic [CTX_OP_BITS-1:0] {
    CTX_OP_STAGE      = 4'd1,
    CTX_OP_COMMIT     = 4'd2,
    CTX_OP_ABORT      = 4'd3,
    CTX_OP_QUARANTINE = 4'd4,
    CTX_OP_CLEAR      = 4'd5
  } ctx_op_e;

  // Commit FSM state, as CTX_STATUS.STATE shows it.
  localparam int unsigned COMMIT_STATE_BITS = 3;
  typedef enum logic [COMMIT_STATE_BITS-1:0] {
    CS_IDLE     = 3'd0,
    CS_LOADING  = 3'd1,
    CS_CHECKING = 3'd2,
    CS_ARMED    = 3'd3,
    CS_SWAP     = 3'd4,
    CS_COPY     = 3'd5,
    CS_RETURN   = 3'd6
  } commit_state_e;

  // CTX_STATUS fields.
  localparam int unsigned CTXS_TARGET_LSB = 4;
  localparam int unsigned CTXS_CRC_WRITTEN = 8;
  localparam int unsigned CTXS_CLEAR_BUSY = 9;
  localparam int unsigned CTXS_CLEAR_DONE = 10;
  localparam int unsigned CTXS_CLEAR_BANK_LSB = 12;
  localparam int unsigned CTXS_RESULT_LSB = 16;
  localparam logic [7:0] CTX_RESULT_NONE = 8'h00;
  localparam logic [7:0] CTX_RESULT_COMMITTED = 8'h01;

  localparam int unsigned REG_RSP_MAX = 16;  // register bus: request to response, cycles
  localparam int unsigned CTX_RSP_MAX = 13;  // context read forwarded to trl_ctx, cycles

  // Watchdog FSM ids (WDOG_LAST).
  localparam int unsigned WDOG_ID_BITS = 4;
  localparam logic [WDOG_ID_BITS-1:0] WDOG_COMMIT = 4'd1;
  localparam logic [WDOG_ID_BITS-1:0] WDOG_CLEAR = 4'd2;
  localparam logic [WDOG_ID_BITS-1:0] WDOG_TRAINING = 4'd3;
  localparam logic [WDOG_ID_BITS-1:0] WDOG_PHASE = 4'd4;
  localparam logic [WDOG_ID_BITS-1:0] WDOG_I2C = 4'd5;

  // ---------------------------------------------------------------- helpers
  // Balanced popcount of 12 flags: full adders on triples, then a two-level sum.
  function automatic logic [COUNT_BITS-1:0] popcount12(input logic [NUM_LATENTS-1:0] bits);
    logic [1:0] triple[4];
    for (int i = 0; i < 4; i++) begin
      triple[i] = 2'(bits[3*i]) + 2'(bits[3*i+1]) + 2'(bits[3*i+2]);
    end
    return (COUNT_BITS'(triple[0]) + COUNT_BITS'(triple[1])) +
        (COUNT_BITS'(triple[2]) + COUNT_BITS'(triple[3]));
  endfunction

  // Float code to value: e = c[8:5], m = c[4:0]; m if e = 0, else (32 + m) << (e - 1).
  function automatic logic [VALUE_BITS-1:0] decode_code(input logic [CODE_BITS-1:0] code);
    logic [3:0] expo;
    logic [5:0] mant;
    expo = code[8:5];
    mant = {1'b0, code[4:0]};
    if (expo == 4'd0) begin
      return VALUE_BITS'(mant);
    end
    return VALUE_BITS'({1'b1, code[4:0]}) << (expo - 4'd1);
  endfunction

endpackage
