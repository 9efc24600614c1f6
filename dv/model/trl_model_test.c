/* Self-test of the Trelleborg-AE reference model: CRC, SECDED, packer invariants and fairness,
 * arithmetic, bunch counter, registers and counters. Last line: "N passed, N failed". */
#include <math.h>
#include <stdio.h>
#include <string.h>

#include "trl_model.h"

#define NUM_CELLS 48
#define NUM_LATENTS 12
#define IMAGE_WORDS 180
#define MAX_MODULES 12
#define MAX_WORDS 40
#define TRAIN_WORD 0xC35Au

static int passed;
static int failed;

static void check(int ok, const char *what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("FAIL: %s\n", what);
  }
}

static unsigned rng_state = 0x12345678u;
static unsigned rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}
static int rnd_below(int n) { return (int)(rnd() % (unsigned)n); }

typedef struct {
  int modules, link_bits, link_words, guarantee, keep_min;
} build_t;

static build_t build_of(int n) {
  build_t b;
  int lanes = (n == 12) ? 4 : (n == 4) ? 2 : 1;
  b.modules = n;
  b.link_bits = 160 * lanes;
  b.link_words = b.link_bits / 16;
  b.guarantee = b.link_bits / n;
  b.keep_min = (b.guarantee - 28) / 6;
  return b;
}

static unsigned get_bits(const unsigned *words, int *pos, int width) {
  unsigned v = 0;
  for (int i = 0; i < width; i++) {
    v = (v << 1) | ((words[*pos / 16] >> (15 - *pos % 16)) & 1u);
    (*pos)++;
  }
  return v;
}

static int popcount(unsigned v) {
  int n = 0;
  for (; v; v &= v - 1) n++;
  return n;
}

/* ------------------------------------------------------------------ CRC and SECDED */

static void test_crc(void) {
  const char *text = "123456789";
  check(trl_model_crc32((const unsigned char *)text, 9) == 0xCBF43926u, "crc32 check value");
  unsigned image[IMAGE_WORDS];
  memset(image, 0, sizeof(image));
  check(trl_model_image_crc(image) == 0xFF5EF1A9u, "image crc, zero image");
  for (int w = 0; w < IMAGE_WORDS; w++) image[w] = 0x9E3779B9u * (unsigned)(w + 1);
  check(trl_model_image_crc(image) == 0xD3D4AEBFu, "image crc, patterned image");
}

static void test_secded(void) {
  int prev = 0;
  int columns_ok = 1;
  for (int i = 0; i < 32; i++) {
    unsigned data = 1u << i;
    int h = trl_model_secded_check(data);
    if (popcount((unsigned)h) != 3 || h <= prev) columns_ok = 0;
    prev = h;
  }
  check(columns_ok, "SECDED columns: weight 3, ascending");
  check(trl_model_secded_check(0) == 0, "SECDED all-zero codeword valid");

  int single_ok = 1;
  int double_ok = 1;
  int clean_ok = 1;
  for (int t = 0; t < 200; t++) {
    unsigned data = rnd();
    unsigned long long cw = ((unsigned long long)trl_model_secded_check(data) << 32) | data;
    unsigned out = 0;
    if (trl_model_secded_decode(cw, &out) != 0 || out != data) clean_ok = 0;
    for (int i = 0; i < 39; i++) {
      if (trl_model_secded_decode(cw ^ (1ULL << i), &out) != 1 || out != data) single_ok = 0;
      for (int j = i + 1; j < 39; j++) {
        if (trl_model_secded_decode(cw ^ (1ULL << i) ^ (1ULL << j), &out) != 2) double_ok = 0;
      }
    }
  }
  check(clean_ok, "SECDED clean words decode clean");
  check(single_ok, "SECDED every single flip corrected");
  check(double_ok, "SECDED every double flip uncorrectable");
}

/* ------------------------------------------------------------------ packer */

typedef struct {
  int latents[MAX_MODULES * NUM_LATENTS];
  int present[MAX_MODULES * NUM_LATENTS];
  int header_only[MAX_MODULES];
  int c_flag[MAX_MODULES];
} descs_t;

/* Parses a frame against its descriptors; returns 0 on the first violation. */
static int check_frame(const build_t *b, const descs_t *d, int bc, const unsigned *words,
                       const int *granted, char *why) {
  int pos = 0;
  int any_truncated = 0;
  for (int m = 0; m < b->modules; m++) {
    unsigned header = get_bits(words, &pos, 16);
    int q = (header >> 1) & 1u;
    int t = (header >> 2) & 1u;
    if ((int)(header >> 12) != m) return sprintf(why, "module %d out of order", m), 0;
    if (((header >> 3) & 0x1FFu) != ((unsigned)bc & 0x1FFu)) return sprintf(why, "bc"), 0;
    if (q != (d->header_only[m] != 0)) return sprintf(why, "Q of module %d", m), 0;
    if ((int)(header & 1u) != (d->c_flag[m] != 0)) return sprintf(why, "C of module %d", m), 0;
    const int *lat = &d->latents[NUM_LATENTS * m];
    const int *pre = &d->present[NUM_LATENTS * m];
    int count = 0;
    unsigned present_mask = 0;
    for (int n = 0; n < NUM_LATENTS; n++) {
      if (pre[n]) {
        count++;
        present_mask |= 1u << n;
      }
    }
    if (q) {
      if (t || granted[m]) return sprintf(why, "header-only module %d", m), 0;
      continue;
    }
    unsigned sent = get_bits(words, &pos, 12);
    for (int n = 0; n < NUM_LATENTS; n++) {
      if ((sent >> n) & 1u) {
        if ((int)get_bits(words, &pos, 6) != lat[n]) return sprintf(why, "latent value"), 0;
      }
    }
    if (sent & ~present_mask) return sprintf(why, "absent latent sent, module %d", m), 0;
    int length = 28 + 6 * count;
    if (length <= b->guarantee) {
      if (sent != present_mask || t || granted[m]) {
        return sprintf(why, "packet within G truncated, module %d", m), 0;
      }
      continue;
    }
    if (popcount(sent) != b->keep_min + granted[m]) return sprintf(why, "K + g, module %d", m), 0;
    if (t != (popcount(sent) < count)) return sprintf(why, "T of module %d", m), 0;
    any_truncated |= t;
    for (int i = 0; i < NUM_LATENTS; i++) {
      if (!((sent >> i) & 1u)) continue;
      for (int j = 0; j < NUM_LATENTS; j++) {
        if (!pre[j] || ((sent >> j) & 1u)) continue;
        if (lat[j] > lat[i] || (lat[j] == lat[i] && j < i)) {
          return sprintf(why, "rank order, module %d", m), 0;
        }
      }
    }
  }
  if (pos > b->link_bits) return sprintf(why, "total %d > C", pos), 0;
  if (any_truncated && b->link_bits - pos >= 6) return sprintf(why, "quantum left unused"), 0;
  while (pos < b->link_bits) {
    if (get_bits(words, &pos, 1)) return sprintf(why, "fill not zero"), 0;
  }
  return 1;
}

static void random_desc(descs_t *d, int m, int saturated) {
  int threshold = saturated ? -1 : rnd_below(64);
  for (int n = 0; n < NUM_LATENTS; n++) {
    int v = (rnd_below(4) == 0) ? rnd_below(8) : rnd_below(64);  /* some ties */
    d->latents[NUM_LATENTS * m + n] = v;
    d->present[NUM_LATENTS * m + n] = v > threshold;
  }
  d->header_only[m] = saturated ? 0 : rnd_below(10) == 0;
  d->c_flag[m] = rnd_below(2);
}

static void test_packer_random(int n_mod) {
  build_t b = build_of(n_mod);
  descs_t d;
  unsigned words[MAX_WORDS];
  int granted[MAX_MODULES];
  char why[128] = "";
  char what[160];
  int ok = 1;
  int train_ok = 1;
  trl_model_pack_reset(n_mod);
  for (int iter = 0; iter < 20000 && ok; iter++) {
    for (int m = 0; m < n_mod; m++) random_desc(&d, m, 0);
    int resync = rnd_below(50) == 0;
    int train = rnd_below(50) == 0;
    int bc = rnd_below(4096);
    int is_train = trl_model_pack_frame(resync, train, bc, d.latents, d.present, d.header_only,
                                        d.c_flag, words, granted);
    if (is_train != train) train_ok = 0;
    if (train) {
      for (int w = 0; w < b.link_words; w++) train_ok &= words[w] == TRAIN_WORD;
      continue;
    }
    ok = check_frame(&b, &d, bc, words, granted, why);
  }
  sprintf(what, "packer invariants N = %d (%s)", n_mod, why);
  check(ok, what);
  sprintf(what, "packer training frames N = %d", n_mod);
  check(train_ok, what);
}

/* Whether the link is saturated: some overloaded module still wants latents after the guarantee. */
static int is_saturated(const build_t *b, const descs_t *d) {
  int used = 0;
  int want = 0;
  for (int m = 0; m < b->modules; m++) {
    int count = 0;
    for (int n = 0; n < NUM_LATENTS; n++) count += d->present[NUM_LATENTS * m + n];
    int length = d->header_only[m] ? 16 : 28 + 6 * count;
    if (length <= b->guarantee) {
      used += length;
    } else {
      used += 28 + 6 * b->keep_min;
      want += count - b->keep_min;
    }
  }
  return want > (b->link_bits - used) / 6;
}

/* Spread of granted bits, over 4096 crossings, between the modules overloaded in every one.
 * mode 0: every module wants all 12 latents; 1: a random set does, the others vary and every
 * crossing is saturated; 2: as 1 without forcing saturation (information only). */
static int fairness_spread(int n_mod, int mode) {
  descs_t d;
  unsigned words[MAX_WORDS];
  int granted[MAX_MODULES];
  int saturated[MAX_MODULES];
  int always[MAX_MODULES];
  long bits[MAX_MODULES];
  build_t b = build_of(n_mod);
  trl_model_pack_reset(n_mod);
  for (int m = 0; m < n_mod; m++) {
    saturated[m] = mode == 0 || rnd_below(2);
    always[m] = 1;
    bits[m] = 0;
  }
  saturated[0] = saturated[1] = 1;
  for (int iter = 0; iter < 4096; iter++) {
    do {
      for (int m = 0; m < n_mod; m++) random_desc(&d, m, saturated[m]);
    } while (mode == 1 && !is_saturated(&b, &d));
    trl_model_pack_frame(0, 0, iter, d.latents, d.present, d.header_only, d.c_flag, words,
                         granted);
    for (int m = 0; m < n_mod; m++) {
      int count = 0;
      for (int n = 0; n < NUM_LATENTS; n++) count += d.present[NUM_LATENTS * m + n];
      if (d.header_only[m] || 28 + 6 * count <= b.guarantee) always[m] = 0;
      bits[m] += 6 * granted[m];
    }
  }
  long lo = -1, hi = -1;
  for (int m = 0; m < n_mod; m++) {
    if (!always[m]) continue;
    if (lo < 0 || bits[m] < lo) lo = bits[m];
    if (hi < 0 || bits[m] > hi) hi = bits[m];
  }
  return (int)(hi - lo);
}

static void test_packer_fairness(int n_mod) {
  static const char *const modes[3] = {"every module saturated", "mixed load, saturated link",
                                       "mixed load, link not always saturated"};
  char what[128];
  for (int mode = 0; mode < 3; mode++) {
    int spread = fairness_spread(n_mod, mode);
    printf("fairness N = %d, %s: spread %d bits over 4096 crossings%s\n", n_mod, modes[mode],
           spread, mode == 2 ? " (information)" : "");
    if (mode == 2) continue;
    sprintf(what, "fairness N = %d, %s: spread <= 100", n_mod, modes[mode]);
    check(spread <= 100, what);
  }
}

/* Twelve saturated modules: q = 2 each crossing, two winners rotating from s. */
static void test_packer_hand(void) {
  descs_t d;
  unsigned words[MAX_WORDS];
  int granted[MAX_MODULES];
  static const int winners[8][2] = {{0, 1}, {2, 3}, {4, 5}, {6, 7}, {8, 9}, {10, 11}, {6, 7},
                                    {8, 9}};
  int ok = 1;
  memset(&d, 0, sizeof(d));
  for (int i = 0; i < MAX_MODULES * NUM_LATENTS; i++) {
    d.latents[i] = 40 + i % 12;
    d.present[i] = 1;
  }
  trl_model_pack_reset(12);
  for (int k = 0; k < 8; k++) {
    trl_model_pack_frame(0, 0, k, d.latents, d.present, d.header_only, d.c_flag, words, granted);
    for (int m = 0; m < 12; m++) {
      int expect = (m == winners[k][0] || m == winners[k][1]) ? 1 : 0;
      if (granted[m] != expect) ok = 0;
    }
  }
  check(ok, "packer hand case: rotation and level bits, 12 saturated modules");
  /* RESYNC: s = 0 and A = 0 before allocation */
  trl_model_pack_frame(1, 0, 0, d.latents, d.present, d.header_only, d.c_flag, words, granted);
  check(granted[0] == 1 && granted[1] == 1 && granted[2] == 0, "packer RESYNC restarts at 0");
  /* module 0 header: module 0, BC 0, T set; keeps latents 6..11 less one: K + 1 = 5 of 12 */
  check(words[0] == 0x0004, "packer header of a truncated packet");
  int pos = 16;
  unsigned sent = get_bits(words, &pos, 12);
  check(sent == 0xF80, "packer keeps the highest-ranked latents");
}

/* ------------------------------------------------------------------ full model helpers */

typedef struct {
  int w1[9][4];
  int w2[12][64];
  int bias[16];
  int shift_l1, shift_l2, threshold;
} net_t;

/* Context image layout of the specification, written independently of the model. */
static void build_image(const net_t *net, unsigned *image) {
  memset(image, 0, IMAGE_WORDS * sizeof(unsigned));
  for (int r = 0; r < 9; r++) {
    for (int f = 0; f < 4; f++) image[18 * r] |= ((unsigned)net->w1[r][f] & 0x3Fu) << (6 * f);
  }
  for (int n = 0; n < 12; n++) {
    for (int i = 0; i < 64; i++) {
      int k = 64 * n + i;
      int lane = k / 10;
      int row = k % 10;
      image[18 * row + 1 + lane / 5] |= ((unsigned)net->w2[n][i] & 0x3Fu) << (6 * (lane % 5));
    }
  }
  for (int r = 0; r < 8; r++) {
    image[18 * r + 17] = ((unsigned)net->bias[2 * r] & 0xFFFFu) |
                         (((unsigned)net->bias[2 * r + 1] & 0xFFFFu) << 16);
  }
  image[18 * 8 + 17] = ((unsigned)net->shift_l1 & 0xFu) | (((unsigned)net->shift_l2 & 0xFu) << 4);
  image[18 * 9 + 17] = (unsigned)net->threshold & 0x3Fu;
}

/* The small hand-computed network: cell 0 alone drives latents 0..2. */
static void small_net(net_t *net) {
  memset(net, 0, sizeof(*net));
  net->w1[0][0] = 3;
  net->bias[0] = 5;
  net->shift_l1 = 1;
  net->w2[0][0] = 2;
  for (int i = 0; i < 16; i++) net->w2[1][i] = -1;
  net->bias[4] = -4;
  net->bias[5] = 100;
  net->bias[6] = 7;
  net->bias[7] = -50;
  net->shift_l2 = 2;
  net->threshold = 1;
}

static void drive_all(int xing, int n_mod, const int *codes0) {
  int zero[NUM_CELLS];
  memset(zero, 0, sizeof(zero));
  for (int m = 0; m < n_mod; m++) trl_model_input(xing, m, m == 0 && codes0 ? codes0 : zero, 0xFF);
}

static int latents_are(int xing, int module, const int *expect, int count) {
  int lat[NUM_LATENTS];
  double real[NUM_LATENTS];
  trl_model_latents(xing, module, lat, real);
  for (int n = 0; n < count; n++) {
    if (lat[n] != expect[n]) return 0;
  }
  return 1;
}

/* ------------------------------------------------------------------ arithmetic */

static void test_arithmetic(void) {
  check(trl_model_code_value(0x000) == 0 && trl_model_code_value(0x01F) == 31 &&
            trl_model_code_value(0x020) == 32 && trl_model_code_value(0x03F) == 63 &&
            trl_model_code_value(0x040) == 64 && trl_model_code_value(0x1FF) == 1032192,
        "code values");
  /* code 0x045 = 74; ped 10, gain 700: 64 * 700 / 512 = 87.5 rounds up to 88 */
  check(trl_model_activation(0x045, 10, 700, 0) == 88, "activation, round half up");
  check(trl_model_activation(0x045, 10, 700, 2) == 22, "activation, SHIFT_IN 2");
  check(trl_model_activation(0x045, 100, 700, 0) == 0, "activation, below pedestal");
  check(trl_model_activation(0x1FF, 0, 1023, 0) == 255, "activation saturates");

  /* small network through the full model, N = 4 */
  net_t net;
  unsigned image[IMAGE_WORDS];
  unsigned words[MAX_WORDS];
  int codes[NUM_CELLS];
  small_net(&net);
  build_image(&net, image);
  trl_model_reset(4);
  trl_model_bank_load(0, image);
  trl_model_module_state(0, 0, 0, 0);
  memset(codes, 0, sizeof(codes));
  codes[0] = 10;
  trl_model_fc(0, 0xA5);
  drive_all(0, 4, codes);
  drive_all(1, 4, NULL);
  int lat[NUM_LATENTS];
  double real[NUM_LATENTS];
  trl_model_latents(0, 0, lat, real);
  static const int expect[12] = {8, 9, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int ok = 1;
  for (int n = 0; n < 12; n++) ok &= lat[n] == expect[n];
  check(ok, "hand network: latents 8, 9, 2");
  check(fabs(real[0] - 7.75) < 1e-9 && fabs(real[1] - 11.25) < 1e-9 &&
            fabs(real[2] - 1.75) < 1e-9 && real[3] == 0.0,
        "hand network: doubles 7.75, 11.25, 1.75");
  trl_model_frame(0, words);
  check(words[0] == 0x0000 && words[1] == 0x0072 && words[2] == 0x0908,
        "hand network: packet bits");
  /* crossing 1: zero codes; out1 of filter 0 is 3 everywhere */
  static const int expect_zero[3] = {1, 13, 2};
  check(latents_are(1, 0, expect_zero, 3), "hand network: zero input");

  /* worst-case accumulator: weights 31, activations 255, largest bias */
  for (int sh = 12; sh <= 13; sh++) {
    memset(&net, 0, sizeof(net));
    for (int r = 0; r < 9; r++) {
      for (int f = 0; f < 4; f++) net.w1[r][f] = 31;
    }
    for (int n = 0; n < 12; n++) {
      for (int i = 0; i < 64; i++) net.w2[n][i] = 31;
    }
    for (int i = 0; i < 16; i++) net.bias[i] = 16383;
    net.shift_l1 = 0;
    net.shift_l2 = sh;
    build_image(&net, image);
    trl_model_reset(4);
    trl_model_bank_load(0, image);
    trl_model_module_state(0, 0, 0, 0);
    for (int c = 0; c < NUM_CELLS; c++) codes[c] = 0x1FF;
    trl_model_fc(0, 0xA5);
    drive_all(0, 4, codes);
    trl_model_latents(0, 0, lat, real);
    ok = 1;
    for (int n = 0; n < 12; n++) ok &= lat[n] == 63 && real[n] == 63.0;
    check(ok, sh == 12 ? "worst case, SHIFT_L2 12: latent 63"
                       : "worst case, SHIFT_L2 13: latent 63 (pre 522303 fits 20 bits)");
  }
  /* SHIFT_L1 12, SHIFT_L2 13: out1 = (16383 + 9 * 7905 + 2048) >> 12 = 21 inside; edges fewer */
  net.shift_l1 = 12;
  net.shift_l2 = 0;
  for (int n = 0; n < 12; n++) {
    for (int i = 0; i < 64; i++) net.w2[n][i] = (i == 0) ? 1 : 0;
    net.bias[4 + n] = 0;
  }
  build_image(&net, image);
  trl_model_reset(4);
  trl_model_bank_load(0, image);
  trl_model_module_state(0, 0, 0, 0);
  trl_model_fc(0, 0xA5);
  drive_all(0, 4, codes);
  trl_model_latents(0, 0, lat, real);
  check(lat[0] == 21, "layer 1, SHIFT_L1 12: 87528 rounds to 21");

  /* outside the range check the accumulator wraps at 20 bits: 32767 + 64 * 255 * 31 < 0 */
  for (int n = 0; n < 12; n++) {
    for (int i = 0; i < 64; i++) net.w2[n][i] = 31;
  }
  for (int i = 0; i < 16; i++) net.bias[i] = 32767;
  net.shift_l1 = 0;
  net.shift_l2 = 0;
  build_image(&net, image);
  trl_model_reset(4);
  trl_model_bank_load(0, image);
  trl_model_module_state(0, 0, 0, 0);
  trl_model_fc(0, 0xA5);
  drive_all(0, 4, codes);
  trl_model_latents(0, 0, lat, real);
  check(lat[0] == 0, "accumulator wraps at 20 bits outside the commit range");
}

/* ------------------------------------------------------------------ timing, BC, context */

static unsigned header_of(int xing, int module_pos_bits) {
  unsigned words[MAX_WORDS];
  trl_model_frame(xing, words);
  int pos = module_pos_bits;
  return get_bits(words, &pos, 16);
}

static void test_bc_and_train(void) {
  unsigned rdata;
  trl_model_reset(4);
  check(trl_model_reg_write(-1, 0, 0x000C, 5) == 0, "ORBIT_LEN write before the lock");
  check(trl_model_reg_write(-1, 0, 0x0010, 3) == 0, "BCR_VALUE write before the lock");
  check(trl_model_reg_write(-1, 0, 0x0014, 3) == 0, "TRAIN_LEN write before the lock");
  trl_model_fc(0, 0xA5);
  for (int k = 0; k < 40; k++) {
    if (k == 12) trl_model_fc(k, 0xAA);
    if (k == 20) trl_model_fc(k, 0x55);
    drive_all(k, 4, NULL);
  }
  static const int expect_bc[16] = {0, 1, 2, 3, 4, 0, 1, 2, 3, 4, 0, 1, 3, 4, 0, 1};
  int ok = 1;
  for (int k = 0; k < 16; k++) {
    unsigned h = header_of(k, 0);
    if (h != (((unsigned)expect_bc[k] << 3) | 2u)) ok = 0;  /* module 0, Q */
  }
  check(ok, "BC wraps at ORBIT_LEN, BCR loads BCR_VALUE");
  unsigned words[MAX_WORDS];
  int train_ok = 1;
  for (int k = 18; k < 26; k++) {
    int expect = k >= 20 && k < 23;
    int is_train = trl_model_frame(k, words);
    if (is_train != expect || (expect && words[5] != TRAIN_WORD)) train_ok = 0;
  }
  check(train_ok, "LINK_RESET: TRAIN_LEN 3 training frames");
  trl_model_reg_read(30, 0, 0x02C8, &rdata);
  check(rdata == 3, "TRAIN_DROP_CNT counts one per training frame");
}

static void test_context(void) {
  net_t net;
  unsigned image[IMAGE_WORDS];
  int codes[NUM_CELLS];
  small_net(&net);
  build_image(&net, image);
  trl_model_reset(4);
  trl_model_bank_load(0, image);
  check(trl_model_reg_write(-1, 0, 0x0100, 2) == 0, "ALIGN_DELAY while quarantined");
  check(trl_model_reg_write(-1, 0, 0x0108, 2) == 0, "ALIGN_DELAY, second module");
  trl_model_module_state(0, 0, 0, 0);
  trl_model_module_state(0, 1, 0, 0);  /* module 1 runs on its zero bank */
  check(trl_model_reg_write(-1, 0, 0x0104, 2) == 0x03, "ALIGN_DELAY of a released module");
  check(trl_model_reg_write(-1, 0, 0x0008, 1) == 0, "CTRL.REPORT_CORRECTED before the lock");
  trl_model_reg_write(-1, 0, 0x0040, 10);  /* TEST_PATTERN: cell 0 code 10 */
  trl_model_bank_flip(4, 0, 5, 1ULL << 3);
  trl_model_bank_flip(8, 0, 7, 0x3ULL);
  memset(codes, 0, sizeof(codes));
  codes[0] = 10;
  trl_model_fc(0, 0xA5);
  for (int k = 0; k < 12; k++) {
    if (k == 6) trl_model_fc(k, 0xF0);
    drive_all(k, 4, k == 1 ? codes : NULL);
  }
  static const int lit[3] = {8, 9, 2};
  static const int dark[3] = {1, 13, 2};
  check(latents_are(3, 0, lit, 3) && latents_are(2, 0, dark, 3) && latents_are(0, 0, dark, 3),
        "ALIGN_DELAY 2: frame 3 is arrival 1, frames 0..1 zero codes");
  check(latents_are(6, 0, lit, 3) && latents_are(7, 0, dark, 3), "TEST uses TEST_PATTERN");
  check(header_of(3, 0) == (3u << 3), "clean bank: C clear");
  check(header_of(4, 0) == ((4u << 3) | 1u) && latents_are(4, 0, dark, 3),
        "single flip: corrected, C set, data intact");
  check(header_of(8, 0) == ((8u << 3) | 3u), "double flip: poisoned, header only with Q");
  /* module 1 follows module 0's 16-bit header-only packet */
  check(header_of(8, 16) == ((1u << 12) | (8u << 3)), "module 1 after a header-only packet");
  /* staging bank: read only when select and commit target agree */
  trl_model_reset(4);
  trl_model_bank_load(4, image);
  trl_model_module_state(0, 0, 0, 1);
  trl_model_commit_target(3, 0);
  trl_model_fc(0, 0xA5);
  for (int k = 0; k < 6; k++) drive_all(k, 4, codes);
  static const int zero_bank[3] = {0, 0, 0};
  check(latents_are(2, 0, zero_bank, 3) && latents_are(3, 0, lit, 3),
        "staging bank needs select and commit target");
}

/* ------------------------------------------------------------------ registers */

static void test_registers(void) {
  unsigned rdata = 0;
  int codes[NUM_CELLS];
  memset(codes, 0, sizeof(codes));
  trl_model_reset(4);
  trl_model_reg_read(-1, 0, 0x0000, &rdata);
  check(rdata == 0x54524C31u, "ID");
  trl_model_reg_read(-1, 0, 0x0004, &rdata);
  check(rdata == (4u | (2u << 8) | (320u << 16)), "BUILD");
  trl_model_reg_read(-1, 0, 0x000C, &rdata);
  check(rdata == 3564u, "ORBIT_LEN reset");
  trl_model_reg_read(-1, 0, 0x0014, &rdata);
  check(rdata == 16u, "TRAIN_LEN reset");
  trl_model_reg_read(-1, 0, 0x1000 + 0x300 + 4 * 47, &rdata);
  check(rdata == (512u << 16), "CAL reset");
  trl_model_reg_read(-1, 0, 0x0024, &rdata);
  check(rdata == 0xFu, "MOD_STATE reset: all quarantined");
  trl_model_reg_read(-1, 0, 0x0020, &rdata);
  check(rdata == 0, "FC_STATUS unlocked");
  check(trl_model_reg_write(-1, 0, 0x0000, 1) == 0x02, "write to ID refused READ_ONLY");
  check(trl_model_reg_write(-1, 0, 0x0030, 1) == 0x01, "write to a reserved address");
  check(trl_model_reg_write(-1, 0, 0x0080, 1) == 0x01, "write to CTX_CMD (not yet built)");
  check(trl_model_reg_write(-1, 0, 0x0110, 1) == 0x01, "ALIGN_DELAY of module 4 in N = 4");
  trl_model_reg_read(-1, 0, 0x001C, &rdata);
  check(rdata == 0x00000002u, "ERR_CODE keeps the first refusal");
  check(trl_model_reg_read(-1, 0, 0x0084, &rdata) == 0x0A && rdata == 0, "read reserved");
  trl_model_reg_read(-1, 0, 0x0018, &rdata);
  check(rdata == 1u && trl_model_alarm(-1), "ERR_STATUS.REG and alarm");
  trl_model_reg_write(-1, 0, 0x001C, 0);
  trl_model_reg_write(-1, 0, 0x0018, 1);
  trl_model_reg_read(-1, 0, 0x001C, &rdata);
  check(rdata == 0, "ERR_CODE cleared by a write");
  trl_model_reg_read(-1, 0, 0x0018, &rdata);
  check(rdata == 0 && !trl_model_alarm(-1), "ERR_STATUS W1C");
  trl_model_reg_write(-1, 0, 0x0008, 0xFFFFFFFFu);
  trl_model_reg_read(-1, 0, 0x0008, &rdata);
  check(rdata == 1u, "reserved bits read 0");
  trl_model_reg_write(-1, 0, 0x0008, 0);

  trl_model_fc(0, 0xA5);
  trl_model_module_state(10, 1, 0, 0);
  for (int k = 0; k < 30; k++) {
    if (k == 3) trl_model_fc(k, 0x12);
    if (k == 4) trl_model_fc_offphase(k);
    for (int m = 0; m < 4; m++) {
      if (m == 3 && k == 7) continue;  /* no beat at all */
      trl_model_input(k, m, codes, (m == 2 && k == 5) ? 0xFE : 0xFF);
    }
    if (k == 2) {
      check(trl_model_reg_write(2, 3, 0x0008, 1) == 0, "CTRL write");
      check(trl_model_reg_write(2, 5, 0x000C, 7) == 0x04, "second write in a crossing: WRITE_BUSY");
      trl_model_reg_read(2, 7, 0x0008, &rdata);
      check(rdata == 0, "read before the commit returns the value in force");
    }
    if (k == 3) {
      trl_model_reg_read(3, 0, 0x0008, &rdata);
      check(rdata == 1, "read after the commit");
      check(trl_model_reg_write(3, 9, 0x0014, 9) == 0, "write on phase 9");
    }
    if (k == 4) {
      check(trl_model_reg_write(4, 2, 0x0010, 1) == 0x04,
            "write while a phase-9 one is pending: WRITE_BUSY");
      trl_model_reg_read(4, 5, 0x0014, &rdata);
      check(rdata == 16, "phase-9 write not yet in force");
      check(trl_model_reg_write(4, 6, 0x0010, 2) == 0x04, "second write in a crossing");
    }
    if (k == 5) {
      trl_model_reg_read(5, 0, 0x0014, &rdata);
      check(rdata == 9, "phase-9 write in force from j + 1");
      trl_model_reg_read(5, 0, 0x0010, &rdata);
      check(rdata == 0, "the refused write changed nothing");
      trl_model_reg_read(5, 0, 0x0020, &rdata);
      check(rdata == 1, "FC_STATUS locked");
    }
    if (k == 10) {
      trl_model_reg_read(10, 0, 0x001C, &rdata);
      check(rdata == (0x4u | (0x000Cu << 16)), "ERR_CODE: first refusal since the clear");
      check(trl_model_reg_write(10, 1, 0x001C, 5) == 0, "ERR_CODE clear");
    }
    if (k == 12) {
      check(trl_model_reg_write(12, 5, 0x0104, 3) == 0x03, "ALIGN_DELAY of a released module");
      trl_model_reg_read(12, 6, 0x001C, &rdata);
      check(rdata == (0x3u | (0x0104u << 16)), "ERR_CODE code and address");
      trl_model_reg_read(12, 6, 0x0024, &rdata);
      check(rdata == 0xDu, "MOD_STATE shows module 1 released");
    }
    if (k == 20) {
      trl_model_reg_read(20, 0, 0x0208, &rdata);
      check(rdata == 1, "FRAME_ERR_CNT one missing beat");
      trl_model_reg_read(20, 1, 0x020C, &rdata);
      check(rdata == 1, "FRAME_ERR_CNT arrival without input");
      trl_model_reg_read(20, 1, 0x0200, &rdata);
      check(rdata == 0, "FRAME_ERR_CNT clean module");
      trl_model_reg_read(20, 2, 0x02C0, &rdata);
      check(rdata == 1, "FC_CODE_ERR_CNT");
      trl_model_reg_read(20, 2, 0x02C4, &rdata);
      check(rdata == 1, "FC_PHASE_ERR_CNT");
      trl_model_reg_read(20, 3, 0x02CC, &rdata);
      check(rdata == 0, "VOTER_MISMATCH_CNT");
      trl_model_reg_read(20, 3, 0x0018, &rdata);
      check(rdata == 0x7u, "ERR_STATUS REG, FC, FRAME");
      check(trl_model_reg_write(20, 4, 0x0208, 0) == 0, "counter clear");
      trl_model_reg_read(20, 6, 0x0208, &rdata);
      check(rdata == 1, "counter clear not before its commit");
    }
    if (k == 21) {
      trl_model_reg_read(21, 0, 0x0208, &rdata);
      check(rdata == 0, "counter cleared");
      check(trl_model_reg_write(21, 1, 0x0018, 0x6) == 0, "ERR_STATUS clear FC, FRAME");
    }
    if (k == 22) {
      trl_model_reg_read(22, 0, 0x0018, &rdata);
      check(rdata == 0x1u, "ERR_STATUS keeps REG");
    }
  }
}

int main(void) {
  test_crc();
  test_secded();
  test_packer_random(12);
  test_packer_random(4);
  test_packer_random(3);
  test_packer_fairness(12);
  test_packer_fairness(4);
  test_packer_fairness(3);
  test_packer_hand();
  test_arithmetic();
  test_bc_and_train();
  test_context();
  test_registers();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
