/* Trelleborg-AE register map for control software: byte addresses on the I2C register port,
 * 32-bit little-endian registers. Hand-written from the Registers and Context store operations
 * sections of the interface specification. */
#ifndef TRL_REGS_H
#define TRL_REGS_H

/* ------------------------------------------------------------------ addresses
 * m = module 0..N-1, b = bank (0..N-1 own banks, N staging for the counters), w = image word
 * 0..179, c = cell 0..47, k = TEST_PATTERN register 0..15. N is BUILD[7:0]. */
#define TRL_ID                  0x0000u /* RO, reads TRL_ID_VALUE */
#define TRL_BUILD               0x0004u /* RO */
#define TRL_CTRL                0x0008u
#define TRL_ORBIT_LEN           0x000Cu
#define TRL_BCR_VALUE           0x0010u
#define TRL_TRAIN_LEN           0x0014u
#define TRL_ERR_STATUS          0x0018u /* W1C */
#define TRL_ERR_CODE            0x001Cu /* RC: any write clears */
#define TRL_FC_STATUS           0x0020u /* RO */
#define TRL_MOD_STATE           0x0024u /* RO */
#define TRL_TEST_PATTERN(k)     (0x0040u + 4u * (k))
#define TRL_CTX_CMD             0x0080u /* WO, reads 0 */
#define TRL_CTX_STATUS          0x0084u /* RO */
#define TRL_STAGE_CRC           0x0088u /* written only in LOADING */
#define TRL_ALIGN_DELAY(m)      (0x0100u + 4u * (m)) /* only while m is quarantined, no commit to m
                                                      * in CHECKING or ARMED */
#define TRL_SHIFT_IN(m)         (0x0140u + 4u * (m))
#define TRL_FRAME_ERR_CNT(m)    (0x0200u + 4u * (m)) /* RC */
#define TRL_CORR_CNT(b)         (0x0240u + 4u * (b)) /* RC, b = 0..N */
#define TRL_UNCORR_CNT(b)       (0x0280u + 4u * (b)) /* RC, b = 0..N */
#define TRL_FC_CODE_ERR_CNT     0x02C0u /* RC */
#define TRL_FC_PHASE_ERR_CNT    0x02C4u /* RC */
#define TRL_TRAIN_DROP_CNT      0x02C8u /* RC */
#define TRL_VOTER_MISMATCH_CNT  0x02CCu /* RC */
#define TRL_WDOG_TRIP_CNT       0x02D0u /* RC */
#define TRL_WDOG_LAST           0x02D4u /* RO */
#define TRL_CAL(m, c)           (0x1000u + 0x100u * (m) + 4u * (c))
#define TRL_CTX_WIN(b, w)       (0x4000u + 0x400u * (b) + 4u * (w)) /* RO, own bank b < N */
#define TRL_STAGE_WIN(w)        (0x7C00u + 4u * (w)) /* written only in LOADING, no clear busy */

/* ------------------------------------------------------------------ fields */
#define TRL_ID_VALUE            0x54524C31u /* "TRL1" */

#define TRL_BUILD_MODULES(r)    ((r) & 0xFFu)          /* N */
#define TRL_BUILD_LANES(r)      (((r) >> 8) & 0xFu)    /* L */
#define TRL_BUILD_LINK_BITS(r)  (((r) >> 16) & 0xFFFFu) /* C, bits per crossing */

#define TRL_CTRL_REPORT_CORRECTED (1u << 0)

#define TRL_ORBIT_LEN_MASK      0xFFFu
#define TRL_ORBIT_LEN_RESET     3564u
#define TRL_BCR_VALUE_MASK      0xFFFu
#define TRL_TRAIN_LEN_MASK      0xFFu
#define TRL_TRAIN_LEN_RESET     16u

#define TRL_ERR_CODE_CODE(r)    ((r) & 0xFFu)           /* enum trl_err_code */
#define TRL_ERR_CODE_ADDR(r)    (((r) >> 16) & 0xFFFFu) /* address of the first error: the request's,
                                                         * TRL_CTX_CMD for commit codes,
                                                         * TRL_WDOG_LAST for TRL_ERR_WATCHDOG, the
                                                         * word's for I2C codes */

#define TRL_FC_STATUS_LOCKED    (1u << 0)

#define TRL_MOD_STATE_QUARANTINED(m) (1u << (m))
#define TRL_MOD_STATE_STAGING(m)     (1u << (16 + (m))) /* staging select */

/* TEST_PATTERN register k holds codes 3k, 3k+1, 3k+2; j = 0..2 */
#define TRL_TEST_PATTERN_CODE(j, code) (((code) & 0x1FFu) << (9 * (j)))

#define TRL_ALIGN_DELAY_MASK    0xFu
#define TRL_SHIFT_IN_MASK       0xFu

#define TRL_CAL_PED(v)          ((v) & 0x3FFu)
#define TRL_CAL_GAIN(v)         (((v) & 0x3FFu) << 16)
#define TRL_CAL_GET_PED(r)      ((r) & 0x3FFu)
#define TRL_CAL_GET_GAIN(r)     (((r) >> 16) & 0x3FFu)
#define TRL_CAL_GAIN_ONE        512u /* gain 1.0 */

#define TRL_CNT_MASK            0xFFFFu /* every counter: 16 bits, saturating */
#define TRL_WDOG_LAST_ID(r)     ((r) & 0xFu) /* enum trl_wdog_id */

/* ERR_STATUS bits; alarm_o is their OR. */
#define TRL_ERRS_REG            (1u << 0) /* register refusal */
#define TRL_ERRS_FC             (1u << 1) /* invalid or off-phase fast command */
#define TRL_ERRS_FRAME          (1u << 2) /* missing beat */
#define TRL_ERRS_VOTER          (1u << 3) /* voter mismatch */
#define TRL_ERRS_UNCORR         (1u << 4) /* uncorrectable context word */
#define TRL_ERRS_COMMIT         (1u << 5) /* commit check failure or abort */
#define TRL_ERRS_WDOG           (1u << 6) /* watchdog trip */
#define TRL_ERRS_I2C            (1u << 7) /* I2C partial word or time-out */

/* ------------------------------------------------------------------ context store operations */
/* CTX_CMD = {[11:8] arg, [3:0] op} */
enum trl_ctx_op {
  TRL_CTX_OP_STAGE = 1,      /* arg m: TARGET = m, STATE = LOADING, staging zeroed */
  TRL_CTX_OP_COMMIT = 2,     /* arg m = TARGET: STATE = CHECKING */
  TRL_CTX_OP_ABORT = 3,      /* no arg */
  TRL_CTX_OP_QUARANTINE = 4, /* arg m */
  TRL_CTX_OP_CLEAR = 5       /* arg b: bank b zeroed (N = staging) */
};
#define TRL_CTX_CMD_WORD(op, arg) ((((unsigned)(arg) & 0xFu) << 8) | ((unsigned)(op) & 0xFu))

/* CTX_STATUS */
#define TRL_CTX_STATUS_STATE(r)       ((r) & 0x7u)          /* enum trl_commit_state */
#define TRL_CTX_STATUS_TARGET(r)      (((r) >> 4) & 0xFu)   /* 0 in IDLE */
#define TRL_CTX_STATUS_CRC_WRITTEN    (1u << 8)
#define TRL_CTX_STATUS_CLEAR_BUSY     (1u << 9)
#define TRL_CTX_STATUS_CLEAR_DONE     (1u << 10)
#define TRL_CTX_STATUS_CLEAR_BANK(r)  (((r) >> 12) & 0xFu)
#define TRL_CTX_STATUS_RESULT(r)      (((r) >> 16) & 0xFFu) /* TRL_CTX_RESULT_* or a code 0x10..0x16,
                                                             * TRL_ERR_WATCHDOG */

enum trl_commit_state {
  TRL_CS_IDLE = 0,
  TRL_CS_LOADING = 1,
  TRL_CS_CHECKING = 2,
  TRL_CS_ARMED = 3,
  TRL_CS_SWAP = 4,
  TRL_CS_COPY = 5,
  TRL_CS_RETURN = 6
};

#define TRL_CTX_RESULT_NONE      0x00u /* after reset */
#define TRL_CTX_RESULT_COMMITTED 0x01u /* last commit ran to IDLE cleanly */

/* Context image: 10 rows x 18 words, image word 18 r + w, each word little-endian; STAGE_CRC is
 * the CRC-32 of its 720 bytes as zlib computes it. */
#define TRL_CTX_ROWS            10u
#define TRL_CTX_ROW_WORDS       18u
#define TRL_CTX_IMAGE_WORDS     180u
#define TRL_CTX_IMAGE_BYTES     720u
#define TRL_CTX_WORD(r, w)      (TRL_CTX_ROW_WORDS * (r) + (w))
#define TRL_CTX_L1_WORD         0u  /* layer-1 weights of tap r, slots 0..3 = filters */
#define TRL_CTX_L2_WORD_FIRST   1u  /* words 1..16: layer-2 weights, lane 5 (w - 1) + slot */
#define TRL_CTX_PARAM_WORD      17u /* parameter word r */
#define TRL_CTX_SLOT(s, v)      (((unsigned)(v) & 0x3Fu) << (6 * (s))) /* weight slot s = 0..4 */
#define TRL_CTX_BIAS_PAIR(lo, hi) \
  (((unsigned)(lo) & 0xFFFFu) | (((unsigned)(hi) & 0xFFFFu) << 16)) /* params 0..7 */
#define TRL_CTX_SHIFTS(l1, l2)  (((unsigned)(l1) & 0xFu) | (((unsigned)(l2) & 0xFu) << 4)) /* 8 */
#define TRL_CTX_THRESHOLD(t)    ((unsigned)(t) & 0x3Fu) /* param 9 */

/* WDOG_LAST FSM ids */
enum trl_wdog_id {
  TRL_WDOG_COMMIT = 1,
  TRL_WDOG_CLEAR = 2,
  TRL_WDOG_TRAINING = 3,
  TRL_WDOG_PHASE = 4,
  TRL_WDOG_I2C = 5 /* I2C target: 2^20 cycles without an SCL edge in a transfer */
};

/* ------------------------------------------------------------------ error codes (ERR_CODE[7:0]) */
enum trl_err_code {
  TRL_ERR_NONE = 0x00,
  TRL_ERR_RESERVED_ADDR = 0x01,  /* write to a reserved address */
  TRL_ERR_READ_ONLY = 0x02,      /* write to a read-only register */
  TRL_ERR_ALIGN_ACTIVE = 0x03,   /* ALIGN_DELAY of a module not quarantined or being committed */
  TRL_ERR_WRITE_BUSY = 0x04,     /* a second write in one crossing */
  TRL_ERR_PARTIAL_STOP = 0x05,   /* partial word at STOP (ERR_STATUS.I2C) */
  TRL_ERR_PARTIAL_RSTART = 0x06, /* partial word at repeated START (ERR_STATUS.I2C) */
  TRL_ERR_BANK_ACTIVE = 0x07,    /* write to an own context bank */
  TRL_ERR_STAGE_CLOSED = 0x08,   /* staging or STAGE_CRC write outside LOADING or in a clear */
  TRL_ERR_CMD_REFUSED = 0x09,    /* CTX_CMD not allowed in the present state */
  TRL_ERR_READ_RESERVED = 0x0A,  /* read of a reserved address (returns 0) */
  TRL_ERR_CHECK_UNCORR = 0x10,   /* commit check: uncorrectable staging word */
  TRL_ERR_CHECK_CRC = 0x11,      /* commit check: CRC-32 differs or STAGE_CRC not written */
  TRL_ERR_CHECK_RANGE = 0x12,    /* commit check: range */
  TRL_ERR_ABORT_CMD = 0x13,      /* commit aborted by ABORT (CTX_STATUS.RESULT only) */
  TRL_ERR_ABORT_QUAR = 0x14,     /* commit aborted by QUARANTINE of its target */
  TRL_ERR_ABORT_UNCORR = 0x15,   /* armed commit aborted: uncorrectable staging word */
  TRL_ERR_POISON_SWAPPED = 0x16, /* uncorrectable staging word after SWAP: target quarantined */
  TRL_ERR_WATCHDOG = 0x20,       /* an FSM watchdog tripped (WDOG_LAST has its id) */
  TRL_ERR_I2C_TIMEOUT = 0x21     /* I2C transfer held beyond its bound (ERR_STATUS.I2C, WDOG) */
};

/* Fast-command codes (fc_code_i). */
#define TRL_FC_IDLE             0xA5u
#define TRL_FC_BCR              0xAAu
#define TRL_FC_RESYNC           0x96u
#define TRL_FC_TEST             0xF0u
#define TRL_FC_LINK_RESET       0x55u

#endif
