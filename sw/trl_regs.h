/* Trelleborg-AE register map for control software: byte addresses on the I2C register port,
 * 32-bit little-endian registers. Follows the Registers section of the interface specification. */
#ifndef TRL_REGS_H
#define TRL_REGS_H

#define TRL_ID                  0x0000u /* RO, reads TRL_ID_VALUE */
#define TRL_BUILD               0x0004u /* RO: [7:0] modules, [11:8] lanes, [31:16] bits/crossing */
#define TRL_CTRL                0x0008u
#define TRL_ORBIT_LEN           0x000Cu
#define TRL_BCR_VALUE           0x0010u
#define TRL_TRAIN_LEN           0x0014u
#define TRL_ERR_STATUS          0x0018u /* W1C */
#define TRL_ERR_CODE            0x001Cu /* any write clears */
#define TRL_FC_STATUS           0x0020u
#define TRL_MOD_STATE           0x0024u
#define TRL_TEST_PATTERN(k)     (0x0040u + 4u * (k))          /* k = 0..15, codes 3k..3k+2 */
#define TRL_CTX_CMD             0x0080u /* not yet built */
#define TRL_CTX_STATUS          0x0084u /* not yet built */
#define TRL_STAGE_CRC           0x0088u /* not yet built */
#define TRL_ALIGN_DELAY(m)      (0x0100u + 4u * (m))          /* write only while quarantined */
#define TRL_SHIFT_IN(m)         (0x0140u + 4u * (m))
#define TRL_FRAME_ERR_CNT(m)    (0x0200u + 4u * (m))
#define TRL_CORR_CNT(m)         (0x0240u + 4u * (m))          /* not yet built */
#define TRL_UNCORR_CNT(m)       (0x0280u + 4u * (m))          /* not yet built */
#define TRL_FC_CODE_ERR_CNT     0x02C0u
#define TRL_FC_PHASE_ERR_CNT    0x02C4u
#define TRL_TRAIN_DROP_CNT      0x02C8u
#define TRL_VOTER_MISMATCH_CNT  0x02CCu
#define TRL_WDOG_TRIP_CNT       0x02D0u /* not yet built */
#define TRL_WDOG_LAST           0x02D4u /* not yet built */
#define TRL_CAL(m, c)           (0x1000u + 0x100u * (m) + 4u * (c)) /* c = 0..47 */
#define TRL_CTX_WIN(b, w)       (0x4000u + 0x400u * (b) + 4u * (w)) /* not yet built */
#define TRL_STAGE_WIN(w)        (0x7C00u + 4u * (w))                /* not yet built */

#define TRL_ID_VALUE            0x54524C31u
#define TRL_CTRL_REPORT_CORRECTED (1u << 0)
#define TRL_CAL_PED(v)          ((v) & 0x3FFu)
#define TRL_CAL_GAIN(v)         (((v) & 0x3FFu) << 16)
#define TRL_ERR_CODE_CODE(r)    ((r) & 0xFFu)
#define TRL_ERR_CODE_ADDR(r)    (((r) >> 16) & 0xFFFFu)

/* ERR_STATUS bits; alarm_o is their OR. */
#define TRL_ERRS_REG            (1u << 0)
#define TRL_ERRS_FC             (1u << 1)
#define TRL_ERRS_FRAME          (1u << 2)
#define TRL_ERRS_VOTER          (1u << 3)
#define TRL_ERRS_UNCORR         (1u << 4)
#define TRL_ERRS_COMMIT         (1u << 5)
#define TRL_ERRS_WDOG           (1u << 6)
#define TRL_ERRS_I2C            (1u << 7)

/* ERR_CODE[7:0] */
enum trl_err_code {
  TRL_ERR_NONE = 0x00,
  TRL_ERR_RESERVED_ADDR = 0x01,
  TRL_ERR_READ_ONLY = 0x02,
  TRL_ERR_ALIGN_ACTIVE = 0x03,
  TRL_ERR_WRITE_BUSY = 0x04,
  TRL_ERR_PARTIAL_STOP = 0x05,
  TRL_ERR_PARTIAL_RSTART = 0x06,
  TRL_ERR_BANK_ACTIVE = 0x07,
  TRL_ERR_STAGE_CLOSED = 0x08,
  TRL_ERR_CMD_REFUSED = 0x09,
  TRL_ERR_READ_RESERVED = 0x0A,
  TRL_ERR_CHECK_UNCORR = 0x10,
  TRL_ERR_CHECK_CRC = 0x11,
  TRL_ERR_CHECK_RANGE = 0x12,
  TRL_ERR_ABORT_CMD = 0x13,
  TRL_ERR_ABORT_QUAR = 0x14,
  TRL_ERR_ABORT_UNCORR = 0x15,
  TRL_ERR_POISON_SWAPPED = 0x16,
  TRL_ERR_WATCHDOG = 0x20,
  TRL_ERR_I2C_TIMEOUT = 0x21
};

/* Fast-command codes (fc_code_i). */
#define TRL_FC_IDLE             0xA5u
#define TRL_FC_BCR              0xAAu
#define TRL_FC_RESYNC           0x96u
#define TRL_FC_TEST             0xF0u
#define TRL_FC_LINK_RESET       0x55u

#endif
