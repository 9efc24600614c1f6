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
  ERR_READ_RESERVED = 0x0A
};

enum { ERRS_REG = 0, ERRS_FC = 1, ERRS_FRAME = 2 };

/* ------------------------------------------------------------------ build */

typedef struct {
  int modules;     /* N */
  int lanes;       /* L */
  int link_bits;   /* C */
  int link_words;  /* C / 16 */
  int guarantee;   /* G */
  int keep_min;    /* K */
} build_t;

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
  int poison;     /* an uncorrectable word */
  int corrected;  /* a corrected word */
} ctx_t;

static int sext(unsigned v, int bits) {
  unsigned sign = 1u << (bits - 1);
  v &= (sign << 1) - 1u;
  return (int)(v ^ sign) - (int)sign;
}

/* Every frame reads all 180 words: words 0..16 of every row and every parameter word. */
static void decode_bank(const unsigned long long *codewords, ctx_t *ctx) {
  unsigned data[IMAGE_WORDS];
  memset(ctx, 0, sizeof(*ctx));
  for (int w = 0; w < IMAGE_WORDS; w++) {
    int status = trl_model_secded_decode(codewords[w], &data[w]);
    if (status == 1) ctx->corrected = 1;
    if (status == 2) ctx->poison = 1;
  }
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
  int start;                /* s */
  int level[MAX_MODULES];   /* A */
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

  if (resync) {
    st->start = 0;
    for (int m = 0; m < n_mod; m++) st->level[m] = 0;
  }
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
  /* 4. partial round: A = 0 first, then A = 1, each in rotated order from s */
  for (int group = 0; group < 2; group++) {
    for (int i = 0; i < n_mod && left > 0; i++) {
      int m = (st->start + i) % n_mod;
      if (in_p[m] && st->level[m] == group) {
        won[m] = 1;
        grant[m]++;
        left--;
      }
    }
  }
  /* 5. level update */
  if (any_p && p_quanta > 0) {  /* no partial round, or one without quanta: levels kept */
    int any_zero = 0;
    for (int m = 0; m < n_mod; m++) {
      if (in_p[m]) {
        st->level[m] += won[m];
        if (st->level[m] == 0) any_zero = 1;
      }
    }
    for (int m = 0; m < n_mod; m++) {
      if (!in_p[m]) {
        st->level[m] = 0;
      } else if (!any_zero) {
        st->level[m]--;
      }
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

enum reg_kind { K_RSVD, K_RO, K_RW, K_W1C, K_RC };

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
  R_CAL
};

typedef struct {
  int kind;
  int id;
  int index;  /* module or TEST_PATTERN register */
  int cell;   /* CAL cell */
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
    case 0x02C0: r.kind = K_RC; r.id = R_FC_CODE_ERR_CNT; return r;
    case 0x02C4: r.kind = K_RC; r.id = R_FC_PHASE_ERR_CNT; return r;
    case 0x02C8: r.kind = K_RC; r.id = R_TRAIN_DROP_CNT; return r;
    case 0x02CC: r.kind = K_RC; r.id = R_VOTER_MISMATCH_CNT; return r;
    default: break;
  }
  if (addr >= 0x0040 && addr < 0x0080) {
    r.kind = K_RW;
    r.id = R_TEST_PATTERN;
    r.index = (int)(addr - 0x0040) / 4;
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

typedef struct {
  int xing;
  int word;                 /* -1: load of the whole bank */
  unsigned long long mask;  /* flip */
  unsigned *data;           /* load */
} bank_ev_t;

typedef struct {
  int in_force;  /* aligned crossing T from which it is in force (-2 before the lock) */
  reg_t reg;
  unsigned data;
} write_t;

typedef struct {
  size_t next;  /* next write log entry to apply */
  cfg_t cfg;
} view_t;

typedef struct {
  int tag;
  int train;
  int bc;
  unsigned words[MAX_LINK_WORDS];
  int latents[MAX_MODULES][NUM_LATENTS];
  double reals[MAX_MODULES][NUM_LATENTS];
  grant_t grants[MAX_MODULES];
} result_t;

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

typedef struct {
  int ready;
  build_t build;
  int locked;
  int newest;  /* newest crossing given */

  fc_slot_t fc[RING];
  arrival_t arrival[MAX_MODULES][RING];

  mstate_ev_t *mstate[MAX_MODULES];
  int mstate_n[MAX_MODULES];
  int mstate_cap[MAX_MODULES];
  target_ev_t *target;
  int target_n;
  int target_cap;

  bank_ev_t *bank_ev[MAX_BANKS];
  int bank_ev_n[MAX_BANKS];
  int bank_ev_cap[MAX_BANKS];
  int bank_ev_next[MAX_BANKS];
  unsigned long long codeword[MAX_BANKS][IMAGE_WORDS];
  ctx_t ctx[MAX_BANKS];
  int ctx_dirty[MAX_BANKS];

  write_t *wlog;
  size_t wlog_n;
  size_t wlog_cap;
  int last_write;  /* aligned crossing from which the last accepted write is in force */

  /* frame processing, aligned crossing by crossing */
  view_t proc;
  int processed;
  pack_state_t pack;
  int bc;
  int train_left;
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
} model_t;

static model_t model;

static build_t pack_build;
static pack_state_t pack_alone;
static int pack_ready;

static void free_events(void) {
  for (int m = 0; m < MAX_MODULES; m++) free(model.mstate[m]);
  free(model.target);
  for (int b = 0; b < MAX_BANKS; b++) {
    for (int i = 0; i < model.bank_ev_n[b]; i++) free(model.bank_ev[b][i].data);
    free(model.bank_ev[b]);
  }
  free(model.wlog);
}

void trl_model_reset(int num_modules) {
  if (model.ready) free_events();
  memset(&model, 0, sizeof(model));
  model.ready = 1;
  model.build = make_build(num_modules);
  model.newest = -1;
  for (int i = 0; i < RING; i++) {
    model.fc[i].tag = -1;
    model.result[i].tag = -1;
    for (int m = 0; m < MAX_MODULES; m++) model.arrival[m][i].tag = -1;
  }
  for (int b = 0; b < MAX_BANKS; b++) {
    decode_bank(model.codeword[b], &model.ctx[b]);
  }
  model.last_write = -100;
  cfg_reset(&model.proc.cfg);
  cfg_reset(&model.bus.cfg);
  model.processed = -1;
  model.finalized = -1;
}

static void ensure_ready(void) {
  if (!model.ready) trl_model_reset(12);
}

/* ------------------------------------------------------------------ event lists */

static int mstate_at(int module, int xing, int *sel_staging) {
  int quarantined = 1;
  int sel = 0;
  for (int i = model.mstate_n[module] - 1; i >= 0; i--) {
    if (model.mstate[module][i].xing <= xing) {
      quarantined = model.mstate[module][i].quarantined;
      sel = model.mstate[module][i].sel_staging;
      break;
    }
  }
  if (sel_staging) *sel_staging = sel;
  return quarantined;
}

static int target_at(int xing) {
  for (int i = model.target_n - 1; i >= 0; i--) {
    if (model.target[i].xing <= xing) return model.target[i].module;
  }
  return -1;
}

static void warn_late(const char *what, int xing) {
  if (xing <= model.processed) {
    fprintf(stderr, "trl_model: %s for crossing %d given after crossing %d was processed\n", what,
            xing, model.processed);
  }
}

void trl_model_module_state(int xing, int module, int quarantined, int sel_staging) {
  ensure_ready();
  if (module < 0 || module >= model.build.modules) return;
  warn_late("module state", xing);
  GROW(model.mstate[module], model.mstate_n[module], model.mstate_cap[module], mstate_ev_t);
  int i = model.mstate_n[module]++;
  while (i > 0 && model.mstate[module][i - 1].xing > xing) {
    model.mstate[module][i] = model.mstate[module][i - 1];
    i--;
  }
  model.mstate[module][i].xing = xing;
  model.mstate[module][i].quarantined = quarantined ? 1 : 0;
  model.mstate[module][i].sel_staging = sel_staging ? 1 : 0;
}

void trl_model_commit_target(int xing, int module) {
  ensure_ready();
  warn_late("commit target", xing);
  GROW(model.target, model.target_n, model.target_cap, target_ev_t);
  int i = model.target_n++;
  while (i > 0 && model.target[i - 1].xing > xing) {
    model.target[i] = model.target[i - 1];
    i--;
  }
  model.target[i].xing = xing;
  model.target[i].module = module;
}

static void bank_event(int bank, const bank_ev_t *ev) {
  GROW(model.bank_ev[bank], model.bank_ev_n[bank], model.bank_ev_cap[bank], bank_ev_t);
  int i = model.bank_ev_n[bank]++;
  /* never before an event already applied */
  while (i > model.bank_ev_next[bank] && model.bank_ev[bank][i - 1].xing > ev->xing) {
    model.bank_ev[bank][i] = model.bank_ev[bank][i - 1];
    i--;
  }
  model.bank_ev[bank][i] = *ev;
}

void trl_model_bank_load_at(int xing, int bank, const unsigned int *data) {
  ensure_ready();
  if (bank < 0 || bank > model.build.modules) return;
  warn_late("bank load", xing);
  bank_ev_t ev;
  ev.xing = xing;
  ev.word = -1;
  ev.mask = 0;
  ev.data = (unsigned *)malloc(IMAGE_WORDS * sizeof(unsigned));
  if (!ev.data) abort();
  memcpy(ev.data, data, IMAGE_WORDS * sizeof(unsigned));
  bank_event(bank, &ev);
}

void trl_model_bank_load(int bank, const unsigned int *data) {
  ensure_ready();
  int xing = model.locked ? model.newest : -1;
  if (xing <= model.processed) xing = model.processed + 1;
  trl_model_bank_load_at(xing, bank, data);
}

void trl_model_bank_flip(int xing, int bank, int word, unsigned long long mask39) {
  ensure_ready();
  if (bank < 0 || bank > model.build.modules || word < 0 || word >= IMAGE_WORDS) return;
  warn_late("bank flip", xing);
  bank_ev_t ev;
  ev.xing = xing;
  ev.word = word;
  ev.mask = mask39 & CODEWORD_MASK;
  ev.data = NULL;
  bank_event(bank, &ev);
}

static void bank_advance(int bank, int xing) {
  while (model.bank_ev_next[bank] < model.bank_ev_n[bank] &&
         model.bank_ev[bank][model.bank_ev_next[bank]].xing <= xing) {
    const bank_ev_t *ev = &model.bank_ev[bank][model.bank_ev_next[bank]++];
    if (ev->word < 0) {
      for (int w = 0; w < IMAGE_WORDS; w++) model.codeword[bank][w] = secded_encode(ev->data[w]);
    } else {
      model.codeword[bank][ev->word] ^= ev->mask;
    }
    model.ctx_dirty[bank] = 1;
  }
  if (model.ctx_dirty[bank]) {
    decode_bank(model.codeword[bank], &model.ctx[bank]);
    model.ctx_dirty[bank] = 0;
  }
}

/* Applies write log entries in force up to aligned crossing limit to a configuration view. */
static void view_advance(view_t *view, int limit) {
  while (view->next < model.wlog_n && model.wlog[view->next].in_force <= limit) {
    const write_t *w = &model.wlog[view->next++];
    cfg_write(&view->cfg, &w->reg, w->data);
    if (view == &model.bus) {
      if (w->reg.id == R_ERR_STATUS && ((w->data >> ERRS_REG) & 1u)) model.sticky_reg = 0;
      if (w->reg.id == R_ERR_CODE) model.err_code = 0;
    }
  }
}

/* ------------------------------------------------------------------ crossing processing */

static void process_one(int k) {
  const build_t *b = &model.build;
  view_advance(&model.proc, k);
  const cfg_t *cfg = &model.proc.cfg;
  result_t *res = &model.result[k % RING];

  /* fast command and bunch counter */
  int code = (model.fc[k % RING].tag == k) ? model.fc[k % RING].code : -1;
  if (code == FC_BCR) {
    model.bc = (int)cfg->bcr_value;
  } else if (k == 0) {
    model.bc = 0;
  } else {
    model.bc = ((unsigned)model.bc + 1u >= cfg->orbit_len) ? 0 : model.bc + 1;
  }
  if (code == FC_LINK_RESET) model.train_left = (int)cfg->train_len;
  int train = model.train_left > 0;
  if (train) model.train_left--;
  int test = code == FC_TEST;
  int resync = code == FC_RESYNC;

  for (int bank = 0; bank <= b->modules; bank++) bank_advance(bank, k);
  int target = target_at(k);

  desc_t desc[MAX_MODULES];
  for (int m = 0; m < b->modules; m++) {
    int codes[NUM_CELLS];
    int arrival = k - (int)cfg->align_delay[m];
    if (test) {
      for (int c = 0; c < NUM_CELLS; c++) {
        codes[c] = (int)((cfg->test_pattern[c / 3] >> (9 * (c % 3))) & 0x1FFu);
      }
    } else if (arrival >= 0 && model.arrival[m][arrival % RING].tag == arrival) {
      memcpy(codes, model.arrival[m][arrival % RING].codes, sizeof(codes));
    } else {
      memset(codes, 0, sizeof(codes));  /* slot never written, or every beat missing */
    }
    int sel = 0;
    int quarantined = mstate_at(m, k, &sel);
    int bank = (sel && target == m) ? b->modules : m;
    const ctx_t *ctx = &model.ctx[bank];
    run_network(codes, cfg->cal[m], (int)cfg->shift_in[m], ctx, res->latents[m], res->reals[m]);
    for (int n = 0; n < NUM_LATENTS; n++) {
      desc[m].latent[n] = res->latents[m][n];
      desc[m].present[n] = res->latents[m][n] > ctx->threshold;
    }
    desc[m].header_only = quarantined || ctx->poison;
    desc[m].c_flag = (cfg->ctrl & 1u) && ctx->corrected;
  }
  res->tag = k;
  res->bc = model.bc;
  res->train = pack_crossing(b, &model.pack, resync, train, model.bc, desc, res->words,
                             res->grants);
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

static unsigned sat_add(unsigned count, unsigned inc) {
  return (count + inc > CNT_MAX) ? CNT_MAX : count + inc;
}

/* Counts the events of crossing c, then applies the clears committed at its end. */
static void finalize_one(int c) {
  const build_t *b = &model.build;
  if (c - TRAIN_COUNT_LAG >= 0) process_upto(c - TRAIN_COUNT_LAG);
  while (model.fin_next < model.wlog_n && model.wlog[model.fin_next].in_force < c) {
    counter_clear(&model.wlog[model.fin_next++]);
  }
  for (int m = 0; m < b->modules; m++) {
    const arrival_t *a = &model.arrival[m][c % RING];
    if (a->tag != c || (a->mask & 0xFF) != 0xFF) {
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
  if (t >= 0 && model.result[t % RING].tag == t && model.result[t % RING].train) {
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

void trl_model_fc(int xing, int code) {
  ensure_ready();
  if (xing < 0) return;
  model.locked = 1;
  advance_time(xing);
  warn_late("fast command", xing);
  fc_slot(xing)->code = code & 0xFF;
}

void trl_model_fc_offphase(int xing) {
  ensure_ready();
  if (!model.locked || xing < 0) return;
  advance_time(xing);
  fc_slot(xing)->offphase++;
}

void trl_model_input(int xing, int module, const int *codes, int valid_mask) {
  ensure_ready();
  if (!model.locked || xing < 0 || module < 0 || module >= model.build.modules) return;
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

/* ------------------------------------------------------------------ register bus */

/* Bus time of a request: the crossing, or -1 before the lock. */
static int bus_crossing(int xing) {
  if (!model.locked) return -1;
  if (xing < 0) xing = 0;
  advance_time(xing);
  return xing;
}

/* Aligned crossing whose module state a request on (xing, phase) sees. */
static int state_crossing(int xing, int phase) {
  if (!model.locked) return 0;
  return phase >= 2 ? xing : xing - 1;
}

static void refuse(int code, int addr) {
  model.sticky_reg = 1;
  if (model.err_code == 0) model.err_code = (unsigned)code | (((unsigned)addr & 0xFFFFu) << 16);
}

int trl_model_reg_write(int xing, int phase, int addr, unsigned int data) {
  ensure_ready();
  int x = bus_crossing(xing);
  view_advance(&model.bus, x - 1);
  reg_t r = decode_addr(addr, model.build.modules);
  int in_force = model.locked ? (phase >= 9 ? x + 1 : x) : -2;
  int err = 0;
  if (r.kind == K_RSVD) {
    err = ERR_RESERVED_ADDR;
  } else if (r.kind == K_RO) {
    err = ERR_READ_ONLY;
  } else if (r.id == R_ALIGN_DELAY && !mstate_at(r.index, state_crossing(x, phase), NULL)) {
    err = ERR_ALIGN_ACTIVE;
  } else if (model.locked && x <= model.last_write) {
    err = ERR_WRITE_BUSY;  /* the accepted write before it has not committed yet */
  }
  if (err) {
    refuse(err, addr);
    return err;
  }
  if (model.locked && in_force <= model.processed) {
    fprintf(stderr, "trl_model: write in force from %d given after crossing %d was processed\n",
            in_force, model.processed);
  }
  GROW(model.wlog, model.wlog_n, model.wlog_cap, write_t);
  model.wlog[model.wlog_n].in_force = in_force;
  model.wlog[model.wlog_n].reg = r;
  model.wlog[model.wlog_n].data = data;
  model.wlog_n++;
  if (model.locked) model.last_write = in_force;  /* pending until its commit */
  return 0;
}

static unsigned err_status_now(int x) {
  if (model.locked) finalize_upto(x - 1);
  return ((unsigned)model.sticky_reg << ERRS_REG) | ((unsigned)model.sticky_fc << ERRS_FC) |
         ((unsigned)model.sticky_frame << ERRS_FRAME);
}

int trl_model_reg_read(int xing, int phase, int addr, unsigned int *rdata) {
  ensure_ready();
  const build_t *b = &model.build;
  int x = bus_crossing(xing);
  /* the read data is taken the cycle after the request: on phase 9 that is after the commit */
  view_advance(&model.bus, (model.locked && phase >= 9) ? x : x - 1);
  const cfg_t *cfg = &model.bus.cfg;
  reg_t r = decode_addr(addr, b->modules);
  unsigned value = 0;
  if (r.kind == K_RSVD) {
    *rdata = 0;
    refuse(ERR_READ_RESERVED, addr);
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
        int quarantined = mstate_at(m, state_crossing(x, phase), &sel);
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
    case R_VOTER_MISMATCH_CNT: value = 0; break;  /* no upsets in the model */
    case R_CAL: value = cfg->cal[r.index][r.cell]; break;
    default: break;
  }
  *rdata = value;
  return 0;
}

int trl_model_alarm(int xing) {
  ensure_ready();
  int x = bus_crossing(xing);
  view_advance(&model.bus, x - 1);
  return err_status_now(x) != 0;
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
