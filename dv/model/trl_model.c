/* Trelleborg-AE reference model: input ring, network, context banks, packer, registers.
 * Follows the interface specification; the timing conventions are in trl_model.h. */
#include "trl_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_MODULES 12
#define MAX_BANKS (MAX_MODULES + 1)
#define NUM_CELLS 48
#define NUM_BEATS 8
#define CODES_PER_BEAT 6
#define NUM_LATENTS 12
#define L1_FILTERS 4
#define L1_OUTPUTS 64
#define L1_TAPS 9
#define NUM_BIASES 16
#define CTX_ROWS 10
#define CTX_WORDS 18
#define IMAGE_WORDS 180
#define PARAM_WORD 17
#define MAX_LINK_WORDS 40
#define HDR_BITS 16
#define BASE_PKT_BITS 28
#define LATENT_BITS 6
#define TEST_PATTERN_REGS 16
#define TRAIN_WORD 0xC35Au
#define CNT_MAX 0xFFFFu
#define ORBIT_LEN_RESET 3564u
#define TRAIN_LEN_RESET 16u
#define GAIN_RESET 512u
#define ID_VALUE 0x54524C31u
#define CODEWORD_MASK ((1ULL << 39) - 1)
#define CYCLES_PER_XING 10
#define OFFPHASE_RUN 4  /* off-phase strobes in a row on one phase that restart the block */

/* Ring depth for arrivals, strobes and results; the model stays RING_LAG crossings behind the
 * newest crossing seen so late calls still find their slot. */
#define RING 128
#define RING_LAG 64
/* Training frames of aligned crossing t are counted in crossing t + TRAIN_COUNT_LAG. */
#define TRAIN_COUNT_LAG 5

enum { FC_IDLE = 0xA5, FC_BCR = 0xAA, FC_RESYNC = 0x96, FC_TEST = 0xF0, FC_LINK_RESET = 0x55 };

enum {
  ERR_RESERVED_ADDR = 0x01,
  ERR_READ_ONLY = 0x02,
  ERR_ALIGN_ACTIVE = 0x03,
  ERR_WRITE_BUSY = 0x04,
  ERR_PARTIAL_STOP = 0x05,
  ERR_PARTIAL_RSTART = 0x06,
  ERR_BANK_ACTIVE = 0x07,
  ERR_STAGE_CLOSED = 0x08,
  ERR_CMD_REFUSED = 0x09,
  ERR_READ_RESERVED = 0x0A,
  ERR_CHECK_UNCORR = 0x10,
  ERR_CHECK_CRC = 0x11,
  ERR_CHECK_RANGE = 0x12,
  ERR_ABORT_CMD = 0x13,
  ERR_ABORT_QUAR = 0x14,
  ERR_ABORT_UNCORR = 0x15,
  ERR_POISON_SWAPPED = 0x16,
  ERR_WATCHDOG = 0x20,
  ERR_I2C_TIMEOUT = 0x21
};

#define ADDR_CTX_CMD 0x0080u
#define ADDR_WDOG_LAST 0x02D4u
#define WDOG_ID_COMMIT 1u
#define WDOG_ID_TRAINING 3u
#define WDOG_ID_PHASE 4u
#define WDOG_ID_I2C 5u
/* Voter mismatch: a count and ERR_STATUS.VOTER may follow the mismatch cycle by this many cycles. */
#define VOTER_SLACK CYCLES_PER_XING
/* Mismatch cycles remembered, so that two reports of one cycle count once. */
#define VOTER_LOG 8
/* Training watchdog trip: cycles either side left open (the trip crossing is open by one). */
#define TRAIN_WDOG_SLACK (2 * CYCLES_PER_XING)

enum {
  ERRS_REG = 0,
  ERRS_FC = 1,
  ERRS_FRAME = 2,
  ERRS_VOTER = 3,
  ERRS_UNCORR = 4,
  ERRS_COMMIT = 5,
  ERRS_WDOG = 6,
  ERRS_I2C = 7
};

/* ------------------------------------------------------------------ build */

typedef struct {
  int modules;       /* N */
  int lanes;         /* L */
  int link_bits;     /* C */
  int link_words;    /* C / 16 */
  int guarantee;     /* G */
  int keep_min;      /* K */
  int share_unit;    /* S = lcm(1..N) */
  int deficit_bits;  /* width of D_m, two's complement */
} build_t;

/* Width of D_m per build, the Packer section's table (step 5); D_m saturates at its range. */
static int deficit_width(int num_modules) {
  switch (num_modules) {
    case 12: return 20;  /* large */
    case 4: return 7;    /* small */
    default: return 6;   /* formal packer, N = 3 */
  }
}

static build_t make_build(int num_modules) {
  build_t b;
  if (num_modules < 1 || num_modules > MAX_MODULES) {
    fprintf(stderr, "trl_model: %d modules not supported, using 12\n", num_modules);
    num_modules = 12;
  }
  b.modules = num_modules;
  b.lanes = (num_modules == 12) ? 4 : (num_modules == 4) ? 2 : 1;
  b.link_bits = 160 * b.lanes;
  b.link_words = b.link_bits / 16;
  b.guarantee = b.link_bits / num_modules;
  b.keep_min = (b.guarantee - BASE_PKT_BITS) / LATENT_BITS;
  b.share_unit = 1;
  for (int i = 2; i <= num_modules; i++) {
    int g = b.share_unit;
    int h = i;
    while (h) {
      int r = g % h;
      g = h;
      h = r;
    }
    b.share_unit = b.share_unit / g * i;
  }
  b.deficit_bits = deficit_width(num_modules);
  return b;
}

/* ------------------------------------------------------------------ SECDED and CRC */

/* Column h_i of data bit i: the weight-3 7-bit values in ascending order. */
static const unsigned char secded_col[32] = {7,  11, 13, 14, 19, 21, 22, 25, 26, 28, 35,
                                             37, 38, 41, 42, 44, 49, 50, 52, 56, 67, 69,
                                             70, 73, 74, 76, 81, 82, 84, 88, 97, 98};

static int popcount32(unsigned v) {
  int n = 0;
  while (v) {
    v &= v - 1;
    n++;
  }
  return n;
}

int trl_model_secded_check(unsigned int data) {
  int check = 0;
  for (int i = 0; i < 32; i++) {
    if ((data >> i) & 1u) check ^= secded_col[i];
  }
  return check;
}

static unsigned long long secded_encode(unsigned data) {
  return ((unsigned long long)trl_model_secded_check(data) << 32) | data;
}

int trl_model_secded_decode(unsigned long long codeword39, unsigned int *data) {
  unsigned stored = (unsigned)(codeword39 & 0xFFFFFFFFULL);
  int syndrome = (int)((codeword39 >> 32) & 0x7F) ^ trl_model_secded_check(stored);
  *data = stored;
  if (syndrome == 0) return 0;
  if (popcount32((unsigned)syndrome) == 1) return 1;  /* check-bit error */
  for (int i = 0; i < 32; i++) {
    if (secded_col[i] == syndrome) {
      *data = stored ^ (1u << i);
      return 1;
    }
  }
  return 2;
}

static unsigned crc32_update(unsigned crc, unsigned byte) {
  crc ^= byte & 0xFFu;
  for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  return crc;
}

unsigned int trl_model_crc32(const unsigned char *bytes, int count) {
  unsigned crc = 0xFFFFFFFFu;
  for (int i = 0; i < count; i++) crc = crc32_update(crc, bytes[i]);
  return ~crc;
}

unsigned int trl_model_image_crc(const unsigned int *data) {
  unsigned crc = 0xFFFFFFFFu;
  for (int w = 0; w < IMAGE_WORDS; w++) {
    for (int byte = 0; byte < 4; byte++) crc = crc32_update(crc, data[w] >> (8 * byte));
  }
  return ~crc;
}

/* ------------------------------------------------------------------ arithmetic */

int trl_model_code_value(int code) {
  int expo = (code >> 5) & 0xF;
  int mant = code & 0x1F;
  return expo ? (32 + mant) << (expo - 1) : mant;
}

/* Activation of one cell; *real gets the double-precision one when real is not null. */
static int activation(int code, int pedestal, int gain, int shift_in, double *real) {
  long long d = (long long)trl_model_code_value(code) - pedestal;
  if (d < 0) d = 0;
  long long p = d * gain;
  int s = 9 + shift_in;
  long long act = (p + (1LL << (s - 1))) >> s;
  if (real) {
    double r = (double)p / (double)(1LL << s);
    *real = r > 255.0 ? 255.0 : r;
  }
  return act > 255 ? 255 : (int)act;
}

int trl_model_activation(int code, int pedestal, int gain, int shift_in) {
  return activation(code & 0x1FF, pedestal & 0x3FF, gain & 0x3FF, shift_in & 0xF, NULL);
}

/* The accumulator is 20-bit two's complement; it wraps only outside the commit range. */
static long long wrap20(long long v) {
  v &= 0xFFFFF;
  return (v & 0x80000) ? v - 0x100000 : v;
}

static int neuron_out(long long pre, int shift, int cap) {
  long long a = pre > 0 ? pre : 0;
  long long y = shift ? (a + (1LL << (shift - 1))) >> shift : a;
  return y > cap ? cap : (int)y;
}

static double neuron_real(double pre, int shift, double cap) {
  double a = pre > 0.0 ? pre / (double)(1LL << shift) : 0.0;
  return a > cap ? cap : a;
}

/* Decoded context of one bank. */
typedef struct {
  int w1[L1_TAPS][L1_FILTERS];
  int w2[NUM_LATENTS][L1_OUTPUTS];
  int bias[NUM_BIASES];
  int shift_l1;
  int shift_l2;
  int threshold;
} ctx_t;

static int sext(unsigned v, int bits) {
  unsigned sign = 1u << (bits - 1);
  v &= (sign << 1) - 1u;
  return (int)(v ^ sign) - (int)sign;
}

/* Network parameters from the 180 data words a frame read (corrected where correctable). */
static void decode_image(const unsigned *data, ctx_t *ctx) {
  memset(ctx, 0, sizeof(*ctx));
  for (int r = 0; r < L1_TAPS; r++) {
    for (int f = 0; f < L1_FILTERS; f++) ctx->w1[r][f] = sext(data[CTX_WORDS * r] >> (6 * f), 6);
  }
  for (int n = 0; n < NUM_LATENTS; n++) {
    for (int i = 0; i < L1_OUTPUTS; i++) {
      int k = 64 * n + i;
      int row = k % 10;
      int word = 1 + k / 50;
      int slot = (k / 10) % 5;
      ctx->w2[n][i] = sext(data[CTX_WORDS * row + word] >> (6 * slot), 6);
    }
  }
  for (int r = 0; r < 8; r++) {
    unsigned p = data[CTX_WORDS * r + PARAM_WORD];
    ctx->bias[2 * r] = sext(p, 16);
    ctx->bias[2 * r + 1] = sext(p >> 16, 16);
  }
  ctx->shift_l1 = (int)(data[CTX_WORDS * 8 + PARAM_WORD] & 0xF);
  ctx->shift_l2 = (int)((data[CTX_WORDS * 8 + PARAM_WORD] >> 4) & 0xF);
  ctx->threshold = (int)(data[CTX_WORDS * 9 + PARAM_WORD] & 0x3F);
}

/* Cell c to its place in the 8 x 8 map. */
static void cell_position(int c, int *row, int *col) {
  int q = c / 16;
  int k = c % 16;
  *row = k / 4 + (q == 2 ? 4 : 0);
  *col = k % 4 + (q == 1 ? 4 : 0);
}

/* Both paths from 48 codes: hardware latents and doubles. cal[c] is the CAL register value. */
static void run_network(const int *codes, const unsigned *cal, int shift_in, const ctx_t *ctx,
                        int *latents, double *reals) {
  int map[8][8];
  double map_real[8][8];
  int out1[L1_OUTPUTS];
  double out1_real[L1_OUTPUTS];
  memset(map, 0, sizeof(map));
  memset(map_real, 0, sizeof(map_real));
  for (int c = 0; c < NUM_CELLS; c++) {
    int row, col;
    cell_position(c, &row, &col);
    int ped = (int)(cal[c] & 0x3FF);
    int gain = (int)((cal[c] >> 16) & 0x3FF);
    map[row][col] = activation(codes[c], ped, gain, shift_in, &map_real[row][col]);
  }
  for (int f = 0; f < L1_FILTERS; f++) {
    for (int oy = 0; oy < 4; oy++) {
      for (int ox = 0; ox < 4; ox++) {
        long long pre = ctx->bias[f];
        double pre_real = ctx->bias[f];
        for (int dy = 0; dy < 3; dy++) {
          for (int dx = 0; dx < 3; dx++) {
            int y = 2 * oy + dy;
            int x = 2 * ox + dx;
            if (y >= 8 || x >= 8) continue;  /* 'same' padding */
            pre += (long long)ctx->w1[3 * dy + dx][f] * map[y][x];
            pre_real += ctx->w1[3 * dy + dx][f] * map_real[y][x];
          }
        }
        int i = 16 * f + 4 * oy + ox;
        out1[i] = neuron_out(wrap20(pre), ctx->shift_l1, 255);
        out1_real[i] = neuron_real(pre_real, ctx->shift_l1, 255.0);
      }
    }
  }
  for (int n = 0; n < NUM_LATENTS; n++) {
    long long pre = ctx->bias[4 + n];
    double pre_real = ctx->bias[4 + n];
    for (int i = 0; i < L1_OUTPUTS; i++) {
      pre += (long long)ctx->w2[n][i] * out1[i];
      pre_real += ctx->w2[n][i] * out1_real[i];
    }
    latents[n] = neuron_out(wrap20(pre), ctx->shift_l2, 63);
    reals[n] = neuron_real(pre_real, ctx->shift_l2, 63.0);
  }
}

/* ------------------------------------------------------------------ packer */

typedef struct {
  int latent[NUM_LATENTS];
  int present[NUM_LATENTS];
  int header_only;
  int c_flag;
} desc_t;

typedef struct {
  int start;                 /* s */
  int deficit[MAX_MODULES];  /* D, in 1/S quantum */
} pack_state_t;

typedef struct {
  int length;      /* bits sent */
  int overloaded;  /* L > G */
  int granted;     /* quanta above the guarantee */
} grant_t;

static void put_bits(unsigned *words, int *pos, unsigned value, int width) {
  for (int i = width - 1; i >= 0; i--) {
    if ((value >> i) & 1u) words[*pos / 16] |= 1u << (15 - *pos % 16);
    (*pos)++;
  }
}

/* Packer section, steps 1-7, and the lane frame. Returns 1 for a training frame. */
static int pack_crossing(const build_t *b, pack_state_t *st, int resync, int train, int bc,
                         const desc_t *desc, unsigned *words, grant_t *grants) {
  int n_mod = b->modules;
  int count[MAX_MODULES], len[MAX_MODULES], want[MAX_MODULES], grant[MAX_MODULES];
  int in_p[MAX_MODULES], won[MAX_MODULES];

  if (resync) st->start = 0;  /* step 6: the deficits are kept, so no module's debt is forgiven */
  /* 1. guarantee */
  int used_sum = 0;
  int want_max = 0;
  for (int m = 0; m < n_mod; m++) {
    count[m] = 0;
    for (int n = 0; n < NUM_LATENTS; n++) count[m] += desc[m].present[n] ? 1 : 0;
    len[m] = desc[m].header_only ? HDR_BITS : BASE_PKT_BITS + LATENT_BITS * count[m];
    if (len[m] <= b->guarantee) {
      used_sum += len[m];
      want[m] = 0;
    } else {
      used_sum += BASE_PKT_BITS + LATENT_BITS * b->keep_min;
      want[m] = count[m] - b->keep_min;
    }
    if (want[m] > want_max) want_max = want[m];
  }
  /* 2. quanta */
  int quanta = (b->link_bits - used_sum) / LATENT_BITS;
  /* 3. full rounds: the sum is non-decreasing in the level; at want_max everyone is served */
  int level = 0;
  int given = 0;
  for (int l = 0; l <= want_max; l++) {
    int sum = 0;
    for (int m = 0; m < n_mod; m++) sum += want[m] < l ? want[m] : l;
    if (sum > quanta) break;
    level = l;
    given = sum;
  }
  int left = quanta - given;
  int p_quanta = left;
  int any_p = 0;
  for (int m = 0; m < n_mod; m++) {
    grant[m] = want[m] < level ? want[m] : level;
    in_p[m] = want[m] > level;
    any_p |= in_p[m];
    won[m] = 0;
  }
  /* 4. partial round: the p modules of P with the largest deficit, ties in rotated order from s */
  int p_count = 0;
  for (int m = 0; m < n_mod; m++) p_count += in_p[m];
  for (int q_left = left; q_left > 0; q_left--) {
    int best = -1;
    for (int i = 0; i < n_mod; i++) {
      int m = (st->start + i) % n_mod;
      if (in_p[m] && !won[m] && (best < 0 || st->deficit[m] > st->deficit[best])) best = m;
    }
    if (best < 0) break;
    won[best] = 1;
    grant[best]++;
  }
  /* 5. deficit update: P adds the share p S / |P|, winners subtract S; saturating */
  if (any_p) {
    int share = p_quanta * b->share_unit / p_count;
    int d_max = (1 << (b->deficit_bits - 1)) - 1;
    int d_min = -(1 << (b->deficit_bits - 1));
    for (int m = 0; m < n_mod; m++) {
      if (!in_p[m]) continue;
      int d = st->deficit[m] + share - (won[m] ? b->share_unit : 0);
      st->deficit[m] = d > d_max ? d_max : d < d_min ? d_min : d;
    }
  }
  /* 6. rotation */
  st->start = (st->start + 1) % n_mod;

  /* 7. packets, module order, MSB first */
  int pos = 0;
  for (int w = 0; w < b->link_words; w++) words[w] = 0;
  for (int m = 0; m < n_mod; m++) {
    const desc_t *d = &desc[m];
    int overloaded = len[m] > b->guarantee;
    int keep = overloaded ? b->keep_min + grant[m] : count[m];
    unsigned sent = 0;
    for (int n = 0; n < NUM_LATENTS; n++) {
      if (!d->present[n]) continue;
      int rank = 0;
      for (int j = 0; j < NUM_LATENTS; j++) {
        if (d->present[j] && ((d->latent[j] & 0x3F) > (d->latent[n] & 0x3F) ||
                              ((d->latent[j] & 0x3F) == (d->latent[n] & 0x3F) && j < n))) {
          rank++;
        }
      }
      if (rank < keep) sent |= 1u << n;
    }
    int truncated = !d->header_only && keep < count[m];
    unsigned header = ((unsigned)m << 12) | (((unsigned)bc & 0x1FFu) << 3) |
                      ((unsigned)truncated << 2) | ((unsigned)(d->header_only != 0) << 1) |
                      (unsigned)(d->c_flag != 0);
    int start_pos = pos;
    put_bits(words, &pos, header, HDR_BITS);
    if (!d->header_only) {
      put_bits(words, &pos, sent, NUM_LATENTS);
      for (int n = 0; n < NUM_LATENTS; n++) {
        if ((sent >> n) & 1u) put_bits(words, &pos, (unsigned)d->latent[n] & 0x3Fu, LATENT_BITS);
      }
    }
    if (grants) {
      grants[m].length = pos - start_pos;
      grants[m].overloaded = overloaded;
      grants[m].granted = d->header_only ? 0 : grant[m];
    }
  }
  if (pos > b->link_bits) fprintf(stderr, "trl_model: packer overflow %d bits\n", pos);
  if (train) {
    for (int w = 0; w < b->link_words; w++) words[w] = TRAIN_WORD;
  }
  return train ? 1 : 0;
}

/* ------------------------------------------------------------------ registers */

enum reg_kind { K_RSVD, K_RO, K_RW, K_W1C, K_RC, K_WO, K_WIN };

enum reg_id {
  R_NONE,
  R_ID,
  R_BUILD,
  R_CTRL,
  R_ORBIT_LEN,
  R_BCR_VALUE,
  R_TRAIN_LEN,
  R_ERR_STATUS,
  R_ERR_CODE,
  R_FC_STATUS,
  R_MOD_STATE,
  R_TEST_PATTERN,
  R_ALIGN_DELAY,
  R_SHIFT_IN,
  R_FRAME_ERR_CNT,
  R_FC_CODE_ERR_CNT,
  R_FC_PHASE_ERR_CNT,
  R_TRAIN_DROP_CNT,
  R_VOTER_MISMATCH_CNT,
  R_CAL,
  R_CTX_CMD,
  R_CTX_STATUS,
  R_STAGE_CRC,
  R_CORR_CNT,
  R_UNCORR_CNT,
  R_WDOG_TRIP_CNT,
  R_WDOG_LAST,
  R_CTX_WIN,
  R_STAGE_WIN
};

typedef struct {
  int kind;
  int id;
  int index;  /* module, bank or TEST_PATTERN register */
  int cell;   /* CAL cell, window word */
} reg_t;

/* Configuration in force (the RW registers). */
typedef struct {
  unsigned ctrl;
  unsigned orbit_len;
  unsigned bcr_value;
  unsigned train_len;
  unsigned test_pattern[TEST_PATTERN_REGS];
  unsigned align_delay[MAX_MODULES];
  unsigned shift_in[MAX_MODULES];
  unsigned cal[MAX_MODULES][NUM_CELLS];
} cfg_t;

static void cfg_reset(cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->orbit_len = ORBIT_LEN_RESET;
  cfg->train_len = TRAIN_LEN_RESET;
  for (int m = 0; m < MAX_MODULES; m++) {
    for (int c = 0; c < NUM_CELLS; c++) cfg->cal[m][c] = GAIN_RESET << 16;
  }
}

static void cfg_write(cfg_t *cfg, const reg_t *r, unsigned data) {
  switch (r->id) {
    case R_CTRL: cfg->ctrl = data & 0x1u; break;
    case R_ORBIT_LEN: cfg->orbit_len = data & 0xFFFu; break;
    case R_BCR_VALUE: cfg->bcr_value = data & 0xFFFu; break;
    case R_TRAIN_LEN: cfg->train_len = data & 0xFFu; break;
    case R_TEST_PATTERN: cfg->test_pattern[r->index] = data & 0x7FFFFFFu; break;
    case R_ALIGN_DELAY: cfg->align_delay[r->index] = data & 0xFu; break;
    case R_SHIFT_IN: cfg->shift_in[r->index] = data & 0xFu; break;
    case R_CAL: cfg->cal[r->index][r->cell] = data & 0x03FF03FFu; break;
    default: break;
  }
}

static reg_t decode_addr(int addr_in, int n_mod) {
  reg_t r;
  unsigned addr = (unsigned)addr_in & 0xFFFFu;
  r.kind = K_RSVD;
  r.id = R_NONE;
  r.index = 0;
  r.cell = 0;
  if (addr & 3u) return r;
  switch (addr) {
    case 0x0000: r.kind = K_RO; r.id = R_ID; return r;
    case 0x0004: r.kind = K_RO; r.id = R_BUILD; return r;
    case 0x0008: r.kind = K_RW; r.id = R_CTRL; return r;
    case 0x000C: r.kind = K_RW; r.id = R_ORBIT_LEN; return r;
    case 0x0010: r.kind = K_RW; r.id = R_BCR_VALUE; return r;
    case 0x0014: r.kind = K_RW; r.id = R_TRAIN_LEN; return r;
    case 0x0018: r.kind = K_W1C; r.id = R_ERR_STATUS; return r;
    case 0x001C: r.kind = K_RC; r.id = R_ERR_CODE; return r;
    case 0x0020: r.kind = K_RO; r.id = R_FC_STATUS; return r;
    case 0x0024: r.kind = K_RO; r.id = R_MOD_STATE; return r;
    case 0x0080: r.kind = K_WO; r.id = R_CTX_CMD; return r;
    case 0x0084: r.kind = K_RO; r.id = R_CTX_STATUS; return r;
    case 0x0088: r.kind = K_RW; r.id = R_STAGE_CRC; return r;
    case 0x02C0: r.kind = K_RC; r.id = R_FC_CODE_ERR_CNT; return r;
    case 0x02C4: r.kind = K_RC; r.id = R_FC_PHASE_ERR_CNT; return r;
    case 0x02C8: r.kind = K_RC; r.id = R_TRAIN_DROP_CNT; return r;
    case 0x02CC: r.kind = K_RC; r.id = R_VOTER_MISMATCH_CNT; return r;
    case 0x02D0: r.kind = K_RC; r.id = R_WDOG_TRIP_CNT; return r;
    case 0x02D4: r.kind = K_RO; r.id = R_WDOG_LAST; return r;
    default: break;
  }
  if (addr >= 0x0040 && addr < 0x0080) {
    r.kind = K_RW;
    r.id = R_TEST_PATTERN;
    r.index = (int)(addr - 0x0040) / 4;
    return r;
  }
  if (addr >= 0x0240 && addr < 0x02C0) {  /* CORR_CNT, UNCORR_CNT: banks 0..N */
    int bank = (int)((addr - 0x0240) & 0x3Fu) / 4;
    if (bank > n_mod) return r;
    r.kind = K_RC;
    r.id = addr < 0x0280 ? R_CORR_CNT : R_UNCORR_CNT;
    r.index = bank;
    return r;
  }
  if (addr >= 0x4000 && addr < 0x7C00) {
    int bank = (int)(addr - 0x4000) >> 10;
    int word = (int)(addr & 0x3FFu) / 4;
    if (bank >= n_mod || word >= IMAGE_WORDS) return r;
    r.kind = K_WIN;
    r.id = R_CTX_WIN;
    r.index = bank;
    r.cell = word;
    return r;
  }
  if (addr >= 0x7C00 && addr < 0x8000) {
    int word = (int)(addr - 0x7C00) / 4;
    if (word >= IMAGE_WORDS) return r;
    r.kind = K_RW;
    r.id = R_STAGE_WIN;
    r.index = n_mod;
    r.cell = word;
    return r;
  }
  int per_module = -1;
  if (addr >= 0x0100 && addr < 0x0140) {
    per_module = R_ALIGN_DELAY;
    r.index = (int)(addr - 0x0100) / 4;
  } else if (addr >= 0x0140 && addr < 0x0180) {
    per_module = R_SHIFT_IN;
    r.index = (int)(addr - 0x0140) / 4;
  } else if (addr >= 0x0200 && addr < 0x0240) {
    per_module = R_FRAME_ERR_CNT;
    r.index = (int)(addr - 0x0200) / 4;
  } else if (addr >= 0x1000 && addr < 0x2000) {
    r.index = (int)(addr - 0x1000) >> 8;
    r.cell = (int)(addr & 0xFFu) / 4;
    if (r.cell < NUM_CELLS) per_module = R_CAL;
  }
  if (per_module < 0 || r.index >= n_mod) {
    r.index = 0;
    r.cell = 0;
    return r;
  }
  r.id = per_module;
  r.kind = (per_module == R_FRAME_ERR_CNT) ? K_RC : K_RW;
  return r;
}

/* ------------------------------------------------------------------ model state */

typedef struct {
  int tag;       /* crossing, -1 empty */
  int code;      /* phase-0 code, -1 none */
  int offphase;  /* off-phase strobes */
} fc_slot_t;

typedef struct {
  int tag;  /* arrival crossing, -1 empty */
  int mask;
  int codes[NUM_CELLS];
} arrival_t;

typedef struct {
  int xing;
  int quarantined;
  int sel_staging;
} mstate_ev_t;

typedef struct {
  int xing;
  int module;
} target_ev_t;

/* Backdoor deposit into a bank during cycle t: a flip (word >= 0) or a load of every word. */
typedef struct {
  int t;
  int bank;
  int word;
  unsigned long long mask;
  unsigned *data;
} deposit_t;

typedef struct {
  int in_force;  /* aligned crossing T from which it is in force (-2 before the lock) */
  int req_t;     /* request cycle 10 x + p (-1 before the lock) */
  int aux;       /* CTX_CMD: commit state when accepted */
  reg_t reg;
  unsigned data;
} write_t;

typedef struct {
  size_t next;  /* next write log entry to apply */
  cfg_t cfg;
} view_t;

typedef struct {
  int quarantined;
  int bank;
  int corrected;
  int poison;
} frame_info_t;

typedef struct {
  int tag;
  int train;
  int dropped;  /* allocated, then dropped by a phase restart before its crossing t + 6 */
  int bc;
  unsigned words[MAX_LINK_WORDS];
  int latents[MAX_MODULES][NUM_LATENTS];
  double reals[MAX_MODULES][NUM_LATENTS];
  grant_t grants[MAX_MODULES];
  frame_info_t info[MAX_MODULES];
  int deficit[MAX_MODULES];  /* D_m after this crossing's allocation */
} result_t;

/* What frame t read from each bank, word by word, and its flags (filled as its views present). */
typedef struct {
  int tag;
  unsigned data[MAX_BANKS][IMAGE_WORDS];
  unsigned char corrected[MAX_BANKS];
  unsigned char poison[MAX_BANKS];
} frame_read_t;

/* What a context write is checked against: state, target, clear busy, module quarantine. */
typedef struct {
  int state;
  int target;
  int busy;
  unsigned char quar[MAX_MODULES];
} acc_view_t;

/* Module state, commit target, BC and CTX_STATUS left by step k (the state of frame k). */
typedef struct {
  int tag;
  unsigned char quarantined[MAX_MODULES];
  unsigned char sel[MAX_MODULES];
  int target;  /* commit target, -1 none */
  int bc;
  int train;   /* training frame */
  unsigned status;
  acc_view_t cmd_view;   /* after the step's command, before the FSM's own transition */
  acc_view_t full_view;  /* after the whole step */
} step_state_t;

enum { CS_IDLE, CS_LOADING, CS_CHECKING, CS_ARMED, CS_SWAP, CS_COPY, CS_RETURN };
enum { OP_STAGE = 1, OP_COMMIT = 2, OP_ABORT = 3, OP_QUARANTINE = 4, OP_CLEAR = 5 };
enum { RESULT_COMMITTED = 0x01 };
enum { CL_NONE, CL_CMD, CL_STAGE, CL_RETURN };

/* Commit timing table, steps after SWAP j: COPY (staging rows presented (j+4, 1)..(j+5, 0) written
 * into m's bank a cycle later), RETURN (own select from frame j + 5), staging zeroing start; IDLE
 * at the step of the last zero row. */
#define SWAP_COPY_STEPS 3
#define SWAP_RETURN_STEPS 5
#define SWAP_ZERO_STEPS 8
/* Watchdog bounds in steps from entering the class (CHECKING; ARMED; SWAP..RETURN together). */
#define WDOG_CHECKING_STEPS 4
#define WDOG_ARMED_MARGIN 16
#define WDOG_SWAP_STEPS 24
/* A module clear starts at the first step s >= its step with s >= u + 4, u the last frame of the
 * module stamped unquarantined (frame u reads its bank until (u+4, 2)). */
#define CLEAR_FRAME_LAG 4
/* a cut clear's first row, held until the relocking cycle */
#define REDO_HOLD 0x3FFFFFFF
#define CS_NO_STATE 7  /* forced encoding that is no state: watched like SWAP..RETURN */
#define NO_END 0x3FFFFFFF

/* Counters and sticky bits of the context store, by id. */
enum {
  CN_CORR = 0,
  CN_UNCORR = CN_CORR + MAX_BANKS,
  CN_WDOG_TRIP = CN_UNCORR + MAX_BANKS,
  CN_WDOG_LAST,
  CN_ERR_UNCORR,
  CN_ERR_COMMIT,
  CN_ERR_WDOG,
  CN_ERR_I2C,  /* ERR_STATUS.I2C: partial word, I2C time-out */
  CN_VOTER,    /* VOTER_MISMATCH_CNT: cycles with copies differing, as the bench reports them */
  CN_ERR_VOTER,
  CN_ERR_CODE, /* event log only: async captures into ERR_CODE */
  CN_COUNT
};

#define EV_LOG 8
#define CHG_LOG 4
#define STATUS_LOG 64
#define XRING 8

typedef struct {
  int lo;
  int hi;
} span_t;

typedef struct {
  int t;
  unsigned diff;
  int exact;  /* CTX_STATUS log: 1 = fixed for requests after cycle t, 0 = crossing resolution */
} change_t;

typedef struct {
  int busy_kind;   /* CL_*: a clear or zeroing in progress (CLEAR_BUSY) */
  int bank;
  int start;       /* cycle of the first row write: (s+1, 0) for a start at step s */
  int rows;        /* rows written */
} engine_t;

typedef struct {
  /* banks */
  unsigned long long cw[MAX_BANKS][IMAGE_WORDS];
  unsigned char status[MAX_BANKS][IMAGE_WORDS];  /* 0 clean, 1 corrected, 2 uncorrectable */
  unsigned data[MAX_BANKS][IMAGE_WORDS];         /* corrected data, as stored if uncorrectable */
  int wr_t[MAX_BANKS][IMAGE_WORDS];              /* last hardware write */
  int wb_t[MAX_BANKS][IMAGE_WORDS];              /* write-back due at the end of this cycle */
  int wb_read[MAX_BANKS][IMAGE_WORDS];           /* the read it comes from */
  unsigned wb_data[MAX_BANKS][IMAGE_WORDS];
  int bank_wr_t[MAX_BANKS];                      /* last cycle with a hardware write */
  unsigned char row_counted[MAX_BANKS][CTX_ROWS]; /* UNCORR_CNT counted until the row is written */
  int row_wr_t[MAX_BANKS][CTX_ROWS];              /* last hardware write into the row */
  int row_found_t[MAX_BANKS][CTX_ROWS];           /* presentation that last counted the row */
  span_t word_open[MAX_BANKS][IMAGE_WORDS];  /* cycles its value is left open (hi NO_END: still) */
  change_t chg[MAX_BANKS][IMAGE_WORDS][CHG_LOG];
  unsigned char chg_pos[MAX_BANKS][IMAGE_WORDS];
  /* two-cycle read pipeline: what the read at t presents at t + 2 */
  int pipe_t[2];
  unsigned char pipe_status[2][MAX_BANKS][CTX_WORDS];
  unsigned pipe_data[2][MAX_BANKS][CTX_WORDS];
  unsigned long long pipe_cw[2][MAX_BANKS][CTX_WORDS];
  /* copy: staging rows presented in cycles copy_from..copy_to, written into bank m a cycle later */
  int copy_from;
  int copy_to;
  int copy_due[2];
  int copy_row[2];
  unsigned long long copy_cw[2][CTX_WORDS];
  /* uncorrectable word presented in crossing c, per bank */
  int upres_tag[XRING];
  unsigned char upres[XRING][MAX_BANKS];

  /* commit FSM */
  int state;
  int target;       /* CTX_STATUS.TARGET */
  int crc_written;
  unsigned stage_crc;
  int result;
  int check_step;   /* step k of the COMMIT */
  int armed_step;
  unsigned check_img[IMAGE_WORDS];
  int check_uncorr;
  int swap_step;
  int swap_module;
  int poison_swapped;
  int zero_started;
  int zero_held;    /* the staging zeroing waited for a module clear (start step left open) */
  int forced;       /* state reached by a backdoor write: no transition but the watchdog */
  int wd_entry;     /* step the watched class was entered (a forced state: the step before) */

  /* clear engine */
  engine_t eng;
  int clear_done;
  int clear_bank;

  /* staging writes stored at this edge */
  int win_n;
  int win_word[4];
  unsigned win_data[4];

  /* module state */
  unsigned char quarantined[MAX_MODULES];
  unsigned char sel[MAX_MODULES];
  int commit_target;

  int bc;
  int bc_synced;    /* a BCR applied since the last phase restart (reset counts as one) */
  int steps_done;   /* newest step applied */
  int frozen_lo;    /* phase restart: edges in [frozen_lo, frozen_hi] make no step */
  int frozen_hi;
  int redo_check;   /* phase restart: a cut check pass, copy or clear runs again in crossing 0 */
  int redo_copy;
  int redo_clear;
  int hold_check;   /* phase restart on the check pass's last row: the pass is complete */
  int check_held;   /* that pass's result due at step 1 of the new lock, no row read again */
  int done_t;       /* newest cycle fully processed */
  int stepped_t;    /* newest cycle whose deposits and step are done */

  /* counters */
  unsigned live[CN_COUNT];
  unsigned snap[CN_COUNT];
  span_t cnt_open[CN_COUNT];  /* cycles a count is left open, until its next clear */
  span_t ev[CN_COUNT][EV_LOG];
  unsigned char ev_pos[CN_COUNT];
  int voter_t[VOTER_LOG];  /* cycles of the latest voter mismatches, plus one (0: none) */
  int voter_pos;
  size_t clr_next;  /* write log: clears of the counters above */
  size_t crc_next;  /* write log: STAGE_CRC writes, stored when they commit (end of phase 9) */
  change_t crc_log[CHG_LOG];
  int crc_log_pos;

  /* CTX_STATUS history and the windows the spec leaves open */
  change_t status_log[STATUS_LOG];
  int status_log_n;
  unsigned status_now;
} store_t;

#define GROW(ptr, count, cap, type)                                   \
  do {                                                                \
    if ((count) == (cap)) {                                           \
      (cap) = (cap) ? 2 * (cap) : 16;                                 \
      (ptr) = (type *)realloc((ptr), (size_t)(cap) * sizeof(type));   \
      if (!(ptr)) {                                                   \
        fprintf(stderr, "trl_model: out of memory\n");                \
        abort();                                                      \
      }                                                               \
    }                                                                 \
  } while (0)

/* Windows the spec leaves open, kept for read_care and write_settled (steps, or cycles for W_FORCE). */
enum {
  W_SWAP,    /* SWAP at step j of module index; STAGE_CRC, CRC_WRITTEN open until end (next STAGE) */
  W_WDOG,    /* commit watchdog trip at step; aux 1 for SWAP..RETURN (index = target quarantined) */
  W_HELD,    /* staging zeroing held by a module clear from step until IDLE at end */
  W_RESULT,  /* RESULT after a SWAP..RETURN trip, until the next result at end */
  W_FORCE,   /* commit state forced at cycle step to index; end = the step it was left */
};

typedef struct {
  int kind;
  int step;
  int index;
  int end;
  int aux;
} open_window_t;

typedef struct {
  int t;
  int state;
} force_t;

typedef struct {
  int ready;
  build_t build;
  int locked;
  int epoch;      /* internal crossing of the present lock's crossing 0 (phase restarts) */
  int cut_tag[RING];    /* internal crossing cut by a forced phase, -1 none */
  int cut_phase[RING];  /* its arrivals seen up to this phase */
  int newest;  /* newest crossing given */
  int now_t;   /* newest cycle given */

  fc_slot_t fc[RING];
  int run_phase;      /* off-phase strobe run (Fast commands): its phase and length */
  int run_len;
  int last_strobe_t;  /* cycle of the newest strobe, for the run's order */
  int trip_t;         /* cycle the phase counter shows 15 after a run of four, -1 none */
  arrival_t arrival[MAX_MODULES][RING];

  mstate_ev_t *mstate[MAX_MODULES];
  int mstate_n[MAX_MODULES];
  int mstate_cap[MAX_MODULES];
  int mstate_next[MAX_MODULES];
  target_ev_t *target;
  int target_n;
  int target_cap;
  int target_next;

  deposit_t *dep;
  int dep_n;
  int dep_cap;
  int dep_next;

  force_t *force;
  int force_n;
  int force_cap;
  int force_next;

  write_t *wlog;
  size_t wlog_n;
  size_t wlog_cap;
  int last_write;  /* aligned crossing from which the last accepted write is in force */

  store_t st;
  view_t stv;  /* configuration as the steps see it */
  step_state_t steps[RING];
  frame_read_t reads[RING];
  open_window_t *win;
  int win_n;
  int win_cap;

  /* frame processing, aligned crossing by crossing */
  view_t proc;
  int processed;
  pack_state_t pack;
  int train_left;
  int train_run;          /* crossings trained in the present window */
  int train_bound;        /* its watchdog bound, TRAIN_LEN + 1 at the window's start */
  int train_force_from;   /* aligned crossing a forced counter acts from, -1 none */
  int train_force_left;
  result_t result[RING];

  /* counters and sticky bits, crossing by crossing */
  size_t fin_next;
  int finalized;
  unsigned frame_err_cnt[MAX_MODULES];
  unsigned fc_code_err_cnt;
  unsigned fc_phase_err_cnt;
  unsigned train_drop_cnt;
  int sticky_fc;
  int sticky_frame;

  /* register bus view, request by request */
  view_t bus;
  int sticky_reg;
  unsigned err_code;
  int err_code_t;      /* cycle ERR_CODE was captured */
  int err_code_async;  /* captured from an async error */
  int err_code_open;   /* a refusal raced an async capture: open until the next clear */
} model_t;

static model_t model;

/* A crossing number of the present lock to the model's own, which runs on across restarts. */
static int ix(int xing) { return xing < 0 ? xing : xing + model.epoch; }

static build_t pack_build;
static pack_state_t pack_alone;
static int pack_ready;

static void free_events(void) {
  for (int m = 0; m < MAX_MODULES; m++) free(model.mstate[m]);
  free(model.target);
  for (int i = 0; i < model.dep_n; i++) free(model.dep[i].data);
  free(model.dep);
  free(model.wlog);
  free(model.win);
  free(model.force);
}

static void store_reset(void) {
  store_t *st = &model.st;
  for (int b = 0; b < MAX_BANKS; b++) {
    for (int w = 0; w < IMAGE_WORDS; w++) {
      st->wr_t[b][w] = -100;
      st->wb_t[b][w] = -100;
      for (int i = 0; i < CHG_LOG; i++) st->chg[b][w][i].t = -1000;
    }
    st->bank_wr_t[b] = -100;
    for (int r = 0; r < CTX_ROWS; r++) st->row_wr_t[b][r] = -100;
  }
  st->pipe_t[0] = st->pipe_t[1] = -100;
  for (int i = 0; i < XRING; i++) st->upres_tag[i] = -100;
  for (int m = 0; m < MAX_MODULES; m++) st->quarantined[m] = 1;
  st->commit_target = -1;
  st->swap_step = -1000;
  st->swap_module = -1;
  st->check_step = -1000;
  st->bc_synced = 1;
  st->steps_done = -1;
  st->frozen_lo = -1;
  st->frozen_hi = -2;
  for (int b = 0; b < MAX_BANKS; b++) {
    for (int r = 0; r < CTX_ROWS; r++) st->row_found_t[b][r] = -100;
  }
  for (int b = 0; b < MAX_BANKS; b++) {
    for (int w = 0; w < IMAGE_WORDS; w++) st->word_open[b][w].lo = st->word_open[b][w].hi = -1;
  }
  for (int id = 0; id < CN_COUNT; id++) st->cnt_open[id].lo = st->cnt_open[id].hi = -1;
  st->copy_from = st->copy_to = -100;
  st->copy_due[0] = st->copy_due[1] = -100;
  st->done_t = -1;
  st->stepped_t = -1;
  for (int id = 0; id < CN_COUNT; id++) {
    for (int i = 0; i < EV_LOG; i++) st->ev[id][i].lo = st->ev[id][i].hi = -1000;
  }
}

void trl_model_reset(int num_modules) {
  if (model.ready) free_events();
  memset(&model, 0, sizeof(model));
  model.ready = 1;
  model.build = make_build(num_modules);
  model.newest = -1;
  model.now_t = -1;
  for (int i = 0; i < RING; i++) model.cut_tag[i] = -1;
  for (int i = 0; i < RING; i++) {
    model.fc[i].tag = -1;
    model.result[i].tag = -1;
    model.steps[i].tag = -100;
    model.reads[i].tag = -100;
    for (int m = 0; m < MAX_MODULES; m++) model.arrival[m][i].tag = -1;
  }
  model.last_write = -100;
  cfg_reset(&model.proc.cfg);
  cfg_reset(&model.bus.cfg);
  cfg_reset(&model.stv.cfg);
  model.processed = -1;
  model.finalized = -1;
  model.train_force_from = -1;
  model.err_code_t = -1000;
  model.last_strobe_t = -1000;
  model.trip_t = -1;
  store_reset();
}

static void ensure_ready(void) {
  if (!model.ready) trl_model_reset(12);
}

/* A run of four off-phase strobes restarts the block on its trip cycle, which comes two cycles
 * after the fourth strobe: applied by the first call given for that cycle or later. */
static void restart_at(int k, int phase, int forced);

static void trip_now(void) {
  int t = model.trip_t;
  model.trip_t = -1;
  restart_at(t / CYCLES_PER_XING, t % CYCLES_PER_XING, 0);
}

static void trip_check(int xing, int phase) {
  if (model.trip_t >= 0 && xing >= 0 && CYCLES_PER_XING * ix(xing) + phase >= model.trip_t) {
    trip_now();
  }
}

static unsigned sat_add(unsigned count, unsigned inc) {
  return (count + inc > CNT_MAX) ? CNT_MAX : count + inc;
}
/* ------------------------------------------------------------------ backdoor events */

static void warn_late(const char *what, int xing) {
  if (xing <= model.processed) {
    fprintf(stderr, "trl_model: %s for crossing %d given after crossing %d was processed\n", what,
            xing, model.processed);
  }
}

void trl_model_module_state(int xing, int module, int quarantined, int sel_staging) {
  ensure_ready();
  trip_check(xing, 0);
  if (module < 0 || module >= model.build.modules) return;
  xing = ix(xing);
  warn_late("module state", xing);
  if (xing <= model.st.steps_done) {
    fprintf(stderr, "trl_model: module state for crossing %d after step %d, applied at the next\n",
            xing, model.st.steps_done);
    xing = model.st.steps_done + 1;
  }
  GROW(model.mstate[module], model.mstate_n[module], model.mstate_cap[module], mstate_ev_t);
  int i = model.mstate_n[module]++;
  while (i > model.mstate_next[module] && model.mstate[module][i - 1].xing > xing) {
    model.mstate[module][i] = model.mstate[module][i - 1];
    i--;
  }
  model.mstate[module][i].xing = xing;
  model.mstate[module][i].quarantined = quarantined ? 1 : 0;
  model.mstate[module][i].sel_staging = sel_staging ? 1 : 0;
}

void trl_model_commit_target(int xing, int module) {
  ensure_ready();
  trip_check(xing, 0);
  xing = ix(xing);
  warn_late("commit target", xing);
  if (xing <= model.st.steps_done) xing = model.st.steps_done + 1;
  GROW(model.target, model.target_n, model.target_cap, target_ev_t);
  int i = model.target_n++;
  while (i > model.target_next && model.target[i - 1].xing > xing) {
    model.target[i] = model.target[i - 1];
    i--;
  }
  model.target[i].xing = xing;
  model.target[i].module = module;
}

static void apply_force(int value, int t);
static void store_to(int t, int full);
static void voter_mismatch(int t);

void trl_model_commit_force(int xing, int phase, int state) {
  ensure_ready();
  trip_check(xing, phase);
  if (!model.locked) return;  /* no steps before the lock */
  store_t *st = &model.st;
  int t = 10 * ix(xing) + phase;
  if (t < st->stepped_t || (t == st->stepped_t && t % 10 == 0)) {
    fprintf(stderr, "trl_model: commit state forced at cycle %d after the model began cycle %d\n", t,
            st->stepped_t);
    t = st->stepped_t + 1;
  }
  if (t > model.now_t) model.now_t = t;
  if (t == st->stepped_t) {  /* this cycle's step is behind it: apply now */
    apply_force(state, t);
    return;
  }
  GROW(model.force, model.force_n, model.force_cap, force_t);
  int i = model.force_n++;
  while (i > model.force_next && model.force[i - 1].t > t) {
    model.force[i] = model.force[i - 1];
    i--;
  }
  model.force[i].t = t;
  model.force[i].state = state;
}

void trl_model_train_force(int xing, int phase, int left) {
  ensure_ready();
  trip_check(xing, phase);
  if (!model.locked || xing < 0) return;
  if (phase < 2) {
    fprintf(stderr, "trl_model: training counter forced on phase %d, taken from crossing %d\n", phase,
            xing + 1);
  }
  int from = xing + 1;
  if (from <= model.st.steps_done) {
    fprintf(stderr, "trl_model: training counter forced for crossing %d after its step\n", from);
    from = model.st.steps_done + 1;
  }
  model.train_force_from = from;
  model.train_force_left = left < 0 ? 0 : left;
  int t = 10 * ix(xing) + phase;
  store_to(t - 1, 1);
  if (model.train_force_left != model.train_left) voter_mismatch(t);
}

void trl_model_voter_mismatch(int xing, int phase) {
  ensure_ready();
  trip_check(xing, phase);
  if (!model.locked || xing < 0) return;
  int t = 10 * ix(xing) + phase;
  store_to(t - 1, 1);
  voter_mismatch(t);
}

/* ------------------------------------------------------------------ context store: banks */

static void log_change(int bank, int word, int t, unsigned diff) {
  store_t *st = &model.st;
  if (!diff) return;
  int i = st->chg_pos[bank][word];
  st->chg[bank][word][i].t = t;
  st->chg[bank][word][i].diff = diff;
  st->chg_pos[bank][word] = (unsigned char)((i + 1) % CHG_LOG);
}

/* Sets a codeword (t: cycle, for the data change log) and its decode. */
static void set_word(int bank, int word, unsigned long long cw, int t) {
  store_t *st = &model.st;
  unsigned data;
  int status = trl_model_secded_decode(cw & CODEWORD_MASK, &data);
  log_change(bank, word, t, data ^ st->data[bank][word]);
  st->cw[bank][word] = cw & CODEWORD_MASK;
  st->status[bank][word] = (unsigned char)status;
  st->data[bank][word] = data;
}

/* A write through the bank's write port at the end of cycle t. */
/* Open spans: opened at t until closed (a rewrite, a counter clear). */
static void open_mark(span_t *s, int t) {
  if (s->lo < 0 || s->hi != NO_END) {
    s->lo = t;
    s->hi = NO_END;
  }
}

static void open_close(span_t *s, int t) {
  if (s->lo >= 0 && s->hi == NO_END) s->hi = t;
}

static int open_in(const span_t *s, int lo, int hi) { return s->lo >= 0 && s->lo <= hi && s->hi >= lo; }

static void hw_write(int bank, int word, unsigned long long cw, int t) {
  store_t *st = &model.st;
  int row = word / CTX_WORDS;
  set_word(bank, word, cw, t);
  open_close(&st->word_open[bank][word], t);
  st->wr_t[bank][word] = t;
  st->bank_wr_t[bank] = t;
  /* a write into the row in the cycle it was found: whether the row stays counted is open */
  if (st->row_found_t[bank][row] == t) open_mark(&st->cnt_open[CN_UNCORR + bank], t);
  st->row_counted[bank][row] = 0;
  st->row_wr_t[bank][row] = t;
}

static void apply_deposit(const deposit_t *d, int t) {
  store_t *st = &model.st;
  /* a flip into staging while its zeroing waits for a module clear: the start step is open */
  if (d->word >= 0 && model.locked && d->bank == model.build.modules && st->zero_held) {
    open_mark(&st->word_open[d->bank][d->word], t);
    open_mark(&st->cnt_open[CN_CORR + d->bank], t);
    open_mark(&st->cnt_open[CN_UNCORR + d->bank], t);
    open_mark(&st->cnt_open[CN_ERR_UNCORR], t);
  }
  if (d->word < 0) {
    for (int w = 0; w < IMAGE_WORDS; w++) set_word(d->bank, w, secded_encode(d->data[w]), t);
  } else {
    set_word(d->bank, d->word, model.st.cw[d->bank][d->word] ^ d->mask, t);
  }
}

static void add_deposit(int t, int bank, int word, unsigned long long mask, const unsigned *data,
                        int quiet) {
  if (!model.locked && t < 0) {  /* before the lock: part of the state at crossing 0 */
    deposit_t d = {t, bank, word, mask, (unsigned *)data};
    apply_deposit(&d, -1);
    return;
  }
  if (t <= model.st.done_t) {
    if (!quiet) {
      fprintf(stderr, "trl_model: bank deposit for cycle %d after cycle %d was read, applied at %d\n",
              t, model.st.done_t, model.st.done_t + 1);
    }
    t = model.st.done_t + 1;
  }
  if (t > model.now_t) model.now_t = t;
  GROW(model.dep, model.dep_n, model.dep_cap, deposit_t);
  int i = model.dep_n++;
  while (i > model.dep_next && model.dep[i - 1].t > t) {
    model.dep[i] = model.dep[i - 1];
    i--;
  }
  model.dep[i].t = t;
  model.dep[i].bank = bank;
  model.dep[i].word = word;
  model.dep[i].mask = mask & CODEWORD_MASK;
  model.dep[i].data = NULL;
  if (data) {
    model.dep[i].data = (unsigned *)malloc(IMAGE_WORDS * sizeof(unsigned));
    if (!model.dep[i].data) abort();
    memcpy(model.dep[i].data, data, IMAGE_WORDS * sizeof(unsigned));
  }
}

void trl_model_bank_load_at(int xing, int phase, int bank, const unsigned int *data) {
  ensure_ready();
  trip_check(xing, phase);
  if (bank < 0 || bank > model.build.modules) return;
  if (model.locked) xing = ix(xing);
  if (model.locked) warn_late("bank load", xing);
  int t = (!model.locked && xing <= 0) ? -1 : 10 * xing + phase;
  add_deposit(t, bank, -1, 0, data, 1);
}

void trl_model_bank_load(int bank, const unsigned int *data) {
  ensure_ready();
  trl_model_bank_load_at(model.locked ? model.newest - model.epoch : -1, 0, bank, data);
}

void trl_model_bank_flip_at(int xing, int phase, int bank, int word, unsigned long long mask39) {
  ensure_ready();
  trip_check(xing, phase);
  if (bank < 0 || bank > model.build.modules || word < 0 || word >= IMAGE_WORDS) return;
  add_deposit(10 * ix(xing) + phase, bank, word, mask39, NULL, 0);
}

void trl_model_bank_flip(int xing, int bank, int word, unsigned long long mask39) {
  ensure_ready();
  trip_check(xing, 0);
  if (bank < 0 || bank > model.build.modules || word < 0 || word >= IMAGE_WORDS) return;
  add_deposit(10 * ix(xing), bank, word, mask39, NULL, 1);
}

/* ---- second round of the phase rule: upsets while unlocked after a restart */

/* The unlocked cycles are the rest of the forced crossing in the model's count; the flip is
 * deposited on the first of them and the scrub (rows in turn) finds it there or in crossing 0. */
void trl_model_bank_flip_unlocked(int bank, int word, unsigned long long mask39) {
  ensure_ready();
  if (model.locked || model.st.frozen_lo < 0) {
    fprintf(stderr, "trl_model: unlocked flip outside an unlocked span after a restart, ignored\n");
    return;
  }
  if (bank < 0 || bank > model.build.modules || word < 0 || word >= IMAGE_WORDS) return;
  add_deposit(model.st.frozen_lo + 1, bank, word, mask39, NULL, 1);
}

/* ------------------------------------------------------------------ context store: events */

static void note_event(int id, int lo, int hi) {
  store_t *st = &model.st;
  int i = st->ev_pos[id];
  st->ev[id][i].lo = lo;
  st->ev[id][i].hi = hi;
  st->ev_pos[id] = (unsigned char)((i + 1) % EV_LOG);
}

static void count_event(int id, int t) {
  model.st.live[id] = sat_add(model.st.live[id], 1);
  note_event(id, t, t);
}

static void sticky_event(int id, int lo, int hi) {
  model.st.live[id] = 1;
  note_event(id, lo, hi);
}

/* Copies of a triplicated register differ in cycle t (Registers): one count per such cycle,
 * whichever units the mismatches are in. */
static void voter_mismatch(int t) {
  store_t *st = &model.st;
  for (int i = 0; i < VOTER_LOG; i++) {
    if (st->voter_t[i] == t + 1) return;
  }
  st->voter_t[st->voter_pos] = t + 1;
  st->voter_pos = (st->voter_pos + 1) % VOTER_LOG;
  st->live[CN_VOTER] = sat_add(st->live[CN_VOTER], 1);
  note_event(CN_VOTER, t, t + VOTER_SLACK);
  sticky_event(CN_ERR_VOTER, t, t + VOTER_SLACK);
}

/* Whether an event of id may fall in cycles [lo, hi]. */
static int event_in(int id, int lo, int hi) {
  for (int i = 0; i < EV_LOG; i++) {
    const span_t *s = &model.st.ev[id][i];
    if (s->hi >= lo && s->lo <= hi) return 1;
  }
  return 0;
}

/* An async error at cycle t (commit result or watchdog); slack: cycles either side the spec
 * leaves open. */
static void async_error(int code, unsigned addr, int t, int slack) {
  if (code == ERR_WATCHDOG) {
    sticky_event(CN_ERR_WDOG, t - slack, t + slack);
  } else if (code != ERR_ABORT_CMD) {
    sticky_event(CN_ERR_COMMIT, t - slack, t + slack);
  } else {
    return;
  }
  if (model.err_code == 0) {
    model.err_code = (unsigned)code | (addr << 16);
    model.err_code_t = t;
    model.err_code_async = 1;
    note_event(CN_ERR_CODE, t - slack, t + slack);
  }
}

static void refuse(int code, int addr, int t) {
  model.sticky_reg = 1;
  if (model.err_code == 0) {
    model.err_code = (unsigned)code | (((unsigned)addr & 0xFFFFu) << 16);
    model.err_code_t = t;
    model.err_code_async = 0;
  } else if (model.err_code_async && t - model.err_code_t <= CYCLES_PER_XING) {
    model.err_code_open = 1;  /* the async error may reach ERR_CODE after this refusal */
  }
}

/* ------------------------------------------------------------------ context store: status */

#define ST_STATE 0x7u
#define ST_TARGET 0xF0u
#define ST_CRC_WRITTEN 0x100u
#define ST_CLEAR_BUSY 0x200u
#define ST_CLEAR_DONE 0x400u
#define ST_RESULT 0xFF0000u
/* CLEAR_BUSY and CLEAR_DONE are fixed from the cycle after their edge ("from (s+2, 0)", "from
 * the command's step"); the other fields are read at crossing resolution. */
#define ST_CLEAR_FLAGS (ST_CLEAR_BUSY | ST_CLEAR_DONE)

static unsigned status_value(void) {
  const store_t *st = &model.st;
  unsigned v = (unsigned)st->state;
  if (st->state != CS_IDLE) v |= ((unsigned)st->target & 0xFu) << 4;
  v |= (unsigned)st->crc_written << 8;
  v |= (unsigned)(st->eng.busy_kind != CL_NONE) << 9;
  v |= (unsigned)st->clear_done << 10;
  v |= ((unsigned)st->clear_bank & 0xFu) << 12;
  v |= ((unsigned)st->result & 0xFFu) << 16;
  return v;
}

static void status_log(int t, unsigned diff, int exact) {
  store_t *st = &model.st;
  change_t *c = &st->status_log[st->status_log_n % STATUS_LOG];
  c->t = t;
  c->diff = diff;
  c->exact = exact;
  st->status_log_n++;
}

static void status_update(int t) {
  store_t *st = &model.st;
  unsigned v = status_value();
  unsigned diff = v ^ st->status_now;
  if (!diff) return;
  if (diff & ST_CLEAR_FLAGS) status_log(t, diff & ST_CLEAR_FLAGS, 1);
  if (diff & ~ST_CLEAR_FLAGS) status_log(t, diff & ~ST_CLEAR_FLAGS, 0);
  st->status_now = v;
}

static open_window_t *add_window(int kind, int step, int index) {
  GROW(model.win, model.win_n, model.win_cap, open_window_t);
  open_window_t *w = &model.win[model.win_n++];
  w->kind = kind;
  w->step = step;
  w->index = index;
  w->end = NO_END;
  w->aux = 0;
  return w;
}

/* Ends the open windows of a kind at step k. */
static void close_windows(int kind, int k) {
  for (int i = 0; i < model.win_n; i++) {
    if (model.win[i].kind == kind && model.win[i].end == NO_END) model.win[i].end = k;
  }
}

static int clear_busy(void) { return model.st.eng.busy_kind != CL_NONE; }

/* ------------------------------------------------------------------ context store: commit */

/* Range check of the specification on a corrected image; 1 = passes. */
static int range_ok(const unsigned *img) {
  for (int r = 0; r < CTX_ROWS; r++) {
    for (int w = 0; w <= 16; w++) {
      unsigned v = img[CTX_WORDS * r + w];
      if (v >> 30) return 0;
      for (int s = 0; s < 5; s++) {
        if (((v >> (6 * s)) & 0x3Fu) == 0x20u) return 0;  /* -32 */
      }
    }
    unsigned w0 = img[CTX_WORDS * r];
    if ((w0 >> 24) & 0x3Fu) return 0;  /* slot 4 of word 0 */
    if (r == 9 && w0) return 0;
    /* unused layer-2 slots: word 16 holds lanes 75..79; lanes 77..79 (slots 2..4) at every row,
     * lane 76 (slot 1) at rows 8 and 9 */
    unsigned w16 = img[CTX_WORDS * r + 16];
    if ((w16 >> 12) & 0x3FFFFu) return 0;
    if (r >= 8 && ((w16 >> 6) & 0x3Fu)) return 0;
  }
  for (int r = 0; r < 8; r++) {
    unsigned p = img[CTX_WORDS * r + PARAM_WORD];
    int lo = sext(p, 16);
    int hi = sext(p >> 16, 16);
    if (lo < -16384 || lo > 16383 || hi < -16384 || hi > 16383) return 0;
  }
  if (img[CTX_WORDS * 8 + PARAM_WORD] >> 8) return 0;
  if (img[CTX_WORDS * 9 + PARAM_WORD] >> 6) return 0;
  return 1;
}

static void set_stage_crc(unsigned value, int t) {
  store_t *st = &model.st;
  st->crc_log[st->crc_log_pos].t = t;
  st->crc_log[st->crc_log_pos].diff = value ^ st->stage_crc;
  st->crc_log_pos = (st->crc_log_pos + 1) % CHG_LOG;
  st->stage_crc = value;
}

static void start_engine(int kind, int bank, int start) {
  store_t *st = &model.st;
  st->eng.busy_kind = kind;
  st->eng.bank = bank;
  st->eng.start = start;
  st->eng.rows = 0;
}

/* Last frame of module m up to frame k stamped unquarantined (quar_k: the state of frame k);
 * far in the past if none of the frames still in flight. */
static int last_unquarantined_frame(int m, int k, const unsigned char *quar_k) {
  for (int t = k; t >= 0 && t > k - 2 * CLEAR_FRAME_LAG; t--) {
    if (t != k && model.steps[t % RING].tag != t) break;
    int q = (t == k) ? quar_k[m] : model.steps[t % RING].quarantined[m];
    if (!q) return t;
  }
  return -1000;
}

static void set_result(int result, int k) {
  model.st.result = result;
  close_windows(W_RESULT, k);
}

static void to_loading(int result, int k, int t) {
  store_t *st = &model.st;
  st->state = CS_LOADING;
  st->forced = 0;
  close_windows(W_FORCE, k);
  set_result(result, k);
  async_error(result, ADDR_CTX_CMD, t, 0);
}

/* Is an ABORT, or a QUARANTINE of the target, accepted by the edge t and not yet applied? */
static int swap_blocked(int t) {
  for (size_t i = model.stv.next; i < model.wlog_n; i++) {
    const write_t *w = &model.wlog[i];
    if (w->reg.id != R_CTX_CMD || w->req_t > t) continue;
    int op = (int)(w->data & 0xFu);
    int arg = (int)((w->data >> 8) & 0xFu);
    if (op == OP_ABORT || (op == OP_QUARANTINE && arg == model.st.target)) return 1;
  }
  return 0;
}

/* A clear or staging zeroing starting at step s writes row r at the end of (s+1, r), row 0 at
 * the step edge itself; CLEAR_BUSY 0 (CLEAR_DONE 1) from (s+2, 0). */
static int clear_start_cycle(int s) { return 10 * (s + 1); }

static void apply_command(const write_t *w, int k, int t) {
  store_t *st = &model.st;
  int n = model.build.modules;
  int op = (int)(w->data & 0xFu);
  int arg = (int)((w->data >> 8) & 0xFu);
  switch (op) {
    case OP_STAGE:
      st->target = arg;
      st->state = CS_LOADING;
      st->forced = 0;
      close_windows(W_FORCE, k);
      set_stage_crc(0, t);
      st->crc_written = 0;
      close_windows(W_SWAP, k);
      start_engine(CL_STAGE, n, clear_start_cycle(k));
      break;
    case OP_COMMIT:
      st->state = CS_CHECKING;
      st->forced = 0;
      st->check_step = k;
      st->wd_entry = k;
      st->check_uncorr = 0;
      st->check_held = 0;
      memset(st->check_img, 0, sizeof(st->check_img));
      break;
    case OP_ABORT:
      if (w->aux == CS_LOADING && st->state == CS_LOADING) {
        st->state = CS_IDLE;
      } else {
        to_loading(ERR_ABORT_CMD, k, t);
      }
      break;
    case OP_QUARANTINE:
      st->quarantined[arg] = 1;
      if (arg == st->target && (st->state == CS_CHECKING || st->state == CS_ARMED)) {
        to_loading(ERR_ABORT_QUAR, k, t);
      }
      break;
    case OP_CLEAR: {
      st->clear_bank = arg;
      st->clear_done = 0;
      int s_step = k;
      if (arg < n) {
        int u = last_unquarantined_frame(arg, k, st->quarantined);
        int wait_to = u + CLEAR_FRAME_LAG;
        /* the wait counts steps: edges a phase restart froze do not count */
        for (int f = u + 1; f < k; f++) {
          if (10 * (f + 1) >= st->frozen_lo && 10 * (f + 1) <= st->frozen_hi) wait_to++;
        }
        if (wait_to > s_step) s_step = wait_to;
      }
      start_engine(CL_CMD, arg, clear_start_cycle(s_step));
      break;
    }
    default: break;
  }
}

/* Commit watchdog trip at step k: CHECKING, ARMED to LOADING; SWAP..RETURN (and the forced
 * non-state) to IDLE with the target quarantined and its own select. RESULT WATCHDOG. */
static void wdog_trip(int k, int t) {
  store_t *st = &model.st;
  int n = model.build.modules;
  int m = st->target;
  int swap_class = st->state != CS_CHECKING && st->state != CS_ARMED;
  if (!swap_class) {
    st->state = CS_LOADING;
    set_result(ERR_WATCHDOG, k);
  } else {
    st->state = CS_IDLE;
    set_result(ERR_WATCHDOG, k);
    add_window(W_RESULT, k, m);  /* the table names RESULT only for CHECKING and ARMED */
    if (m >= 0 && m < n) {
      st->quarantined[m] = 1;
      st->sel[m] = 0;
    }
    st->commit_target = -1;
    st->zero_started = 0;
    if (st->zero_held) close_windows(W_HELD, k);
    st->zero_held = 0;
  }
  st->forced = 0;
  close_windows(W_FORCE, k);
  async_error(ERR_WATCHDOG, ADDR_WDOG_LAST, t, CYCLES_PER_XING);
  st->live[CN_WDOG_TRIP] = sat_add(st->live[CN_WDOG_TRIP], 1);
  note_event(CN_WDOG_TRIP, t - CYCLES_PER_XING, t + CYCLES_PER_XING);
  st->live[CN_WDOG_LAST] = WDOG_ID_COMMIT;
  note_event(CN_WDOG_LAST, t - CYCLES_PER_XING, t + CYCLES_PER_XING);
  open_window_t *w = add_window(W_WDOG, k, m);
  w->aux = swap_class;
}

/* Watchdog of the state held at step k (no transition of its own at this step). */
static void wdog_check(int k, int t) {
  const store_t *st = &model.st;
  int bound;
  switch (st->state) {
    case CS_CHECKING: bound = WDOG_CHECKING_STEPS; break;
    case CS_ARMED: bound = (int)model.stv.cfg.orbit_len + WDOG_ARMED_MARGIN; break;
    case CS_SWAP:
    case CS_COPY:
    case CS_RETURN:
    case CS_NO_STATE: bound = WDOG_SWAP_STEPS; break;
    default: return;
  }
  if (k - st->wd_entry >= bound) wdog_trip(k, t);
}

/* The commit FSM's own transition at step k (edge t), after the command. A transition at the
 * step of a watchdog bound wins. */
static void commit_transition(int k, int t) {
  store_t *st = &model.st;
  int n = model.build.modules;
  int uncorr_staging = model.st.upres_tag[k % XRING] == k && model.st.upres[k % XRING][n];
  if (st->forced) {  /* a state reached by a backdoor write waits for its watchdog */
    wdog_check(k, t);
    return;
  }
  switch (st->state) {
    case CS_CHECKING:
      if (k == st->check_step + 2) {
        int code = 0;
        if (st->check_uncorr) {
          code = ERR_CHECK_UNCORR;
        } else if (!st->crc_written || trl_model_image_crc(st->check_img) != st->stage_crc) {
          code = ERR_CHECK_CRC;
        } else if (!range_ok(st->check_img)) {
          code = ERR_CHECK_RANGE;
        }
        if (code) {
          to_loading(code, k, t);
        } else {
          st->state = CS_ARMED;
          st->armed_step = k;
          st->wd_entry = k;
        }
        return;
      }
      break;
    case CS_ARMED:
      if (uncorr_staging) {
        to_loading(ERR_ABORT_UNCORR, k, t);
        return;
      }
      /* an orbit boundary: BC = 0, and a BCR since any phase restart */
      if (k >= st->check_step + 3 && st->bc == 0 && st->bc_synced && !swap_blocked(t)) {
        int m = st->target;
        st->state = CS_SWAP;
        st->swap_step = k;
        st->wd_entry = k;
        st->swap_module = m;
        st->poison_swapped = 0;
        st->zero_started = 0;
        st->zero_held = 0;
        st->sel[m] = 1;
        st->quarantined[m] = 0;
        st->commit_target = m;
        add_window(W_SWAP, k, m);
        return;
      }
      break;
    case CS_SWAP:
    case CS_COPY:
    case CS_RETURN: {
      int age = k - st->swap_step;
      int m = st->swap_module;
      if (uncorr_staging && !st->poison_swapped) {
        st->poison_swapped = 1;  /* recorded when seen (Commit results and errors) */
        set_result(ERR_POISON_SWAPPED, k);
        async_error(ERR_POISON_SWAPPED, ADDR_CTX_CMD, t, 0);
      }
      if (st->state == CS_SWAP && age >= SWAP_COPY_STEPS) {
        st->state = CS_COPY;  /* staging rows presented (j+4, 1)..(j+5, 0) */
        st->copy_from = t + 1;
        st->copy_to = t + CYCLES_PER_XING;
        return;
      }
      if (st->state == CS_COPY && age >= SWAP_RETURN_STEPS) {
        st->state = CS_RETURN;
        st->sel[m] = 0;
        return;
      }
      if (st->state == CS_RETURN && !st->zero_started && age >= SWAP_ZERO_STEPS) {
        if (!clear_busy()) {
          start_engine(CL_RETURN, n, clear_start_cycle(k));
          st->zero_started = 1;
          return;
        }
        if (!st->zero_held) {
          st->zero_held = 1;  /* a module clear holds the engine: start and IDLE step open */
          add_window(W_HELD, k, m);
        }
      }
      /* the first step with the zeroing done, also when this step's command starts a clear */
      if (st->state == CS_RETURN && st->zero_started && st->eng.busy_kind != CL_RETURN) {
        st->state = CS_IDLE;
        set_result(st->poison_swapped ? (int)ERR_POISON_SWAPPED : (int)RESULT_COMMITTED, k);
        st->commit_target = -1;
        if (st->zero_held) close_windows(W_HELD, k);
        st->zero_held = 0;
        return;
      }
      break;
    }
    default: break;
  }
  wdog_check(k, t);
}

static void fill_view(acc_view_t *v, const unsigned char *quar, int busy) {
  v->state = model.st.state;
  v->target = model.st.target;
  v->busy = busy;
  memcpy(v->quar, quar, sizeof(v->quar));
}

/* Step k at the edge t = 10 (k + 1): BC, backdoor state, command, transition, automatic
 * quarantine; the state left is that of frame k. */
/* Training window of aligned crossing k (LINK_RESET, TRAIN_LEN) and its watchdog (Watchdogs,
 * id 3): at most TRAIN_LEN + 1 crossings, TRAIN_LEN as in force where the window starts, for the
 * window's length and its bound. Only a forced counter reaches the bound; the trip ends training
 * from crossing k, frame k - 1 being the last of the TRAIN_LEN + 1. */
static int train_window(int k, int code, const cfg_t *cfg, int t) {
  store_t *st = &model.st;
  if (model.train_force_from >= 0 && k >= model.train_force_from) {
    model.train_left = model.train_force_left;
    model.train_force_from = -1;
  }
  if (code == FC_LINK_RESET) {  /* starts or restarts the window */
    model.train_left = (int)cfg->train_len;
    model.train_run = 0;
  }
  if (model.train_left > 0 && model.train_run == 0) model.train_bound = (int)cfg->train_len + 1;
  if (model.train_left > 0 && model.train_run >= model.train_bound) {
    model.train_left = 0;
    if (model.err_code != 0 && !model.err_code_async && t - model.err_code_t <= TRAIN_WDOG_SLACK) {
      model.err_code_open = 1;  /* a refusal just before may come after the trip */
    }
    async_error(ERR_WATCHDOG, ADDR_WDOG_LAST, t, TRAIN_WDOG_SLACK);
    st->live[CN_WDOG_TRIP] = sat_add(st->live[CN_WDOG_TRIP], 1);
    note_event(CN_WDOG_TRIP, t - TRAIN_WDOG_SLACK, t + TRAIN_WDOG_SLACK);
    st->live[CN_WDOG_LAST] = WDOG_ID_TRAINING;
    note_event(CN_WDOG_LAST, t - TRAIN_WDOG_SLACK, t + TRAIN_WDOG_SLACK);
  }
  int train = model.train_left > 0;
  if (train) {
    model.train_left--;
    model.train_run++;
  } else {
    model.train_run = 0;
  }
  return train;
}

static void store_step(int k, int t) {
  store_t *st = &model.st;
  const build_t *b = &model.build;
  int n = b->modules;
  /* backdoor module state and commit target written for crossing k (before the command) */
  for (int m = 0; m < n; m++) {
    while (model.mstate_next[m] < model.mstate_n[m] &&
           model.mstate[m][model.mstate_next[m]].xing <= k) {
      const mstate_ev_t *e = &model.mstate[m][model.mstate_next[m]++];
      st->quarantined[m] = (unsigned char)e->quarantined;
      st->sel[m] = (unsigned char)e->sel_staging;
    }
  }
  while (model.target_next < model.target_n && model.target[model.target_next].xing <= k) {
    st->commit_target = model.target[model.target_next++].module;
  }
  /* configuration and commands in force from aligned crossing k */
  while (model.stv.next < model.wlog_n && model.wlog[model.stv.next].in_force <= k) {
    const write_t *w = &model.wlog[model.stv.next++];
    cfg_write(&model.stv.cfg, &w->reg, w->data);
    if (w->reg.id == R_CTX_CMD) apply_command(w, k, t);
    if (w->reg.id == R_STAGE_WIN && st->win_n < 4) {
      st->win_word[st->win_n] = w->reg.cell;
      st->win_data[st->win_n] = w->data;
      st->win_n++;
    }
  }
  step_state_t *s = &model.steps[k % RING];
  fill_view(&s->cmd_view, st->quarantined, clear_busy());
  /* bunch counter of aligned crossing k */
  const cfg_t *cfg = &model.stv.cfg;
  int code = (model.fc[k % RING].tag == k) ? model.fc[k % RING].code : -1;
  if (code == FC_BCR) {
    st->bc = (int)cfg->bcr_value;
    st->bc_synced = 1;
  } else if (k == model.epoch) {
    st->bc = 0;
  } else {
    st->bc = ((unsigned)st->bc + 1u >= cfg->orbit_len) ? 0 : st->bc + 1;
  }
  s->train = train_window(k, code, cfg, t);
  commit_transition(k, t);
  /* automatic quarantine: uncorrectable word presented in crossing k in the bank frame k reads */
  if (st->upres_tag[k % XRING] == k) {
    for (int m = 0; m < n; m++) {
      int bank = (st->sel[m] && st->commit_target == m) ? n : m;
      if (st->upres[k % XRING][bank]) st->quarantined[m] = 1;
    }
  }
  fill_view(&s->full_view, st->quarantined, clear_busy());
  s->tag = k;
  memcpy(s->quarantined, st->quarantined, sizeof(s->quarantined));
  memcpy(s->sel, st->sel, sizeof(s->sel));
  s->target = st->commit_target;
  s->bc = st->bc;
  status_update(t);
  s->status = st->status_now;
  st->steps_done = k;
}

/* ------------------------------------------------------------------ context store: cycles */

static int is_layer1_word(int row, int word) {
  return word == 0 || (word == PARAM_WORD && (row <= 1 || row == 8));
}

static frame_read_t *frame_read(int t) {
  frame_read_t *f = &model.reads[((t % RING) + RING) % RING];
  if (f->tag != t) {
    memset(f, 0, sizeof(*f));
    f->tag = t;
  }
  return f;
}

/* Presentation at cycle t of the rows read at t - 2. */
static void store_present(int t) {
  store_t *st = &model.st;
  int n = model.build.modules;
  int slot = t % 2;
  int read_t = t - 2;
  if (st->pipe_t[slot] != read_t) return;
  int x = read_t / 10;
  int row = read_t % 10;
  int c = t / 10;
  int l1_frame = x - 2;
  int l2_frame = row >= 3 ? x - 3 : x - 4;
  if (st->upres_tag[c % XRING] != c) {
    st->upres_tag[c % XRING] = c;
    memset(st->upres[c % XRING], 0, sizeof(st->upres[c % XRING]));
  }
  frame_read_t *f1 = l1_frame >= 0 ? frame_read(l1_frame) : NULL;
  frame_read_t *f2 = l2_frame >= 0 ? frame_read(l2_frame) : NULL;
  int checking = st->state == CS_CHECKING && !st->redo_check && !st->check_held &&
                 t >= 10 * (st->check_step + 1) + 2 && t <= 10 * (st->check_step + 2) + 1;
  if (t >= st->copy_from && t <= st->copy_to) {  /* copy: this staging row into m a cycle later */
    int cs = t % 2;
    st->copy_due[cs] = t + 1;
    st->copy_row[cs] = row;
    for (int w = 0; w < CTX_WORDS; w++) {
      st->copy_cw[cs][w] = st->pipe_status[slot][n][w] == 2 ? st->pipe_cw[slot][n][w]
                                                            : secded_encode(st->pipe_data[slot][n][w]);
    }
  }
  for (int bank = 0; bank <= n; bank++) {
    int uncorr_row = 0;
    for (int w = 0; w < CTX_WORDS; w++) {
      int status = st->pipe_status[slot][bank][w];
      unsigned data = st->pipe_data[slot][bank][w];
      int idx = CTX_WORDS * row + w;
      /* row 8's parameter word is in both views (Streams and selects) */
      int in_l1 = is_layer1_word(row, w);
      int in_l2 = !in_l1 || (w == PARAM_WORD && row == 8);
      frame_read_t *views[2] = {in_l1 ? f1 : NULL, in_l2 ? f2 : NULL};
      for (int v = 0; v < 2; v++) {
        frame_read_t *f = views[v];
        if (!f) continue;
        f->data[bank][idx] = data;
        if (status == 1) f->corrected[bank] = 1;
        if (status == 2) f->poison[bank] = 1;
      }
      if (status == 2) uncorr_row = 1;
      if (status == 1) {  /* write-back at the end of the next cycle */
        st->wb_t[bank][idx] = t + 1;
        st->wb_read[bank][idx] = read_t;
        st->wb_data[bank][idx] = data;
      }
      if (checking && bank == n) {
        st->check_img[idx] = data;
        if (status == 2) st->check_uncorr = 1;
      }
    }
    if (uncorr_row) {
      st->upres[c % XRING][bank] = 1;
      if (!st->row_counted[bank][row] && st->row_wr_t[bank][row] < read_t) {  /* not stale */
        st->row_counted[bank][row] = 1;
        st->row_found_t[bank][row] = t;
        count_event(CN_UNCORR + bank, t);
        sticky_event(CN_ERR_UNCORR, t, t);
      }
    }
  }
}

static void store_read(int t) {
  store_t *st = &model.st;
  int slot = t % 2;
  int row = t % 10;
  st->pipe_t[slot] = t;
  for (int bank = 0; bank <= model.build.modules; bank++) {
    for (int w = 0; w < CTX_WORDS; w++) {
      st->pipe_status[slot][bank][w] = st->status[bank][CTX_WORDS * row + w];
      st->pipe_data[slot][bank][w] = st->data[bank][CTX_WORDS * row + w];
      st->pipe_cw[slot][bank][w] = st->cw[bank][CTX_WORDS * row + w];
    }
  }
}

/* Hardware writes at the end of cycle t: staging writes of the step, a copy row, a clear row,
 * then the write-backs that are not blocked (one row write, one CORR_CNT count). */
static void store_writes(int t) {
  store_t *st = &model.st;
  int n = model.build.modules;
  for (int i = 0; i < st->win_n; i++) {
    hw_write(n, st->win_word[i], secded_encode(st->win_data[i]), t);
  }
  st->win_n = 0;
  for (int cs = 0; cs < 2; cs++) {
    if (st->copy_due[cs] != t) continue;
    st->copy_due[cs] = -100;
    for (int w = 0; w < CTX_WORDS; w++) {
      hw_write(st->swap_module, CTX_WORDS * st->copy_row[cs] + w, st->copy_cw[cs][w], t);
    }
  }
  engine_t *e = &st->eng;
  /* a bank whose clear has not begun its rows (the command's edge, a module clear's wait):
   * whether write-backs are off then is open */
  int waiting_bank = (e->busy_kind != CL_NONE && t < e->start) ? e->bank : -1;
  int busy_bank = e->busy_kind != CL_NONE ? e->bank : -1;
  if (e->busy_kind != CL_NONE && t >= e->start) {
    for (int w = 0; w < CTX_WORDS; w++) hw_write(e->bank, CTX_WORDS * e->rows + w, 0, t);
    if (++e->rows == CTX_ROWS) {
      if (e->busy_kind == CL_CMD) st->clear_done = 1;
      e->busy_kind = CL_NONE;
    }
  }
  int row = ((t - 3) % 10 + 10) % 10;  /* write-backs due now come from the read at t - 3 */
  for (int bank = 0; bank <= n; bank++) {
    int written = st->bank_wr_t[bank] == t;
    int blocked = written || busy_bank == bank;
    int row_written = 0;
    for (int w = CTX_WORDS * row; w < CTX_WORDS * (row + 1); w++) {
      if (st->wb_t[bank][w] != t) continue;
      st->wb_t[bank][w] = -100;
      if (st->wr_t[bank][w] >= st->wb_read[bank][w]) continue;  /* rewritten since its read */
      if (!written && bank == waiting_bank) {
        open_mark(&st->word_open[bank][w], t);
        open_mark(&st->cnt_open[CN_CORR + bank], t);
      }
      if (blocked) continue;  /* the next read retries */
      set_word(bank, w, secded_encode(st->wb_data[bank][w]), t);
      st->wr_t[bank][w] = t;
      row_written = 1;
    }
    if (row_written) count_event(CN_CORR + bank, t);
  }
  status_update(t);
}

/* Start of crossing x: counter clears committed up to x - 1, then the snapshot reads show. */
static void store_boundary(int x) {
  store_t *st = &model.st;
  while (st->clr_next < model.wlog_n && model.wlog[st->clr_next].in_force <= x - 1) {
    const write_t *w = &model.wlog[st->clr_next++];
    switch (w->reg.id) {
      case R_CORR_CNT:
        st->live[CN_CORR + w->reg.index] = 0;
        open_close(&st->cnt_open[CN_CORR + w->reg.index], 10 * x);
        break;
      case R_UNCORR_CNT:
        st->live[CN_UNCORR + w->reg.index] = 0;
        open_close(&st->cnt_open[CN_UNCORR + w->reg.index], 10 * x);
        break;
      case R_WDOG_TRIP_CNT: st->live[CN_WDOG_TRIP] = 0; break;
      case R_VOTER_MISMATCH_CNT: st->live[CN_VOTER] = 0; break;
      case R_ERR_STATUS:
        if ((w->data >> ERRS_VOTER) & 1u) st->live[CN_ERR_VOTER] = 0;
        if ((w->data >> ERRS_UNCORR) & 1u) {
          st->live[CN_ERR_UNCORR] = 0;
          open_close(&st->cnt_open[CN_ERR_UNCORR], 10 * x);
        }
        if ((w->data >> ERRS_COMMIT) & 1u) st->live[CN_ERR_COMMIT] = 0;
        if ((w->data >> ERRS_WDOG) & 1u) st->live[CN_ERR_WDOG] = 0;
        if ((w->data >> ERRS_I2C) & 1u) st->live[CN_ERR_I2C] = 0;
        break;
      default: break;
    }
  }
  memcpy(st->snap, st->live, sizeof(st->snap));
}

/* Two copies of the commit state written during cycle t: the edge ending t and later see the
 * value. IDLE and LOADING behave as usual; any other value does not progress and waits for its
 * watchdog, counted from the first step that sees it (the step before it counts as the entry). */
static void apply_force(int value, int t) {
  store_t *st = &model.st;
  value &= 7;
  if (value == st->state) return;  /* the voted value does not change */
  voter_mismatch(t);  /* the two written copies against the third */
  close_windows(W_FORCE, t / 10);
  st->state = value;
  st->forced = value != CS_IDLE && value != CS_LOADING;
  int first_step = (t % 10 == 0) ? t / 10 - 1 : t / 10;
  st->wd_entry = first_step - 1;
  add_window(W_FORCE, t, value);
  status_update(t);
}

/* An edge with no step (the forced phase and the unlocked cycles up to the relocking strobe):
 * the FSMs hold, so their step anchors move on by one; frame k's state is the one held. On the
 * relocking cycle t (Timing, Phase restart, cut work) a cut check pass, copy or clear starts
 * again with the phases of crossing 0: check rows presented (0, 2)..(1, 1) with the result at
 * step 1, copy rows presented (0, 1)..(1, 2), clear row r written at the end of (0, r). A pass
 * cut on its last row is complete: its own result at step 1, no row read again. */
static void store_freeze(int k, int t) {
  store_t *st = &model.st;
  st->check_step++;
  st->armed_step++;
  st->swap_step++;
  st->wd_entry++;
  /* a clear's wait goes on in steps: a start on a lost edge moves to the next step made */
  if (st->eng.busy_kind != CL_NONE && st->eng.start >= t) st->eng.start += CYCLES_PER_XING;
  if (t == st->frozen_hi) {
    if (st->redo_check && st->state == CS_CHECKING) {
      st->check_step = t / CYCLES_PER_XING - 1;
      st->check_uncorr = 0;
      memset(st->check_img, 0, sizeof(st->check_img));
    }
    if (st->hold_check && st->state == CS_CHECKING) {
      st->check_step = t / CYCLES_PER_XING - 1;
      st->check_held = 1;
    }
    if (st->redo_copy && st->state == CS_COPY) {  /* rows 9, 0 read unlocked, so read again */
      st->copy_from = t + 1;
      st->copy_to = t + CYCLES_PER_XING + 2;
    }
    if (st->redo_clear && clear_busy()) {
      st->eng.start = t;
      st->eng.rows = 0;
    }
    st->redo_check = st->redo_copy = st->redo_clear = st->hold_check = 0;
  }
  step_state_t *s = &model.steps[k % RING];
  fill_view(&s->cmd_view, st->quarantined, clear_busy());
  s->full_view = s->cmd_view;
  s->tag = k;
  memcpy(s->quarantined, st->quarantined, sizeof(s->quarantined));
  memcpy(s->sel, st->sel, sizeof(s->sel));
  s->target = st->commit_target;
  s->bc = st->bc;
  s->status = st->status_now;
  st->steps_done = k;
}

/* Deposits during t, the crossing boundary and the step of the edge ending t. */
static void store_begin(int t) {
  store_t *st = &model.st;
  if (t % 10 == 0) store_boundary(t / 10);
  while (model.dep_next < model.dep_n && model.dep[model.dep_next].t <= t) {
    apply_deposit(&model.dep[model.dep_next++], t);
  }
  /* register writes that commit at the end of this cycle: STAGE_CRC is stored then */
  while (st->crc_next < model.wlog_n && 10 * model.wlog[st->crc_next].in_force + 9 <= t) {
    const write_t *w = &model.wlog[st->crc_next++];
    if (w->reg.id != R_STAGE_CRC) continue;
    set_stage_crc(w->data, t);
    st->crc_written = 1;
    status_update(t);
  }
  while (model.force_next < model.force_n && model.force[model.force_next].t <= t) {
    apply_force(model.force[model.force_next++].state, t);
  }
  if (t % 10 == 0 && t >= 10) {
    if (t >= st->frozen_lo && t <= st->frozen_hi) store_freeze(t / 10 - 1, t);
    else store_step(t / 10 - 1, t);
  }
  st->stepped_t = t;
}

static void store_finish(int t) {
  store_present(t);
  store_read(t);
  store_writes(t);
  model.st.done_t = t;
}

/* Runs the store through cycle t: full = 0 stops after the step of the edge ending t (what a
 * register request on t sees), full = 1 includes its reads and writes. */
static void store_to(int t, int full) {
  store_t *st = &model.st;
  if (!model.locked) return;
  while (st->done_t < t - 1 || (full && st->done_t < t)) {
    int c = st->done_t + 1;
    if (st->stepped_t < c) store_begin(c);
    store_finish(c);
  }
  if (!full && st->stepped_t < t) store_begin(t);
}
/* ------------------------------------------------------------------ crossing processing */

/* Applies write log entries in force up to aligned crossing limit to a configuration view. */
static void view_advance(view_t *view, int limit) {
  while (view->next < model.wlog_n && model.wlog[view->next].in_force <= limit) {
    const write_t *w = &model.wlog[view->next++];
    cfg_write(&view->cfg, &w->reg, w->data);
  }
}

static void process_one(int k) {
  const build_t *b = &model.build;
  static ctx_t ctx[MAX_BANKS];
  int have[MAX_BANKS] = {0};
  store_to(10 * (k + 4) + 4, 1);  /* the last presentation of frame k's layer-2 view */
  view_advance(&model.proc, k);
  const cfg_t *cfg = &model.proc.cfg;
  result_t *res = &model.result[k % RING];
  const step_state_t *s = &model.steps[k % RING];
  const frame_read_t *f = &model.reads[k % RING];
  if (s->tag != k || f->tag != k) fprintf(stderr, "trl_model: context of frame %d missing\n", k);

  int code = (model.fc[k % RING].tag == k) ? model.fc[k % RING].code : -1;
  int train = s->train;
  int test = code == FC_TEST;
  int resync = code == FC_RESYNC;

  desc_t desc[MAX_MODULES];
  for (int m = 0; m < b->modules; m++) {
    int codes[NUM_CELLS];
    int arrival = k - (int)cfg->align_delay[m];
    if (test) {
      for (int c = 0; c < NUM_CELLS; c++) {
        codes[c] = (int)((cfg->test_pattern[c / 3] >> (9 * (c % 3))) & 0x1FFu);
      }
    } else if (arrival >= model.epoch && model.arrival[m][arrival % RING].tag == arrival) {
      memcpy(codes, model.arrival[m][arrival % RING].codes, sizeof(codes));
    } else {
      memset(codes, 0, sizeof(codes));  /* slot never written, or every beat missing */
    }
    int bank = (s->sel[m] && s->target == m) ? b->modules : m;
    if (!have[bank]) {
      decode_image(f->data[bank], &ctx[bank]);
      have[bank] = 1;
    }
    run_network(codes, cfg->cal[m], (int)cfg->shift_in[m], &ctx[bank], res->latents[m],
                res->reals[m]);
    for (int n = 0; n < NUM_LATENTS; n++) {
      desc[m].latent[n] = res->latents[m][n];
      desc[m].present[n] = res->latents[m][n] > ctx[bank].threshold;
    }
    desc[m].header_only = s->quarantined[m] || f->poison[bank];
    desc[m].c_flag = (cfg->ctrl & 1u) && f->corrected[bank];
    res->info[m].quarantined = s->quarantined[m];
    res->info[m].bank = bank;
    res->info[m].corrected = f->corrected[bank];
    res->info[m].poison = f->poison[bank];
  }
  res->tag = k;
  res->dropped = 0;
  res->bc = s->bc;
  res->train = pack_crossing(b, &model.pack, resync, train, s->bc, desc, res->words, res->grants);
  memcpy(res->deficit, model.pack.deficit, sizeof(res->deficit));
  model.processed = k;
}

static void process_upto(int k) {
  while (model.processed < k) process_one(model.processed + 1);
}

static void counter_clear(const write_t *w) {
  switch (w->reg.id) {
    case R_FRAME_ERR_CNT: model.frame_err_cnt[w->reg.index] = 0; break;
    case R_FC_CODE_ERR_CNT: model.fc_code_err_cnt = 0; break;
    case R_FC_PHASE_ERR_CNT: model.fc_phase_err_cnt = 0; break;
    case R_TRAIN_DROP_CNT: model.train_drop_cnt = 0; break;
    case R_ERR_STATUS:
      if ((w->data >> ERRS_FC) & 1u) model.sticky_fc = 0;
      if ((w->data >> ERRS_FRAME) & 1u) model.sticky_frame = 0;
      break;
    default: break;
  }
}

/* Counts the events of crossing c, then applies the clears committed at its end. */
static void finalize_one(int c) {
  const build_t *b = &model.build;
  if (c - TRAIN_COUNT_LAG >= 0) process_upto(c - TRAIN_COUNT_LAG);
  while (model.fin_next < model.wlog_n && model.wlog[model.fin_next].in_force < c) {
    counter_clear(&model.wlog[model.fin_next++]);
  }
  /* a crossing cut by a forced phase: only the beats before it were seen */
  int cut = model.cut_tag[c % RING] == c && model.cut_phase[c % RING] < NUM_BEATS;
  int seen = cut ? (1 << model.cut_phase[c % RING]) - 1 : 0xFF;
  for (int m = 0; m < b->modules; m++) {
    const arrival_t *a = &model.arrival[m][c % RING];
    int missing = (a->tag != c) ? seen : ~a->mask & seen;
    if (missing) {
      model.frame_err_cnt[m] = sat_add(model.frame_err_cnt[m], 1);
      model.sticky_frame = 1;
    }
  }
  const fc_slot_t *f = &model.fc[c % RING];
  if (f->tag == c) {
    if (f->code >= 0 && f->code != FC_IDLE && f->code != FC_BCR && f->code != FC_RESYNC &&
        f->code != FC_TEST && f->code != FC_LINK_RESET) {
      model.fc_code_err_cnt = sat_add(model.fc_code_err_cnt, 1);
      model.sticky_fc = 1;
    }
    if (f->offphase > 0) {
      model.fc_phase_err_cnt = sat_add(model.fc_phase_err_cnt, (unsigned)f->offphase);
      model.sticky_fc = 1;
    }
  }
  int t = c - TRAIN_COUNT_LAG;
  if (t >= 0 && model.result[t % RING].tag == t && model.result[t % RING].train &&
      !model.result[t % RING].dropped) {
    /* as its crossing t + 6 begins: frames in flight behind the one sent at a restart are not */
    model.train_drop_cnt = sat_add(model.train_drop_cnt, 1);
  }
  while (model.fin_next < model.wlog_n && model.wlog[model.fin_next].in_force <= c) {
    counter_clear(&model.wlog[model.fin_next++]);
  }
  model.finalized = c;
}

static void finalize_upto(int c) {
  while (model.finalized < c) finalize_one(model.finalized + 1);
}

/* Keeps the rings valid: everything older than RING_LAG crossings is settled. */
static void advance_time(int xing) {
  if (10 * xing > model.now_t) model.now_t = 10 * xing;
  if (xing > model.newest) {
    model.newest = xing;
    finalize_upto(xing - RING_LAG);
  }
}

/* ------------------------------------------------------------------ ports */

static fc_slot_t *fc_slot(int xing) {
  fc_slot_t *f = &model.fc[xing % RING];
  if (f->tag != xing) {
    f->tag = xing;
    f->code = -1;
    f->offphase = 0;
  }
  return f;
}

static int fc_code_known(int code) {
  return code == FC_IDLE || code == FC_BCR || code == FC_RESYNC || code == FC_TEST ||
         code == FC_LINK_RESET;
}

/* A strobe the block sees on phase p of cycle t (crossing k): after the lock one off phase 0 is
 * counted; four in a row on one phase with a code of the table, no other such strobe between,
 * trip the block. A strobe with another code (noise) neither counts in a run nor ends one. */
static void strobe_seen(int k, int t, int p, int code) {
  if (t < model.last_strobe_t) {
    fprintf(stderr, "trl_model: strobe of cycle %d given after one of cycle %d\n", t,
            model.last_strobe_t);
  }
  model.last_strobe_t = t;
  if (p != 0) fc_slot(k)->offphase++;
  if (!fc_code_known(code & 0xFF)) return;
  if (p == 0) {
    model.run_len = 0;
    return;
  }
  if (model.run_len > 0 && model.run_phase == p) {
    model.run_len++;
  } else {
    model.run_phase = p;
    model.run_len = 1;
  }
  if (model.run_len == OFFPHASE_RUN) {
    model.run_len = 0;
    model.trip_t = t + 2;  /* the phase counter shows 15 on the second cycle after it */
  }
}

void trl_model_fc(int xing, int code) {
  ensure_ready();
  if (xing < 0) return;
  if (model.trip_t >= 0) {
    int t = CYCLES_PER_XING * ix(xing);
    int on_trip = t == model.trip_t;
    /* at or after the trip cycle, or earlier than the run (the relock's new count) */
    if (on_trip || t > model.trip_t || t < model.last_strobe_t) trip_now();
    if (on_trip) return;  /* a strobe on the cycle of the forced value is ignored */
  }
  if (!model.locked && !fc_code_known(code & 0xFF)) return;  /* only a code of the table locks */
  xing = ix(xing);
  advance_time(xing);
  if (model.locked) strobe_seen(xing, CYCLES_PER_XING * xing, 0, code);
  model.locked = 1;
  model.last_strobe_t = CYCLES_PER_XING * xing;
  warn_late("fast command", xing);
  if (model.st.steps_done >= xing) {
    fprintf(stderr, "trl_model: fast command of crossing %d after its step\n", xing);
  }
  fc_slot(xing)->code = code & 0xFF;
}

void trl_model_fc_offphase(int xing, int phase, int code) {
  ensure_ready();
  if (xing < 0) return;
  if (phase < 1 || phase >= CYCLES_PER_XING) {
    fprintf(stderr, "trl_model: off-phase strobe on phase %d ignored\n", phase);
    return;
  }
  if (model.trip_t >= 0) {
    int t = CYCLES_PER_XING * ix(xing) + phase;
    if (t >= model.trip_t || t < model.last_strobe_t) trip_now();
  }
  if (!model.locked) return;
  xing = ix(xing);
  advance_time(xing);
  strobe_seen(xing, CYCLES_PER_XING * xing + phase, phase, code);
}

int trl_model_restart_due(int *xing, int *phase) {
  ensure_ready();
  if (model.trip_t < 0) return 0;
  *xing = model.trip_t / CYCLES_PER_XING - model.epoch;
  *phase = model.trip_t % CYCLES_PER_XING;
  return 1;
}

/* A phase jump (Timing, Phase restart): any value other than the phase due is a forced value. */
void trl_model_phase_upset(int xing, int phase, int value) {
  ensure_ready();
  if (value < 0 || value > 15 || value == phase) {
    fprintf(stderr, "trl_model: phase upset to %d on (%d, %d) is no jump, ignored\n", value, xing,
            phase);
    return;
  }
  trl_model_phase_restart(xing, phase);
}

void trl_model_input(int xing, int module, const int *codes, int valid_mask) {
  ensure_ready();
  trip_check(xing, 0);
  if (!model.locked || xing < 0 || module < 0 || module >= model.build.modules) return;
  xing = ix(xing);
  advance_time(xing);
  if (xing <= model.finalized) {
    fprintf(stderr, "trl_model: input of crossing %d given after it was counted\n", xing);
  }
  arrival_t *a = &model.arrival[module][xing % RING];
  a->tag = xing;
  a->mask = valid_mask & 0xFF;
  for (int c = 0; c < NUM_CELLS; c++) {
    a->codes[c] = ((valid_mask >> (c / CODES_PER_BEAT)) & 1) ? (codes[c] & 0x1FF) : 0;
  }
}

static const result_t *result_of(int xing) {
  ensure_ready();
  if (!model.locked || xing < 0) return NULL;
  xing = ix(xing);
  advance_time(xing);
  process_upto(xing);
  const result_t *res = &model.result[xing % RING];
  if (res->tag != xing) {
    fprintf(stderr, "trl_model: crossing %d no longer held\n", xing);
    return NULL;
  }
  return res;
}

int trl_model_frame(int xing, unsigned int *words) {
  const result_t *res = result_of(xing);
  for (int w = 0; w < model.build.link_words; w++) words[w] = res ? res->words[w] : 0;
  return res ? res->train : 0;
}

void trl_model_latents(int xing, int module, int *latents, double *reals) {
  const result_t *res = result_of(xing);
  int ok = res && module >= 0 && module < model.build.modules;
  for (int n = 0; n < NUM_LATENTS; n++) {
    latents[n] = ok ? res->latents[module][n] : 0;
    reals[n] = ok ? res->reals[module][n] : 0.0;
  }
}

void trl_model_grants(int xing, int *length, int *overloaded, int *granted) {
  const result_t *res = result_of(xing);
  for (int m = 0; m < model.build.modules; m++) {
    length[m] = res ? res->grants[m].length : 0;
    overloaded[m] = res ? res->grants[m].overloaded : 0;
    granted[m] = res ? res->grants[m].granted : 0;
  }
}

void trl_model_deficits(int xing, int *deficit) {
  const result_t *res = result_of(xing);
  for (int m = 0; m < model.build.modules; m++) deficit[m] = res ? res->deficit[m] : 0;
}

void trl_model_frame_info(int xing, int module, int *info) {
  const result_t *res = result_of(xing);
  int ok = res && module >= 0 && module < model.build.modules;
  info[0] = ok ? res->info[module].quarantined : 0;
  info[1] = ok ? res->info[module].bank : 0;
  info[2] = ok ? res->info[module].corrected : 0;
  info[3] = ok ? res->info[module].poison : 0;
}

unsigned int trl_model_ctx_status_at(int step) {
  ensure_ready();
  if (!model.locked || step < 0) return model.st.status_now;
  step = ix(step);
  store_to(10 * (step + 1), 0);
  const step_state_t *s = &model.steps[step % RING];
  return s->tag == step ? s->status : 0;
}

int trl_model_last_swap(int *module) {
  ensure_ready();
  store_to(model.now_t, 0);
  for (int i = model.win_n - 1; i >= 0; i--) {
    if (model.win[i].kind == 0) {
      *module = model.win[i].index;
      return model.win[i].step - model.epoch;
    }
  }
  *module = -1;
  return -1;
}

/* ------------------------------------------------------------------ register bus */

/* Bus time of a request: the crossing, or -1 before the lock. */
static int bus_crossing(int xing) {
  if (!model.locked) return -1;
  if (xing < 0) xing = 0;
  xing = ix(xing);
  advance_time(xing);
  return xing;
}

/* Request cycle, and the store run to what a request on it sees. */
static int bus_cycle(int x, int phase) {
  if (!model.locked) return -1;
  int t = 10 * x + phase;
  if (t > model.now_t) model.now_t = t;
  store_to(t, 0);
  return t;
}

/* Latest backdoor module state of m written for crossings lo..hi; 0 if none. */
static int backdoor_state(int m, int lo, int hi, int *quarantined, int *sel) {
  for (int i = model.mstate_n[m] - 1; i >= 0; i--) {
    const mstate_ev_t *e = &model.mstate[m][i];
    if (e->xing <= hi && e->xing >= lo) {
      *quarantined = e->quarantined;
      *sel = e->sel_staging;
      return 1;
    }
  }
  return 0;
}

/* Module state a request on (x, p) sees: step x-1, or the backdoor value of crossing x from
 * phase 2 on (before the lock: the backdoor values for crossing 0). */
static int mstate_req(int m, int x, int p, int *sel_out) {
  int quarantined = 1;
  int sel = 0;
  if (!model.locked) {
    backdoor_state(m, -1000000, 0, &quarantined, &sel);
  } else if (!(p >= 2 && backdoor_state(m, x == 0 ? -1000000 : x, x, &quarantined, &sel))) {
    if (x >= 1 && model.steps[(x - 1) % RING].tag == x - 1) {
      quarantined = model.steps[(x - 1) % RING].quarantined[m];
      sel = model.steps[(x - 1) % RING].sel[m];
    }
  }
  if (sel_out) *sel_out = sel;
  return quarantined;
}

static int commit_to(const acc_view_t *v, int m) {
  return v->target == m && (v->state == CS_CHECKING || v->state == CS_ARMED);
}

/* A CTX_CMD or STAGE_WIN write accepted before a phase restart that cut its step waits for step 0
 * of the new lock; one of the same register requested before that step (crossing 0) is refused
 * (Timing, Phase restart, cut work). In locked running every write in force before crossing x is
 * applied by a request in x. */
static int cut_write_waiting(int x, int id) {
  for (size_t i = model.stv.next; i < model.wlog_n; i++) {
    const write_t *w = &model.wlog[i];
    if (w->reg.id == id && w->in_force >= 0 && w->in_force < x) return 1;
  }
  return 0;
}

static int cmd_accepted(unsigned data, const acc_view_t *v) {
  int n = model.build.modules;
  int op = (int)(data & 0xFu);
  int arg = (int)((data >> 8) & 0xFu);
  int open = v->state == CS_IDLE || v->state == CS_LOADING;
  switch (op) {
    case OP_STAGE: return arg < n && open && !v->busy;
    case OP_COMMIT: return v->state == CS_LOADING && arg == v->target && !v->busy;
    case OP_ABORT:
      return v->state == CS_LOADING || v->state == CS_CHECKING || v->state == CS_ARMED;
    case OP_QUARANTINE: return arg < n;
    case OP_CLEAR:
      if (arg == n) return open && !v->busy;
      return arg < n && v->quar[arg] && !(v->target == arg && v->state >= CS_CHECKING) && !v->busy;
    default: return 0;
  }
}

/* The state a request on (x, phase) is checked against in the model. */
static void live_view(acc_view_t *v, int x, int phase) {
  v->state = model.st.state;
  v->target = model.st.target;
  v->busy = clear_busy();
  for (int m = 0; m < model.build.modules; m++) v->quar[m] = (unsigned char)mstate_req(m, x, phase, NULL);
}

/* Refusal code of a write requested on (x, phase) against view v, 0 if accepted. No context
 * write is accepted before the lock (the model's lock comes after the post-reset clear). */
static int write_refusal(const reg_t *r, int x, unsigned data, const acc_view_t *v) {
  if (r->kind == K_RSVD) return ERR_RESERVED_ADDR;
  if (r->kind == K_RO) return ERR_READ_ONLY;
  if (r->id == R_ALIGN_DELAY && (!v->quar[r->index] || commit_to(v, r->index))) {
    return ERR_ALIGN_ACTIVE;
  }
  if (model.locked && x <= model.last_write) return ERR_WRITE_BUSY;
  if (r->kind == K_WIN) return ERR_BANK_ACTIVE;
  if ((r->id == R_STAGE_CRC || r->id == R_STAGE_WIN) &&
      (!model.locked || v->state != CS_LOADING || v->busy)) {
    return ERR_STAGE_CLOSED;
  }
  if (r->id == R_STAGE_WIN && cut_write_waiting(x, R_STAGE_WIN)) return ERR_STAGE_CLOSED;
  if (r->id == R_CTX_CMD && (!model.locked || cut_write_waiting(x, R_CTX_CMD) || !cmd_accepted(data, v))) {
    return ERR_CMD_REFUSED;
  }
  return 0;
}

int trl_model_reg_write(int xing, int phase, int addr, unsigned int data) {
  ensure_ready();
  trip_check(xing, phase);
  int x = bus_crossing(xing);
  int t = bus_cycle(x, phase);
  view_advance(&model.bus, x - 1);
  reg_t r = decode_addr(addr, model.build.modules);
  int in_force = model.locked ? (phase >= 9 ? x + 1 : x) : -2;
  acc_view_t view;
  live_view(&view, x, phase);
  int err = write_refusal(&r, x, data, &view);
  if (err) {
    refuse(err, addr, t);
    return err;
  }
  if (model.locked && in_force <= model.processed) {
    fprintf(stderr, "trl_model: write in force from %d given after crossing %d was processed\n",
            in_force, model.processed);
  }
  GROW(model.wlog, model.wlog_n, model.wlog_cap, write_t);
  write_t *w = &model.wlog[model.wlog_n++];
  w->in_force = in_force;
  w->req_t = t;
  w->aux = model.st.state;
  w->reg = r;
  w->data = data;
  if (model.locked) model.last_write = in_force;  /* pending until its commit */
  /* ERR_CODE and ERR_STATUS.REG clears act at once: a refusal after one is captured */
  if (r.id == R_ERR_CODE) {
    model.err_code = 0;
    model.err_code_open = 0;
  }
  if (r.id == R_ERR_STATUS && ((data >> ERRS_REG) & 1u)) model.sticky_reg = 0;
  return 0;
}

static unsigned err_status_now(int x) {
  if (model.locked) {
    finalize_upto(x - 1);
    store_to(10 * x, 0);
  }
  const unsigned *snap = model.st.snap;
  return ((unsigned)model.sticky_reg << ERRS_REG) | ((unsigned)model.sticky_fc << ERRS_FC) |
         ((unsigned)model.sticky_frame << ERRS_FRAME) | (snap[CN_ERR_VOTER] << ERRS_VOTER) |
         (snap[CN_ERR_UNCORR] << ERRS_UNCORR) |
         (snap[CN_ERR_COMMIT] << ERRS_COMMIT) | (snap[CN_ERR_WDOG] << ERRS_WDOG) |
         (snap[CN_ERR_I2C] << ERRS_I2C);
}

int trl_model_reg_read(int xing, int phase, int addr, unsigned int *rdata) {
  ensure_ready();
  trip_check(xing, phase);
  const build_t *b = &model.build;
  const store_t *st = &model.st;
  int x = bus_crossing(xing);
  int t = bus_cycle(x, phase);
  /* the read data is taken the cycle after the request: on phase 9 that is after the commit */
  view_advance(&model.bus, (model.locked && phase >= 9) ? x : x - 1);
  const cfg_t *cfg = &model.bus.cfg;
  reg_t r = decode_addr(addr, b->modules);
  unsigned value = 0;
  if (r.kind == K_RSVD) {
    *rdata = 0;
    refuse(ERR_READ_RESERVED, addr, t);
    return ERR_READ_RESERVED;
  }
  if (r.kind == K_RC && model.locked) finalize_upto(x - 1);
  switch (r.id) {
    case R_ID: value = ID_VALUE; break;
    case R_BUILD:
      value = (unsigned)b->modules | ((unsigned)b->lanes << 8) | ((unsigned)b->link_bits << 16);
      break;
    case R_CTRL: value = cfg->ctrl; break;
    case R_ORBIT_LEN: value = cfg->orbit_len; break;
    case R_BCR_VALUE: value = cfg->bcr_value; break;
    case R_TRAIN_LEN: value = cfg->train_len; break;
    case R_ERR_STATUS: value = err_status_now(x); break;
    case R_ERR_CODE: value = model.err_code; break;
    case R_FC_STATUS: value = (unsigned)model.locked; break;
    case R_MOD_STATE:
      for (int m = 0; m < b->modules; m++) {
        int sel = 0;
        int quarantined = mstate_req(m, x, phase, &sel);
        value |= ((unsigned)quarantined << m) | ((unsigned)sel << (16 + m));
      }
      break;
    case R_TEST_PATTERN: value = cfg->test_pattern[r.index]; break;
    case R_ALIGN_DELAY: value = cfg->align_delay[r.index]; break;
    case R_SHIFT_IN: value = cfg->shift_in[r.index]; break;
    case R_FRAME_ERR_CNT: value = model.frame_err_cnt[r.index]; break;
    case R_FC_CODE_ERR_CNT: value = model.fc_code_err_cnt; break;
    case R_FC_PHASE_ERR_CNT: value = model.fc_phase_err_cnt; break;
    case R_TRAIN_DROP_CNT: value = model.train_drop_cnt; break;
    case R_VOTER_MISMATCH_CNT: value = st->snap[CN_VOTER]; break;
    case R_CAL: value = cfg->cal[r.index][r.cell]; break;
    case R_CTX_CMD: value = 0; break;
    case R_CTX_STATUS: value = st->status_now; break;
    case R_STAGE_CRC: value = st->stage_crc; break;
    case R_CORR_CNT: value = st->snap[CN_CORR + r.index]; break;
    case R_UNCORR_CNT: value = st->snap[CN_UNCORR + r.index]; break;
    case R_WDOG_TRIP_CNT: value = st->snap[CN_WDOG_TRIP]; break;
    case R_WDOG_LAST: value = st->snap[CN_WDOG_LAST]; break;
    case R_CTX_WIN:
    case R_STAGE_WIN: value = st->data[r.index][r.cell]; break;
    default: break;
  }
  *rdata = value;
  return 0;
}

/* Slow control: the target's own reports. Partial words set ERR_STATUS.I2C (not REG); the
 * time-out is also a watchdog trip (id 5). ERR_CODE takes the code if it is 0, as an async error:
 * a bus refusal in the same cycle comes first (err_code_open). */
void trl_model_i2c_event(int xing, int phase, int slack, int code, int addr) {
  ensure_ready();
  trip_check(xing, phase);
  if (!model.locked) {
    fprintf(stderr, "trl_model: I2C event %02x before the lock ignored\n", code);
    return;
  }
  int x = bus_crossing(xing);
  int t = bus_cycle(x, phase);
  store_t *st = &model.st;
  if (slack < 0) slack = 0;
  if (code == ERR_I2C_TIMEOUT) {
    sticky_event(CN_ERR_WDOG, t, t + slack);
    st->live[CN_WDOG_TRIP] = sat_add(st->live[CN_WDOG_TRIP], 1);
    note_event(CN_WDOG_TRIP, t, t + slack);
    st->live[CN_WDOG_LAST] = WDOG_ID_I2C;
    note_event(CN_WDOG_LAST, t, t + slack);
  } else if (code != ERR_PARTIAL_STOP && code != ERR_PARTIAL_RSTART) {
    fprintf(stderr, "trl_model: %02x is no I2C target event\n", code);
    return;
  }
  sticky_event(CN_ERR_I2C, t, t + slack);
  if (model.err_code == 0) {
    model.err_code = (unsigned)code | (((unsigned)addr & 0xFFFFu) << 16);
    model.err_code_t = t;
    model.err_code_async = 1;
    note_event(CN_ERR_CODE, t, t + slack);
  }
}

/* Test access, phase restart (Timing, Phase restart): two copies of the phase counter forced
 * outside 0..9 on cycle (xing, phase) of the present lock. */
void trl_model_phase_restart(int xing, int phase) {
  ensure_ready();
  if (xing >= 0) trip_check(xing, phase);
  if (!model.locked || xing < 0 || phase < 0 || phase >= CYCLES_PER_XING) {
    fprintf(stderr, "trl_model: phase restart on (%d, %d) outside a lock ignored\n", xing, phase);
    return;
  }
  restart_at(ix(xing), phase, 1);
}

/* The restart on cycle (k, phase), k the model's own crossing: forced (two copies written, a cycle
 * of voter mismatch) or by a run of off-phase strobes. */
static void restart_at(int k, int phase, int forced) {
  store_t *st = &model.st;
  int t = 10 * k + phase;
  advance_time(k);
  if (st->done_t >= t) {
    fprintf(stderr, "trl_model: phase restart at cycle %d after cycle %d was run\n", t, st->done_t);
  }
  /* D and s as left by every frame allocated (phase 6 of crossing f + 5) before the forced cycle */
  int last_kept = k - (phase > 6 ? 5 : 6);
  if (model.processed > last_kept) {
    fprintf(stderr, "trl_model: frame %d was asked for before the restart that drops it\n",
            model.processed);
  }
  process_upto(last_kept);
  if (last_kept > k - 6) model.result[last_kept % RING].dropped = 1;  /* D and s kept, not sent */
  store_to(t - 1, 1);
  /* the phase watchdog, id 4 */
  async_error(ERR_WATCHDOG, ADDR_WDOG_LAST, t, CYCLES_PER_XING);
  st->live[CN_WDOG_TRIP] = sat_add(st->live[CN_WDOG_TRIP], 1);
  note_event(CN_WDOG_TRIP, t - CYCLES_PER_XING, t + CYCLES_PER_XING);
  st->live[CN_WDOG_LAST] = WDOG_ID_PHASE;
  note_event(CN_WDOG_LAST, t - CYCLES_PER_XING, t + CYCLES_PER_XING);
  if (forced) voter_mismatch(t);  /* two copies against the third for one cycle */
  /* cut work (Timing, Phase restart): the steps go on (store_freeze); a check pass, copy or
   * clear's rows cut before its last row runs again in crossing 0, nothing of it while unlocked;
   * a pass cut on its last row's cycle has read every row (that row is presented on it) */
  int check_last = 10 * (st->check_step + 2) + 1;
  int pass_open = st->state == CS_CHECKING && !st->forced && !st->check_held;
  st->redo_check = pass_open && t < check_last;
  st->hold_check = pass_open && t == check_last;
  st->redo_copy = st->state == CS_COPY && !st->forced && t >= st->copy_from && t <= st->copy_to + 1;
  st->redo_clear = clear_busy() && st->eng.start < t;  /* a row written before the forced cycle */
  if (st->redo_copy) {
    st->copy_from = st->copy_to = -100;
    st->copy_due[0] = st->copy_due[1] = -100;
  }
  if (st->redo_clear) st->eng.start = REDO_HOLD;
  /* no orbit boundary until the first BCR after the relock */
  st->bc_synced = 0;
  /* no step from the forced cycle's edge to the relocking strobe's */
  st->frozen_lo = t;
  st->frozen_hi = 10 * (k + 1);
  /* a strobe on the forced cycle is ignored; crossing k's arrivals are cut there */
  if (phase == 0 && model.fc[k % RING].tag == k) model.fc[k % RING].code = -1;
  model.cut_tag[k % RING] = k;
  model.cut_phase[k % RING] = phase;
  /* a pending write commits on the next cycle, as before a lock */
  for (size_t i = 0; i < model.wlog_n; i++) {
    if (model.wlog[i].in_force > k) model.wlog[i].in_force = k;
  }
  if (model.last_write > k) model.last_write = k;
  /* frames in flight dropped, training window restarted; the next strobe is crossing 0 */
  model.processed = k;
  model.train_left = 0;
  model.epoch = k + 1;
  model.locked = 0;
  model.run_len = 0;
  model.trip_t = -1;
}

int trl_model_alarm(int xing) {
  ensure_ready();
  int x = bus_crossing(xing);
  view_advance(&model.bus, x - 1);
  return err_status_now(x) != 0;
}

/* ------------------------------------------------------------------ open windows */

/* CTX_STATUS bits changed in cycles [lo, hi] by changes of one class (exact: the clear flags). */
static unsigned status_diff_in(int lo, int hi, int exact) {
  const store_t *st = &model.st;
  unsigned diff = 0;
  int first = st->status_log_n > STATUS_LOG ? st->status_log_n - STATUS_LOG : 0;
  for (int i = first; i < st->status_log_n; i++) {
    const change_t *c = &st->status_log[i % STATUS_LOG];
    if (c->exact == exact && c->t >= lo && c->t <= hi) diff |= c->diff;
  }
  return diff;
}

static unsigned word_diff_in(int bank, int word, int lo, int hi) {
  unsigned diff = 0;
  for (int i = 0; i < CHG_LOG; i++) {
    const change_t *c = &model.st.chg[bank][word][i];
    if (c->t >= lo && c->t <= hi) diff |= c->diff;
  }
  return diff;
}

/* A window of kind covering crossing x: steps [step + from, end + to] (end NO_END: still open;
 * end < 0: step + to). index -1 matches any. */
static const open_window_t *window_at(int kind, int x, int from, int to, int index) {
  for (int i = model.win_n - 1; i >= 0; i--) {
    const open_window_t *w = &model.win[i];
    if (w->kind != kind || (index >= 0 && w->index != index)) continue;
    int lo = (kind == W_FORCE ? w->step / 10 : w->step) + from;
    int hi = w->end == NO_END ? NO_END : (w->end < 0 ? w->step : w->end) + to;
    if (x >= lo && x <= hi) return w;
  }
  return NULL;
}

/* Watchdog trip step open by one either side: crossings s .. s + 2. */
static const open_window_t *wdog_window(int x, int index) {
  for (int i = model.win_n - 1; i >= 0; i--) {
    const open_window_t *w = &model.win[i];
    if (w->kind == W_WDOG && (index < 0 || w->index == index) && x >= w->step && x <= w->step + 2) {
      return w;
    }
  }
  return NULL;
}

/* STAGE_CRC and CRC_WRITTEN from SWAP until the next STAGE: whether RETURN or IDLE clears them
 * is not specified. */
static int crc_open(int x) { return window_at(W_SWAP, x, 1, 1, -1) != NULL; }

static int held_window(int x) { return window_at(W_HELD, x, 0, 1, -1) != NULL; }

/* A count left open for a read in crossing x (the snapshot of crossing x, after the clears
 * applied at its boundary). */
static int cnt_open_at(int id, int x) {
  const span_t *s = &model.st.cnt_open[id];
  return s->lo >= 0 && s->lo <= 10 * x + 9 && s->hi > 10 * x;
}

unsigned int trl_model_read_care(int xing, int phase, int addr) {
  ensure_ready();
  if (!model.locked) return 0xFFFFFFFFu;
  const build_t *b = &model.build;
  int x = ix(xing < 0 ? 0 : xing);
  int t = 10 * x + phase;
  int upto = t + 13 < model.now_t ? t + 13 : model.now_t;
  store_to(upto, 1);
  reg_t r = decode_addr(addr, b->modules);
  unsigned care = 0xFFFFFFFFu;
  int lo = 10 * (x - 1);
  int hi = 10 * x + 9;
  switch (r.id) {
    case R_CTX_STATUS:
      care &= ~status_diff_in(10 * x, 10 * x + 9, 0);  /* crossing resolution */
      care &= ~status_diff_in(t, t, 1);  /* clear flags: fixed from the cycle after their edge */
      if (crc_open(x)) care &= ~ST_CRC_WRITTEN;
      if (wdog_window(x, -1)) care &= ~(ST_STATE | ST_TARGET | ST_RESULT);
      if (held_window(x)) care &= ~(ST_STATE | ST_TARGET | ST_RESULT | ST_CLEAR_BUSY);
      if (window_at(W_RESULT, x, 0, 1, -1)) care &= ~ST_RESULT;
      if (window_at(W_FORCE, x, 0, 1, CS_NO_STATE)) care &= ~ST_STATE;
      break;
    case R_STAGE_CRC:
      for (int i = 0; i < CHG_LOG; i++) {
        const change_t *c = &model.st.crc_log[i];
        if (c->t >= 10 * x && c->t <= 10 * x + 9) care &= ~c->diff;
      }
      if (crc_open(x)) care = 0;
      break;
    case R_CTX_WIN:
    case R_STAGE_WIN:
      care &= ~word_diff_in(r.index, r.cell, t - 2, t + 9);
      if (open_in(&model.st.word_open[r.index][r.cell], t - 2, t + 9)) care = 0;
      if (r.index == b->modules && held_window(x)) care = 0;
      break;
    case R_CORR_CNT:
      if (event_in(CN_CORR + r.index, lo, hi) || cnt_open_at(CN_CORR + r.index, x)) care = 0;
      break;
    case R_UNCORR_CNT:
      if (event_in(CN_UNCORR + r.index, lo, hi) || cnt_open_at(CN_UNCORR + r.index, x)) {
        care = 0;
      }
      break;
    case R_WDOG_TRIP_CNT:
      if (event_in(CN_WDOG_TRIP, lo, hi)) care = 0;
      break;
    case R_VOTER_MISMATCH_CNT:
      if (event_in(CN_VOTER, lo, hi)) care = 0;
      break;
    case R_WDOG_LAST:
      if (event_in(CN_WDOG_LAST, lo, hi)) care = 0;
      break;
    case R_ERR_STATUS:
      if (event_in(CN_ERR_UNCORR, lo, hi) || cnt_open_at(CN_ERR_UNCORR, x)) {
        care &= ~(1u << ERRS_UNCORR);
      }
      if (event_in(CN_ERR_COMMIT, lo, hi)) care &= ~(1u << ERRS_COMMIT);
      if (event_in(CN_ERR_WDOG, lo, hi)) care &= ~(1u << ERRS_WDOG);
      if (event_in(CN_ERR_I2C, lo, hi)) care &= ~(1u << ERRS_I2C);
      if (event_in(CN_ERR_VOTER, lo, hi)) care &= ~(1u << ERRS_VOTER);
      break;
    case R_ERR_CODE:
      if (model.err_code_open || event_in(CN_ERR_CODE, lo, hi)) care = 0;
      break;
    case R_MOD_STATE: {
      /* a SWAP..RETURN watchdog trip quarantines the target, one step either side */
      const open_window_t *w = wdog_window(x, -1);
      if (w && w->aux && w->index >= 0 && w->index < b->modules) {
        care &= ~((1u << w->index) | (1u << (16 + w->index)));
      }
      break;
    }
    default: break;
  }
  return care;
}

/* Answer class of a write against a view: the refusal code, and for an accepted ABORT whether it
 * was accepted in LOADING (to IDLE) or in CHECKING / ARMED (to LOADING, ABORT_CMD). */
static int write_class(const reg_t *r, int x, unsigned data, const acc_view_t *v) {
  int code = write_refusal(r, x, data, v);
  if (code || r->id != R_CTX_CMD || (data & 0xFu) != OP_ABORT) return 4 * code;
  return v->state == CS_LOADING ? 1 : 2;
}

int trl_model_write_settled(int xing, int phase, int addr, unsigned int data) {
  ensure_ready();
  if (!model.locked) return 1;  /* no context write is accepted before the lock */
  const build_t *b = &model.build;
  int x = ix(xing < 0 ? 0 : xing);
  int t = 10 * x + phase;
  store_to(t, 0);
  reg_t r = decode_addr(addr, b->modules);
  int op = (int)(data & 0xFu);
  int arg = (int)((data >> 8) & 0xFu);
  if (r.kind == K_RSVD || r.kind == K_RO || r.kind == K_WIN) return 1;
  if (r.id == R_CTX_CMD) {
    if (op < OP_STAGE || op > OP_CLEAR) return 1;
  } else if (r.id != R_STAGE_CRC && r.id != R_STAGE_WIN && r.id != R_ALIGN_DELAY) {
    return 1;
  }
  acc_view_t live;
  live_view(&live, x, phase);
  int cls = write_class(&r, x, data, &live);
  /* phase 0 of crossing x, the cycle of step x - 1: checked with that step's command applied;
   * whether it sees the FSM's own transition (check result, SWAP, RETURN, watchdog,
   * automatic quarantine) is not specified */
  if (phase == 0 && x >= 1 && model.steps[(x - 1) % RING].tag == x - 1) {
    const step_state_t *s = &model.steps[(x - 1) % RING];
    if (write_class(&r, x, data, &s->cmd_view) != cls ||
        write_class(&r, x, data, &s->full_view) != cls) {
      return 0;
    }
    /* a QUARANTINE of the target that may be accepted before the SWAP of this step blocks it */
    if (r.id == R_CTX_CMD && op == OP_QUARANTINE && arg == s->cmd_view.target &&
        s->cmd_view.state == CS_ARMED && s->full_view.state == CS_SWAP) {
      return 0;
    }
  }
  if (r.id == R_CTX_CMD && op == OP_QUARANTINE) return 1;
  if (cls == 4 * ERR_WRITE_BUSY) return 1;
  if (wdog_window(x, r.id == R_ALIGN_DELAY ? r.index : -1)) return 0;
  if (held_window(x) && r.id == R_CTX_CMD && (op == OP_STAGE || op == OP_CLEAR)) return 0;
  for (int i = model.win_n - 1; i >= 0; i--) {  /* the cycle of a forced state and the next */
    const open_window_t *w = &model.win[i];
    if (w->kind == W_FORCE && t >= w->step && t <= w->step + 1) return 0;
  }
  return 1;
}

/* ------------------------------------------------------------------ packer alone */

void trl_model_pack_reset(int num_modules) {
  pack_build = make_build(num_modules);
  memset(&pack_alone, 0, sizeof(pack_alone));
  pack_ready = 1;
}

int trl_model_pack_frame(int resync, int train, int bc, const int *latents, const int *present,
                         const int *header_only, const int *c_flag, unsigned int *words,
                         int *granted) {
  if (!pack_ready) trl_model_pack_reset(12);
  desc_t desc[MAX_MODULES];
  grant_t grants[MAX_MODULES];
  for (int m = 0; m < pack_build.modules; m++) {
    for (int n = 0; n < NUM_LATENTS; n++) {
      desc[m].latent[n] = latents[NUM_LATENTS * m + n] & 0x3F;
      desc[m].present[n] = present[NUM_LATENTS * m + n] ? 1 : 0;
    }
    desc[m].header_only = header_only[m] ? 1 : 0;
    desc[m].c_flag = c_flag[m] ? 1 : 0;
  }
  int result = pack_crossing(&pack_build, &pack_alone, resync, train, bc, desc, words, grants);
  for (int m = 0; m < pack_build.modules; m++) granted[m] = grants[m].granted;
  return result;
}
