/* Self-test of the Trelleborg-AE reference model: CRC, SECDED, packer invariants and fairness,
 * arithmetic, bunch counter, registers and counters, context store operations (commit, check,
 * refusals, clear, scrub and view timing, watchdog). Last line: "N passed, N failed". */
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

/* Winners of crossing k of the 12-module saturated load with RESYNC on crossing resync_at. */
static void resync_winners(const descs_t *d, int resync_at, int crossings, int winners[][2]) {
  unsigned words[MAX_WORDS];
  int granted[MAX_MODULES];
  trl_model_pack_reset(12);
  for (int k = 0; k < crossings; k++) {
    trl_model_pack_frame(k == resync_at, 0, k, d->latents, d->present, d->header_only, d->c_flag,
                         words, granted);
    int found = 0;
    winners[k][0] = winners[k][1] = -1;
    for (int m = 0; m < 12; m++) {
      if (granted[m] == 1 && found < 2) winners[k][found++] = m;
    }
  }
}

/* RESYNC rule (Packer step 6), 12 saturated modules, share 4620, S = 27720. */
static void test_packer_resync_hand(const descs_t *d) {
  int winners[12][2];
  /* After crossing 0, D0 = D1 = -23100 and the rest 4620. RESYNC on crossing 1: s = 0 but D kept,
   * so 2 and 3 win (clearing D would give 0 and 1 again); every module then wins once in 0..5. */
  resync_winners(d, 1, 6, winners);
  int once = 1;
  int wins[12] = {0};
  for (int k = 0; k < 6; k++) {
    if (winners[k][0] >= 0) wins[winners[k][0]]++;
    if (winners[k][1] >= 0) wins[winners[k][1]]++;
  }
  for (int m = 0; m < 12; m++) once &= wins[m] == 1;
  check(winners[1][0] == 2 && winners[1][1] == 3, "packer RESYNC keeps the deficits (12 modules)");
  check(once, "packer RESYNC forgives no debt: each of 12 modules wins once in 6 crossings");
  /* After crossing 6, D6 = D7 = -23100 and the rest tie at 4620. Without RESYNC crossing 7
   * starts at s = 7 (8 and 9 win); RESYNC on crossing 7 starts the ties at 0 (0 and 1 win). */
  resync_winners(d, -1, 8, winners);
  int plain = winners[7][0] == 8 && winners[7][1] == 9;
  resync_winners(d, 7, 8, winners);
  check(plain && winners[7][0] == 0 && winners[7][1] == 1,
        "packer RESYNC makes s = 0 before the crossing is allocated (12 modules)");
}

/* Twelve saturated modules: q = 2 each crossing, two winners rotating from s (share 4620 each
 * crossing, S = 27720: after six crossings every D is 0 again, so crossing 6 restarts at s = 6). */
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
  check(ok, "packer hand case: rotation and deficits, 12 saturated modules");
  /* RESYNC: s = 0 before allocation, D kept; D8, D9 and D6, D7 are below the rest, so 0 and 1 */
  trl_model_pack_frame(1, 0, 0, d.latents, d.present, d.header_only, d.c_flag, words, granted);
  check(granted[0] == 1 && granted[1] == 1 && granted[2] == 0, "packer RESYNC restarts at 0");
  /* module 0 header: module 0, BC 0, T set; keeps latents 6..11 less one: K + 1 = 5 of 12 */
  check(words[0] == 0x0004, "packer header of a truncated packet");
  int pos = 16;
  unsigned sent = get_bits(words, &pos, 12);
  check(sent == 0xF80, "packer keeps the highest-ranked latents");
  test_packer_resync_hand(&d);
}

/* Deficit rule (steps 4 and 5), N = 4: module 0 in every partial round, the others entering it
 * in turn. Even crossings: modules 0, 1, 3 want 12 latents (P = {0, 1, 3}, p = 1, share 4);
 * odd: 0 and 2 want 12, 1 wants 11 (P = {0, 2}, p = 1, share 6); S = 12. */
static void deficit_load(int k, descs_t *d) {
  static const int even[4] = {12, 12, 0, 12};
  static const int odd[4] = {12, 11, 12, 0};
  memset(d, 0, sizeof(*d));
  for (int m = 0; m < 4; m++) {
    int count = (k % 2) ? odd[m] : even[m];
    for (int n = 0; n < NUM_LATENTS; n++) {
      d->latents[NUM_LATENTS * m + n] = 40 + n;
      d->present[NUM_LATENTS * m + n] = n < count;
    }
  }
}

/* Max-min fair share of each module in one crossing (fairness measure of the packer spec). */
static void fair_shares(const build_t *b, const descs_t *d, double *fair, int *in_p) {
  int want[MAX_MODULES];
  int used = 0;
  int want_max = 0;
  for (int m = 0; m < b->modules; m++) {
    int count = 0;
    for (int n = 0; n < NUM_LATENTS; n++) count += d->present[NUM_LATENTS * m + n];
    int length = d->header_only[m] ? 16 : 28 + 6 * count;
    want[m] = length <= b->guarantee ? 0 : count - b->keep_min;
    used += length <= b->guarantee ? length : 28 + 6 * b->keep_min;
    if (want[m] > want_max) want_max = want[m];
  }
  int q = (b->link_bits - used) / 6;
  int level = 0;
  int given = 0;
  for (int l = 0; l <= want_max; l++) {
    int sum = 0;
    for (int m = 0; m < b->modules; m++) sum += want[m] < l ? want[m] : l;
    if (sum > q) break;
    level = l;
    given = sum;
  }
  int n_p = 0;
  for (int m = 0; m < b->modules; m++) n_p += want[m] > level;
  for (int m = 0; m < b->modules; m++) {
    in_p[m] = want[m] > level;
    fair[m] = in_p[m] ? level + (double)(q - given) / n_p : want[m];
  }
}

static void test_packer_deficit(void) {
  static const int expect[8][4] = {{4, 3, 0, 3}, {3, 3, 4, 0}, {3, 3, 0, 4}, {4, 3, 3, 0},
                                   {3, 4, 0, 3}, {3, 3, 4, 0}, {4, 3, 0, 3}, {4, 3, 3, 0}};
  descs_t d;
  unsigned words[MAX_WORDS];
  int granted[MAX_MODULES];
  int ok = 1;
  trl_model_pack_reset(4);
  for (int k = 0; k < 8; k++) {
    deficit_load(k, &d);
    trl_model_pack_frame(0, 0, k, d.latents, d.present, d.header_only, d.c_flag, words, granted);
    for (int m = 0; m < 4; m++) ok &= granted[m] == expect[k][m];
  }
  check(ok, "packer deficit: largest D wins, ties in rotated order (hand case, 8 crossings)");
  /* after crossing 2 D = (2, 8, -6, -4): RESYNC makes s = 0 and keeps D, so module 1 still wins
   * (clearing D would give module 0) */
  trl_model_pack_reset(4);
  for (int k = 0; k < 3; k++) {
    deficit_load(k, &d);
    trl_model_pack_frame(0, 0, k, d.latents, d.present, d.header_only, d.c_flag, words, granted);
  }
  deficit_load(0, &d);
  trl_model_pack_frame(0, 0, 3, d.latents, d.present, d.header_only, d.c_flag, words, granted);
  int no_resync_1 = granted[1] == 4;  /* D1 = 8 is the largest */
  trl_model_pack_reset(4);
  for (int k = 0; k < 3; k++) {
    deficit_load(k, &d);
    trl_model_pack_frame(0, 0, k, d.latents, d.present, d.header_only, d.c_flag, words, granted);
  }
  deficit_load(0, &d);
  trl_model_pack_frame(1, 0, 3, d.latents, d.present, d.header_only, d.c_flag, words, granted);
  check(no_resync_1 && granted[0] == 3 && granted[1] == 4 && granted[3] == 3,
        "packer RESYNC keeps the deficits (4 modules)");
  /* fairness measure over 4096 crossings (the earlier level-bit rule gave 6,138 bits here) */
  build_t b = build_of(4);
  double dev[MAX_MODULES] = {0};
  int ever_p[MAX_MODULES] = {0};
  double fair[MAX_MODULES];
  int in_p[MAX_MODULES];
  trl_model_pack_reset(4);
  for (int k = 0; k < 4096; k++) {
    deficit_load(k, &d);
    fair_shares(&b, &d, fair, in_p);
    trl_model_pack_frame(0, 0, k, d.latents, d.present, d.header_only, d.c_flag, words, granted);
    for (int m = 0; m < 4; m++) {
      dev[m] += 6.0 * (granted[m] - fair[m]);
      ever_p[m] |= in_p[m];
    }
  }
  double lo = 1e9, hi = -1e9;
  for (int m = 0; m < 4; m++) {
    if (!ever_p[m]) continue;
    if (dev[m] < lo) lo = dev[m];
    if (dev[m] > hi) hi = dev[m];
  }
  printf("fairness N = 4, one module in every partial round: deviation spread %.0f bits over 4096 "
         "crossings\n", hi - lo);
  check(hi - lo <= 100.0, "packer deficit: deviation from the fair share within 100 bits");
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
  /* flip of row 0 word 5 (layer-2 view) on (4, 0): read at the end of (4, 0), so frame 0's view
   * shows it; written back at the end of (4, 3), later frames read it clean */
  check(header_of(3, 0) == (3u << 3), "clean bank: C clear");
  check(header_of(0, 0) == 1u && latents_are(0, 0, dark, 3),
        "single flip: C set on the one frame whose view reads it, data intact");
  check(header_of(1, 0) == (1u << 3), "single flip: written back, next frame clean");
  /* double flip of row 0 word 7 on (8, 0): frames 4.. read it (poisoned); presented in crossing
   * 8, so module 0 is quarantined from frame 8 */
  int info[4];
  trl_model_frame_info(4, 0, info);
  check(header_of(4, 0) == ((4u << 3) | 2u) && info[3] == 1 && info[0] == 0,
        "double flip: frame 4 poisoned, header only with Q");
  trl_model_frame_info(7, 0, info);
  int poisoned7 = info[3] && !info[0];
  trl_model_frame_info(8, 0, info);
  check(poisoned7 && info[0] == 1 && header_of(8, 0) == ((8u << 3) | 2u),
        "double flip: automatic quarantine from frame 8");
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

/* ------------------------------------------------------------------ I2C target events */

/* Slow control and Watchdogs: partial words and the I2C time-out (ERR_CODE, ERR_STATUS.I2C
 * without REG, the time-out also WDOG, WDOG_TRIP_CNT and WDOG_LAST 5); W1C of bit 7. */
static void test_i2c_events(void) {
  unsigned rdata = 0;
  trl_model_reset(4);
  trl_model_fc(0, 0xA5);
  for (int k = 0; k < 40; k++) drive_all(k, 4, NULL);
  trl_model_i2c_event(5, 3, 40, 0x05, 0x0044);
  trl_model_reg_read(7, 0, 0x001C, &rdata);
  check(rdata == ((0x0044u << 16) | 0x05u), "PARTIAL_STOP captured with the word's address");
  trl_model_reg_read(7, 0, 0x0018, &rdata);
  check(rdata == 0x80u && trl_model_alarm(7), "PARTIAL_STOP: ERR_STATUS.I2C, not REG");
  check(trl_model_read_care(5, 0, 0x0018) == ~0x80u, "ERR_STATUS.I2C open in the event's crossing");
  trl_model_i2c_event(8, 0, 40, 0x06, 0x0048);
  trl_model_reg_read(10, 0, 0x001C, &rdata);
  check(rdata == ((0x0044u << 16) | 0x05u), "PARTIAL_RSTART does not overwrite ERR_CODE");
  trl_model_reg_write(11, 2, 0x001C, 0);
  trl_model_reg_write(12, 2, 0x0018, 0x80);
  trl_model_reg_read(14, 0, 0x0018, &rdata);
  check(rdata == 0, "ERR_STATUS.I2C W1C");
  trl_model_i2c_event(16, 4, 64, 0x21, 0x0050);
  trl_model_reg_read(18, 0, 0x001C, &rdata);
  check(rdata == ((0x0050u << 16) | 0x21u), "I2C_TIMEOUT captured with the word's address");
  trl_model_reg_read(18, 2, 0x0018, &rdata);
  check(rdata == 0xC0u, "I2C_TIMEOUT: ERR_STATUS.I2C and WDOG, not REG");
  trl_model_reg_read(18, 4, 0x02D0, &rdata);
  check(rdata == 1, "I2C_TIMEOUT: WDOG_TRIP_CNT + 1");
  trl_model_reg_read(18, 6, 0x02D4, &rdata);
  check(rdata == 5, "I2C_TIMEOUT: WDOG_LAST 5");
  check(trl_model_read_care(17, 0, 0x02D0) == 0 && trl_model_read_care(24, 0, 0x02D0) == ~0u,
        "WDOG_TRIP_CNT open only across the trip's slack");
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
  check(trl_model_reg_write(-1, 0, 0x0080, 0x0F) == 0x09, "CTX_CMD with an undefined op");
  check(trl_model_reg_write(-1, 0, 0x0110, 1) == 0x01, "ALIGN_DELAY of module 4 in N = 4");
  trl_model_reg_read(-1, 0, 0x001C, &rdata);
  check(rdata == 0x00000002u, "ERR_CODE keeps the first refusal");
  check(trl_model_reg_read(-1, 0, 0x0090, &rdata) == 0x0A && rdata == 0, "read reserved");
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
    if (k == 4) trl_model_fc_offphase(k, 5, 0xA5);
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
    if (k == 14) {  /* ERR_CODE and ERR_STATUS.REG clears act at once */
      check(trl_model_reg_write(14, 2, 0x001C, 0) == 0 && trl_model_reg_write(14, 3, 0x0018, 1) == 0x04,
            "ERR_CODE clear, then a refused write in its crossing");
      trl_model_reg_read(14, 5, 0x001C, &rdata);
      check(rdata == (0x4u | (0x0018u << 16)), "a refusal after an ERR_CODE clear is captured");
    }
    if (k == 15) check(trl_model_reg_write(15, 9, 0x001C, 0) == 0, "ERR_CODE clear on phase 9");
    if (k == 16) {
      check(trl_model_reg_read(16, 2, 0x4001, &rdata) == 0x0A, "refused read after the phase-9 clear");
    }
    if (k == 17) {
      trl_model_reg_read(17, 0, 0x001C, &rdata);
      check(rdata == (0xAu | (0x4001u << 16)), "the refused read after a phase-9 clear is captured");
      trl_model_reg_write(17, 1, 0x0018, 1);
      trl_model_reg_read(17, 2, 0x0018, &rdata);
      check(!(rdata & 1u), "ERR_STATUS.REG clear seen by the next read");
      trl_model_reg_read(17, 3, 0x0001, &rdata);  /* REG set again for the checks below */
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

/* ------------------------------------------------------------------ context store operations */

#define A_CTRL 0x0008
#define A_ORBIT_LEN 0x000C
#define A_BCR_VALUE 0x0010
#define A_ERR_STATUS 0x0018
#define A_ERR_CODE 0x001C
#define A_MOD_STATE 0x0024
#define A_CTX_CMD 0x0080
#define A_CTX_STATUS 0x0084
#define A_STAGE_CRC 0x0088
#define A_ALIGN_DELAY(m) (0x0100 + 4 * (m))
#define A_CORR_CNT(b) (0x0240 + 4 * (b))
#define A_UNCORR_CNT(b) (0x0280 + 4 * (b))
#define A_TRAIN_DROP_CNT 0x02C8
#define A_VOTER_MISMATCH_CNT 0x02CC
#define A_WDOG_TRIP_CNT 0x02D0
#define A_WDOG_LAST 0x02D4
#define A_CTX_WIN(b, w) (0x4000 + 0x400 * (b) + 4 * (w))
#define A_STAGE_WIN(w) (0x7C00 + 4 * (w))
#define CMD(op, arg) ((unsigned)(op) | ((unsigned)(arg) << 8))
#define STAGE 1
#define COMMIT 2
#define ABORT 3
#define QUARANTINE 4
#define CLEAR 5
#define S_IDLE 0
#define S_LOADING 1
#define S_CHECKING 2
#define S_ARMED 3
#define S_SWAP 4
#define S_COPY 5
#define S_RETURN 6
#define ST_CLEAR_BUSY (1u << 9)
#define ST_CLEAR_DONE (1u << 10)
#define ST_CLEAR_FLAGS_T (ST_CLEAR_BUSY | ST_CLEAR_DONE)
#define ST_FIXED (0x7u | ST_CLEAR_FLAGS_T | 0xFF0000u) /* STATE, clear flags, RESULT */
#define ZERO_IMAGE_CRC 0xFF5EF1A9u /* zlib.crc32 of 720 zero bytes */
#define N4 4
#define STAGING 4

static int cx;            /* newest crossing given to the model */
static int cx_bcr_every;  /* a BCR every this many crossings, 0 none */
static int cx_codes1;     /* module 1 sees cell 0 = 10 in every arrival */

static void cx_drive(int x) {
  int zero[NUM_CELLS];
  int lit[NUM_CELLS];
  memset(zero, 0, sizeof(zero));
  memset(lit, 0, sizeof(lit));
  lit[0] = 10;
  for (int m = 0; m < N4; m++) trl_model_input(x, m, (m == 1 && cx_codes1) ? lit : zero, 0xFF);
}

/* Reset, registers before the lock by the caller, then cx_lock. */
static void cx_reset(void) {
  trl_model_reset(N4);
  cx_bcr_every = 0;
  cx_codes1 = 0;
  cx = -1;
}

static void cx_to(int x) {
  while (cx < x) {
    cx++;
    int code = (cx > 0 && cx_bcr_every && cx % cx_bcr_every == 0) ? 0xAA : 0xA5;
    trl_model_fc(cx, code);
    cx_drive(cx);
  }
}

static int wr(int x, int p, int addr, unsigned data) {
  cx_to(x);
  return trl_model_reg_write(x, p, addr, data);
}

static unsigned rd(int x, int p, int addr) {
  unsigned v = 0;
  cx_to(x);
  trl_model_reg_read(x, p, addr, &v);
  return v;
}

static unsigned care_of(int x, int p, int addr) {
  cx_to(x + 2);  /* the model given time past the response */
  return trl_model_read_care(x, p, addr);
}

static int st_state(unsigned v) { return (int)(v & 7u); }
static int st_result(unsigned v) { return (int)((v >> 16) & 0xFFu); }

static void frame_info_at(int t, int m, int *info) {
  cx_to(t + 6);
  trl_model_frame_info(t, m, info);
}

/* A commit of the zero image to module m: STAGE at x, STAGE_CRC at x + 2, COMMIT at x + 3
 * (step x + 3, ARMED at step x + 5). */
static void zero_commit(int x, int m) {
  wr(x, 1, A_CTX_CMD, CMD(STAGE, m));
  wr(x + 2, 1, A_STAGE_CRC, ZERO_IMAGE_CRC);
  wr(x + 3, 1, A_CTX_CMD, CMD(COMMIT, m));
}

/* One range-check case: zero image with word = value, correct CRC; returns 0 for a pass
 * (ARMED, then aborted) or the failure code. Ten crossings from *x. */
static int range_case(int *x, int word, unsigned value) {
  int k = *x;
  unsigned image[IMAGE_WORDS];
  memset(image, 0, sizeof(image));
  image[word] = value;
  wr(k, 1, A_CTX_CMD, CMD(STAGE, 0));
  wr(k + 2, 1, A_STAGE_WIN(word), value);
  wr(k + 3, 1, A_STAGE_CRC, trl_model_image_crc(image));
  wr(k + 4, 1, A_CTX_CMD, CMD(COMMIT, 0));
  unsigned v = rd(k + 8, 5, A_CTX_STATUS);
  *x = k + 10;
  if (st_state(v) == S_ARMED) {
    wr(k + 8, 6, A_CTX_CMD, CMD(ABORT, 0));
    return 0;
  }
  return st_state(v) == S_LOADING ? st_result(v) : -1;
}

static void test_ctx_crc(void) {
  unsigned image[IMAGE_WORDS];
  memset(image, 0, sizeof(image));
  check(trl_model_image_crc(image) == ZERO_IMAGE_CRC, "image CRC: zero image (zlib)");
  image[0] = 1;
  check(trl_model_image_crc(image) == 0xB62A3F2Du, "image CRC: word 0 = 1 (zlib)");
  memset(image, 0, sizeof(image));
  image[179] = 0x80000000u;
  check(trl_model_image_crc(image) == 0x12E67289u, "image CRC: MSB of word 179 (zlib)");
  memset(image, 0, sizeof(image));
  image[18 * 3 + 5] = 0x12345678u;
  image[17] = 0xBEEFu;
  check(trl_model_image_crc(image) == 0xAC0671DEu, "image CRC: two words, little-endian (zlib)");
}

/* Check results, CRC and range boundaries, refusal codes. */
static void test_ctx_check(void) {
  unsigned v;
  cx_reset();
  check(trl_model_write_settled(-1, 0, A_CTX_CMD, CMD(STAGE, 0)) == 1 &&
            trl_model_reg_write(-1, 0, A_CTX_CMD, CMD(STAGE, 0)) == 0x09 &&
            trl_model_write_settled(-1, 0, A_STAGE_WIN(0), 1) == 1 &&
            trl_model_reg_write(-1, 0, A_STAGE_WIN(0), 1) == 0x08 &&
            trl_model_reg_write(-1, 0, A_STAGE_CRC, 1) == 0x08 &&
            trl_model_write_settled(-1, 0, A_CTRL, 1) == 1,
        "no context write accepted before the lock: CMD_REFUSED, STAGE_CLOSED");
  trl_model_reg_write(-1, 0, A_ERR_CODE, 0);
  trl_model_reg_write(-1, 0, A_ERR_STATUS, 1);
  cx_to(0);
  check(rd(1, 0, A_CTX_STATUS) == 0 && rd(1, 1, A_ERR_STATUS) == 0,
        "refused before the lock: nothing staged, refusal cleared");
  /* CRC never written */
  wr(2, 1, A_CTX_CMD, CMD(STAGE, 0));
  wr(4, 1, A_CTX_CMD, CMD(COMMIT, 0));
  /* COMMIT requested in crossing 4: step 4 at the end of (5, 0), an event of crossing 5 */
  check(st_state(rd(4, 4, A_CTX_STATUS)) == S_LOADING &&
            trl_model_read_care(4, 4, A_CTX_STATUS) == 0xFFFFFFFFu,
        "CTX_STATUS exact before the step's crossing");
  v = rd(5, 4, A_CTX_STATUS);
  check((trl_model_read_care(5, 4, A_CTX_STATUS) & 3u) == 0, "CTX_STATUS open in the step's crossing");
  v = rd(6, 4, A_CTX_STATUS);
  check(st_state(v) == S_CHECKING && ((v >> 4) & 0xFu) == 0 && !((v >> 8) & 1u) &&
            trl_model_read_care(6, 4, A_CTX_STATUS) == 0xFFFFFFFFu,
        "COMMIT: CHECKING from step k, CRC_WRITTEN 0, exact a crossing later");
  cx_to(7);
  check(trl_model_write_settled(7, 0, A_CTX_CMD, CMD(ABORT, 0)) == 0 &&
            trl_model_write_settled(7, 0, A_CTX_CMD, CMD(QUARANTINE, 1)) == 1,
        "phase 0 after a failing check: ABORT from CHECKING or from LOADING, open");
  cx_to(8);
  check((trl_model_read_care(7, 3, A_CTX_STATUS) & 3u) == 0,
        "CTX_STATUS in the crossing of the result step open");
  v = rd(8, 3, A_CTX_STATUS);
  check(st_state(v) == S_LOADING && st_result(v) == 0x11, "CHECK_CRC when STAGE_CRC not written");
  check(rd(8, 4, A_ERR_CODE) == (0x11u | (0x0080u << 16)), "ERR_CODE: CHECK_CRC at 0x0080");
  check((rd(8, 5, A_ERR_STATUS) >> 5) & 1u, "ERR_STATUS.COMMIT");
  /* wrong CRC, then the right one */
  wr(9, 1, A_STAGE_CRC, 0x12345678u);
  check(rd(9, 8, A_STAGE_CRC) == 0 && rd(9, 9, A_STAGE_CRC) == 0x12345678u,
        "STAGE_CRC in force by the register rule: old on phase 8, new on phase 9");
  v = rd(10, 0, A_CTX_STATUS);
  check(((v >> 8) & 1u) && rd(10, 1, A_STAGE_CRC) == 0x12345678u, "STAGE_CRC sets CRC_WRITTEN");
  wr(10, 2, A_CTX_CMD, CMD(COMMIT, 0));
  check(st_result(rd(14, 0, A_CTX_STATUS)) == 0x11, "CHECK_CRC on a CRC mismatch");
  wr(14, 1, A_ERR_CODE, 0);
  wr(15, 1, A_ERR_STATUS, 1u << 5);
  wr(16, 1, A_STAGE_CRC, ZERO_IMAGE_CRC);
  wr(17, 1, A_CTX_CMD, CMD(COMMIT, 0));
  check(wr(18, 2, A_ALIGN_DELAY(0), 3) == 0x03, "ALIGN_DELAY refused during CHECKING of m");
  check(wr(19, 2, A_ALIGN_DELAY(1), 3) == 0, "ALIGN_DELAY of another quarantined module");
  check(st_state(rd(21, 0, A_CTX_STATUS)) == S_ARMED, "zero image with its zlib CRC: ARMED");
  check(wr(21, 2, A_ALIGN_DELAY(0), 3) == 0x03, "ALIGN_DELAY refused while ARMED");
  wr(22, 2, A_CTX_CMD, CMD(ABORT, 0));
  v = rd(24, 0, A_CTX_STATUS);
  check(st_state(v) == S_LOADING && st_result(v) == 0x13, "ABORT from ARMED: LOADING, ABORT_CMD");
  check(rd(24, 1, A_ERR_CODE) == (0x03u | (0x0100u << 16)) && !((rd(24, 2, A_ERR_STATUS) >> 5) & 1u),
        "ABORT_CMD sets neither ERR_CODE nor ERR_STATUS.COMMIT");
  check(wr(24, 3, A_ALIGN_DELAY(0), 5) == 0, "ALIGN_DELAY again in LOADING");
  /* uncorrectable staging word in the check pass (rows read in crossing k + 1) */
  wr(25, 1, A_CTX_CMD, CMD(COMMIT, 0));
  cx_to(26);
  trl_model_bank_flip_at(26, 0, STAGING, 18 * 5 + 3, 0x3ULL);
  v = rd(28, 5, A_CTX_STATUS);
  check(st_state(v) == S_LOADING && st_result(v) == 0x10, "CHECK_UNCORR beats a right CRC");
  check(rd(28, 6, A_UNCORR_CNT(STAGING)) == 1, "UNCORR_CNT of staging");
  check(rd(29, 0, A_STAGE_WIN(18 * 5 + 3)) == 0x3u, "window: data as stored where uncorrectable");

  /* range check boundaries, through full commits */
  int x = 30;
  static const struct {
    int word;
    unsigned value;
    int fails;
    const char *what;
  } cases[] = {
      {0, 0x21u, 0, "weight -31"},
      {0, 0x1Fu << 18, 0, "weight 31, slot 3"},
      {0, 0x20u << 6, 1, "weight -32"},
      {18 * 2 + 7, 0x20u << 24, 1, "layer-2 weight -32, slot 4"},
      {0, 1u << 24, 1, "slot 4 of word 0"},
      {18 * 9, 1u, 1, "row 9 word 0"},
      {18 * 4 + 5, 1u << 30, 1, "bit 30 of a weight word"},
      {17, 0x3FFFu, 0, "bias 16383"},
      {17, 0xC000u, 0, "bias -16384"},
      {17, 0x4000u, 1, "bias 16384"},
      {18 * 7 + 17, 0xBFFFu << 16, 1, "bias -16385 (upper half)"},
      {18 * 8 + 17, 0xFFu, 0, "SHIFT_L1 and SHIFT_L2 15"},
      {18 * 8 + 17, 0x100u, 1, "bit 8 of parameter word 8"},
      {18 * 9 + 17, 0x3Fu, 0, "THRESHOLD 63"},
      {18 * 9 + 17, 0x40u, 1, "bit 6 of parameter word 9"},
      {18 * 7 + 16, 1u << 6, 0, "lane 76 at row 7"},
      {18 * 8 + 16, 1u << 6, 1, "lane 76 at row 8"},
      {18 * 9 + 16, 1u << 6, 1, "lane 76 at row 9"},
      {18 * 0 + 16, 1u << 12, 1, "lane 77 at row 0"},
      {18 * 5 + 16, 1u << 24, 1, "lane 79 at row 5"},
      {18 * 9 + 16, 0x1Fu, 0, "lane 75 at row 9"},
  };
  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    char what[96];
    int code = range_case(&x, cases[i].word, cases[i].value);
    sprintf(what, "range check: %s %s", cases[i].what, cases[i].fails ? "fails" : "passes");
    check(code == (cases[i].fails ? 0x12 : 0), what);
  }

  /* refusals, in LOADING with target 0 */
  wr(x, 1, A_ERR_CODE, 0);
  x += 2;
  check(wr(x, 1, A_CTX_CMD, CMD(COMMIT, 1)) == 0x09, "COMMIT of another module refused");
  check(wr(x, 2, A_CTX_CMD, CMD(STAGE, 4)) == 0x09, "STAGE m = N refused");
  check(wr(x, 3, A_CTX_CMD, CMD(CLEAR, 5)) == 0x09, "CLEAR b > N refused");
  check(wr(x, 4, A_CTX_CMD, 0) == 0x09 && wr(x, 5, A_CTX_CMD, 6) == 0x09,
        "CTX_CMD ops 0 and 6 refused");
  check(rd(x, 6, A_ERR_CODE) == (0x09u | (0x0080u << 16)), "ERR_CODE: CMD_REFUSED at 0x0080");
  check(wr(x, 7, A_CTX_WIN(1, 3), 1) == 0x07, "CTX_WIN write: BANK_ACTIVE");
  check(wr(x, 8, A_CTX_WIN(1, 180), 1) == 0x01 && wr(x, 8, A_CTX_WIN(4, 0), 1) == 0x01 &&
            wr(x, 8, A_STAGE_WIN(180), 1) == 0x01,
        "window word 180 and bank N reserved");
  check(wr(x, 9, A_CTX_STATUS, 1) == 0x02 && wr(x, 9, A_WDOG_LAST, 1) == 0x02,
        "CTX_STATUS, WDOG_LAST read-only");
  unsigned rdata = 5;
  check(trl_model_reg_read(x, 9, A_CTX_CMD, &rdata) == 0 && rdata == 0, "CTX_CMD reads 0");
  x++;
  check(wr(x, 1, A_STAGE_WIN(7), 0x55u) == 0, "STAGE_WIN in LOADING");
  check(wr(x, 3, A_CTX_WIN(1, 3), 1) == 0x04, "WRITE_BUSY before BANK_ACTIVE");
  check(rd(x + 2, 0, A_STAGE_WIN(7)) == 0x55u, "STAGE_WIN read back");
  x += 2;
  trl_model_module_state(x, 2, 0, 0);
  check(wr(x, 4, A_CTX_CMD, CMD(CLEAR, 2)) == 0x09, "CLEAR of an active module refused");
  x++;
  wr(x, 1, A_CTX_CMD, CMD(ABORT, 0));
  check(st_state(rd(x + 1, 2, A_CTX_STATUS)) == S_IDLE, "ABORT from LOADING: IDLE");
  x += 2;
  check(wr(x, 1, A_CTX_CMD, CMD(ABORT, 0)) == 0x09, "ABORT in IDLE refused");
  check(wr(x, 2, A_CTX_CMD, CMD(COMMIT, 0)) == 0x09, "COMMIT in IDLE refused");
  check(wr(x, 3, A_STAGE_WIN(0), 1) == 0x08 && wr(x, 4, A_STAGE_CRC, 1) == 0x08,
        "staging writes outside LOADING: STAGE_CLOSED");
  check(wr(x, 5, A_CTX_CMD, CMD(STAGE, 3)) == 0, "STAGE in IDLE");
  /* step x: row r zeroed at the end of (x+1, r), CLEAR_BUSY 0 from (x+2, 0) */
  cx_to(x + 1);
  check(trl_model_write_settled(x + 1, 0, A_STAGE_WIN(0), 1) == 1 &&
            trl_model_write_settled(x + 1, 0, A_CTX_CMD, CMD(COMMIT, 3)) == 1 &&
            trl_model_write_settled(x + 1, 0, A_CTX_CMD, CMD(QUARANTINE, 2)) == 1,
        "phase 0 after the STAGE step: checked with the command applied");
  check(wr(x + 1, 3, A_STAGE_WIN(0), 1) == 0x08, "STAGE_WIN while staging is zeroed");
  check(wr(x + 1, 4, A_CTX_CMD, CMD(COMMIT, 3)) == 0x09, "COMMIT while staging is zeroed");
  unsigned zeroing = rd(x + 1, 5, A_CTX_STATUS);
  check(trl_model_write_settled(x + 1, 9, A_STAGE_WIN(0), 1) == 1 &&
            trl_model_write_settled(x + 2, 0, A_STAGE_WIN(0), 1) == 1,
        "write_settled around the zeroing after STAGE: busy to (x+1, 9), free from (x+2, 0)");
  check(wr(x + 2, 0, A_STAGE_WIN(0), 1) == 0, "STAGE_WIN from (s+2, 0)");
  check((zeroing & ST_CLEAR_BUSY) && (care_of(x + 1, 5, A_CTX_STATUS) & ST_CLEAR_BUSY) &&
            !(care_of(x + 1, 0, A_CTX_STATUS) & ST_CLEAR_BUSY) &&
            !(care_of(x + 1, 9, A_CTX_STATUS) & ST_CLEAR_BUSY) &&
            (care_of(x + 2, 0, A_CTX_STATUS) & ST_CLEAR_BUSY),
        "CLEAR_BUSY fixed from the cycle after the step, 0 from (s+2, 0); open on the edges' cycles");
  check((rd(x + 3, 5, A_CTX_STATUS) & 0xFFFFu) == (1u | (3u << 4)),
        "STAGE m: LOADING, TARGET m, CRC_WRITTEN 0, no clear");
  x += 4;
  wr(x, 1, A_STAGE_CRC, 0);
  wr(x + 1, 1, A_CTX_CMD, CMD(COMMIT, 3));
  x += 3;
  check(wr(x, 1, A_CTX_CMD, CMD(STAGE, 1)) == 0x09 && wr(x, 2, A_STAGE_WIN(0), 1) == 0x08 &&
            wr(x, 3, A_STAGE_CRC, 1) == 0x08 && wr(x, 4, A_CTX_CMD, CMD(CLEAR, 4)) == 0x09 &&
            wr(x, 5, A_CTX_CMD, CMD(CLEAR, 3)) == 0x09 && wr(x, 6, A_CTX_CMD, CMD(COMMIT, 3)) == 0x09,
        "refusals in CHECKING");
}

/* A whole commit of a real context; SWAP crossing against BC; release; copy; IDLE. */
static void test_ctx_commit(void) {
  net_t net;
  unsigned image[IMAGE_WORDS];
  int info[4];
  small_net(&net);
  build_image(&net, image);
  cx_reset();
  cx_codes1 = 1;
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 20);
  cx_to(0);
  wr(2, 3, A_CTX_CMD, CMD(STAGE, 1));
  cx_to(3);
  check(trl_model_write_settled(3, 0, A_STAGE_WIN(0), 3) == 1,
        "a write on phase 0 after a command's step: settled, the command applied");
  int x = 4;
  for (int w = 0; w < IMAGE_WORDS; w++) {
    if (!image[w]) continue;
    wr(x++, 1, A_STAGE_WIN(w), image[w]);
  }
  wr(x++, 1, A_STAGE_CRC, trl_model_image_crc(image));
  int k = x;
  wr(k, 2, A_CTX_CMD, CMD(COMMIT, 1));
  int j = ((k + 3 + 19) / 20) * 20;  /* first orbit boundary at or after k + 3 */
  cx_to(k + 1);
  check(trl_model_write_settled(k + 1, 0, A_ALIGN_DELAY(1), 2) == 1 &&
            wr(k + 1, 0, A_ALIGN_DELAY(1), 2) == 0x03,
        "ALIGN_DELAY[m] on phase 0 after COMMIT m: ALIGN_ACTIVE");
  wr(k + 1, 1, A_ERR_CODE, 0);
  unsigned v_checking = rd(k + 2, 5, A_CTX_STATUS);
  wr(k + 2, 6, A_ERR_STATUS, 1);
  cx_to(k + 3);
  check(trl_model_write_settled(k + 3, 0, A_CTX_CMD, CMD(ABORT, 0)) == 1 &&
            trl_model_write_settled(k + 3, 0, A_CTX_CMD, CMD(COMMIT, 1)) == 1,
        "phase 0 after a passing check: ABORT and COMMIT answered alike either way");
  check(st_state(v_checking) == S_CHECKING && st_state(rd(k + 4, 5, A_CTX_STATUS)) == S_ARMED,
        "commit of a real image: CHECKING, then ARMED at step k + 2");
  int m = -1;
  check(rd(j, 5, A_CTX_STATUS) == (S_ARMED | (1u << 4) | (1u << 8)) &&
            trl_model_last_swap(&m) == -1,
        "ARMED until the orbit boundary");
  /* the steps after SWAP, by the commit timing table; reads in time order, masks at the end */
  cx_to(j + 1);
  check((rd(j + 1, 3, A_MOD_STATE) & 0x20002u) == 0x20000u, "SWAP: released, staging select");
  check(trl_model_last_swap(&m) == j && m == 1, "SWAP at the first orbit boundary j >= k + 3");
  static const struct {
    int dx, p, state, busy;
  } seq[] = {{2, 5, S_SWAP, 0},   {3, 9, S_SWAP, 0},   {5, 0, S_COPY, 0},  {5, 9, S_COPY, 0},
             {7, 0, S_RETURN, 0}, {9, 1, S_RETURN, 1}, {9, 8, S_RETURN, 1}};
  enum { SEQ_N = sizeof(seq) / sizeof(seq[0]) };
  unsigned seq_v[SEQ_N];
  int row5 = 18 * 5 + 3;  /* m's row 5: copied at the end of (j+4, 8) */
  int si = 0;
  seq_v[si] = rd(j + seq[si].dx, seq[si].p, A_CTX_STATUS);
  si++;
  unsigned win_before = rd(j + 3, 2, A_CTX_WIN(1, 0));  /* row 0 copied at the end of (j+4, 3) */
  trl_model_bank_flip_at(j + 3, 5, 1, row5, 1ULL << 7);  /* written back at the end of (j+3, 8) */
  seq_v[si] = rd(j + seq[si].dx, seq[si].p, A_CTX_STATUS);
  si++;
  trl_model_bank_flip_at(j + 4, 5, 1, row5, 1ULL << 7);  /* write-back due with the copy row */
  unsigned copy_open = rd(j + 4, 5, A_CTX_STATUS);
  unsigned win_after = rd(j + 4, 6, A_CTX_WIN(1, 0));
  for (; si < 4; si++) seq_v[si] = rd(j + seq[si].dx, seq[si].p, A_CTX_STATUS);
  unsigned sel_copy = rd(j + 5, 9, A_MOD_STATE);
  int stage_in_copy = trl_model_write_settled(j + 5, 9, A_CTX_CMD, CMD(STAGE, 0));
  unsigned sel_return = rd(j + 6, 0, A_MOD_STATE);
  for (; si < SEQ_N; si++) seq_v[si] = rd(j + seq[si].dx, seq[si].p, A_CTX_STATUS);
  int stage_idle0 = trl_model_write_settled(j + 10, 0, A_CTX_CMD, CMD(STAGE, 0));
  int stage_idle1 = trl_model_write_settled(j + 10, 1, A_CTX_CMD, CMD(STAGE, 0));
  unsigned idle_busy = rd(j + 10, 1, A_CTX_STATUS);
  unsigned idle = rd(j + 11, 1, A_CTX_STATUS);
  unsigned corr_m = rd(j + 11, 2, A_CORR_CNT(1));
  unsigned row5_v = rd(j + 11, 3, A_CTX_WIN(1, row5));
  int seq_ok = 1;
  for (si = 0; si < SEQ_N; si++) {
    unsigned care = care_of(j + seq[si].dx, seq[si].p, A_CTX_STATUS);
    if (st_state(seq_v[si]) != seq[si].state || ((seq_v[si] >> 4) & 0xFu) != 1u ||
        !!(seq_v[si] & ST_CLEAR_BUSY) != seq[si].busy || care != ~(1u << 8)) {
      seq_ok = 0;
    }
  }
  check(seq_ok, "SWAP; COPY from j + 3; RETURN from j + 5; zeroing busy from j + 8, exact");
  check(st_state(copy_open) == S_COPY &&
            (care_of(j + 4, 5, A_CTX_STATUS) & (S_SWAP ^ S_COPY)) == 0 &&
            (care_of(j + 6, 5, A_CTX_STATUS) & (S_COPY ^ S_RETURN)) == 0 &&
            !(care_of(j + 9, 0, A_CTX_STATUS) & ST_CLEAR_BUSY),
        "state open in the crossing of its step, CLEAR_BUSY on the cycle of its edge");
  check(win_before == 0 && care_of(j + 3, 2, A_CTX_WIN(1, 0)) == 0xFFFFFFFFu &&
            win_after == image[0] && care_of(j + 4, 6, A_CTX_WIN(1, 0)) == 0xFFFFFFFFu,
        "copy: staging row 0 presented (j+4, 2), in m's bank from the end of (j+4, 3)");
  check((sel_copy & 0x20000u) && !(sel_return & 0x20000u) &&
            care_of(j + 6, 0, A_MOD_STATE) == 0xFFFFFFFFu,
        "MOD_STATE: own select from step j + 5");
  check(stage_in_copy == 1 && stage_idle0 == 0 && stage_idle1 == 1,
        "STAGE: refused in COPY; open on the IDLE step's cycle; settled after");
  check(!(idle_busy & ST_CLEAR_BUSY) && (care_of(j + 10, 1, A_CTX_STATUS) & ST_CLEAR_BUSY) &&
            !(care_of(j + 10, 1, A_CTX_STATUS) & (S_RETURN ^ S_IDLE)),
        "last zero row at the end of (j+9, 9): CLEAR_BUSY 0 after it, IDLE at step j + 9");
  check((idle & care_of(j + 11, 1, A_CTX_STATUS)) == (0x01u << 16) &&
            care_of(j + 11, 1, A_CTX_STATUS) == ~(1u << 8),
        "IDLE at step j + 9: RESULT COMMITTED, TARGET 0 (CRC_WRITTEN left open)");
  check(corr_m == 1 && care_of(j + 11, 2, A_CORR_CNT(1)) == 0xFFFFFFFFu && row5_v == image[row5],
        "m's write-backs off while the copy writes its bank; the copy overwrites the flip");
  frame_info_at(j - 1, 1, info);
  int before = info[1] == 1 && info[0] == 1;
  frame_info_at(j, 1, info);
  check(before && info[1] == STAGING && info[0] == 0, "frame j reads staging, frame j - 1 its own");
  static const int lit[3] = {8, 9, 2};
  static const int off[3] = {0, 0, 0};
  check(latents_are(j, 1, lit, 3) && latents_are(j - 1, 1, off, 3),
        "the new context from frame j on");
  frame_info_at(j + 4, 1, info);
  int staging4 = info[1] == STAGING;
  frame_info_at(j + 5, 1, info);
  check(staging4 && info[1] == 1 && info[0] == 0 && latents_are(j + 5, 1, lit, 3),
        "frames j .. j + 4 read staging, frame j + 5 the copy in its own bank");
  cx_to(j + 20);
  check(latents_are(j + 14, 1, lit, 3), "own bank holds the copy after RETURN");
  check(rd(j + 20, 1, A_CTX_WIN(1, 0)) == image[0] && rd(j + 20, 2, A_CTX_WIN(1, 18 * 2 + 17)) ==
                                                           image[18 * 2 + 17],
        "CTX_WIN shows the copy");
  check(rd(j + 20, 3, A_STAGE_WIN(0)) == 0, "staging zeroed before RETURN ends");
  check((rd(j + 20, 4, A_MOD_STATE) & 0x20002u) == 0 &&
            (trl_model_read_care(j + 20, 4, A_MOD_STATE) & 0x20000u),
        "MOD_STATE: released, own select");
  check(rd(j + 20, 5, A_ERR_STATUS) == 0, "a clean commit raises nothing");
}

/* SWAP crossing against BC, blocking by ABORT / QUARANTINE, ABORT_UNCORR, POISON_SWAPPED. */
static void test_ctx_swap(void) {
  int m = -1;
  int info[4];
  unsigned v;
  /* COMMIT at step 7 with ORBIT_LEN 10: BC(10) = 0 = k + 3: SWAP at 10 */
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 10);
  cx_to(0);
  zero_commit(4, 2);
  cx_to(12);
  check(trl_model_last_swap(&m) == 10 && m == 2, "SWAP at k + 3 when BC(k + 3) = 0");
  /* COMMIT at step 8: BC(10) = 0 is k + 2: no SWAP there, next boundary 20 */
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 10);
  cx_to(0);
  zero_commit(5, 2);
  cx_to(12);
  check(trl_model_last_swap(&m) == -1, "no SWAP at k + 2");
  cx_to(22);
  check(trl_model_last_swap(&m) == 20, "SWAP at the next boundary");
  check(trl_model_write_settled(21, 0, A_CTX_CMD, CMD(ABORT, 0)) == 0,
        "ABORT on phase 0 right after the SWAP step: open");
  check(trl_model_write_settled(21, 0, A_CTX_CMD, CMD(QUARANTINE, 2)) == 0 &&
            trl_model_write_settled(21, 0, A_CTX_CMD, CMD(QUARANTINE, 1)) == 1 &&
            trl_model_write_settled(21, 1, A_CTX_CMD, CMD(ABORT, 0)) == 1,
        "QUARANTINE of the target on the SWAP step's cycle open; others settled");
  /* ABORT accepted at (19, 9), in force from 20: SWAP at 20 blocked, LOADING at step 20 */
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 10);
  cx_to(0);
  zero_commit(5, 2);
  check(wr(19, 9, A_CTX_CMD, CMD(ABORT, 0)) == 0, "ABORT while ARMED");
  v = rd(22, 0, A_CTX_STATUS);
  check(trl_model_last_swap(&m) == -1 && st_state(v) == S_LOADING && st_result(v) == 0x13,
        "ABORT blocks the SWAP at its boundary");
  /* QUARANTINE of the target, module released: blocked, ABORT_QUAR, quarantined from frame 21 */
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 10);
  trl_model_module_state(0, 2, 0, 0);
  cx_to(0);
  zero_commit(5, 2);
  wr(19, 9, A_CTX_CMD, CMD(QUARANTINE, 2));
  v = rd(22, 0, A_CTX_STATUS);
  check(trl_model_last_swap(&m) == -1 && st_state(v) == S_LOADING && st_result(v) == 0x14,
        "QUARANTINE of the target blocks the SWAP: ABORT_QUAR");
  check(rd(22, 1, A_ERR_CODE) == (0x14u | (0x0080u << 16)) && ((rd(22, 2, A_ERR_STATUS) >> 5) & 1u),
        "ABORT_QUAR: ERR_CODE, ERR_STATUS.COMMIT");
  frame_info_at(19, 2, info);
  int q19 = info[0];
  frame_info_at(20, 2, info);
  check(!q19 && info[0] == 1, "QUARANTINE in force from 20: frames from 20 quarantined");
  /* ABORT_UNCORR: uncorrectable staging word presented in crossing 17 while ARMED */
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 10);
  cx_to(0);
  zero_commit(5, 2);
  cx_to(17);
  trl_model_bank_flip_at(17, 0, STAGING, 18 * 1 + 0, 0x5ULL);
  v = rd(19, 0, A_CTX_STATUS);
  cx_to(22);
  check(trl_model_last_swap(&m) == -1 && st_state(v) == S_LOADING && st_result(v) == 0x15 &&
            rd(22, 1, A_ERR_CODE) == (0x15u | (0x0080u << 16)),
        "ABORT_UNCORR while ARMED, no SWAP");
  /* POISON_SWAPPED: after SWAP at 20, staging row 4 word 2 uncorrectable from (21, 0) */
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 10);
  cx_to(0);
  zero_commit(5, 2);
  cx_to(21);
  trl_model_bank_flip_at(21, 0, STAGING, 18 * 4 + 2, 0x3ULL);
  frame_info_at(20, 2, info);
  int f20 = info[0] == 0 && info[3] == 1 && info[1] == STAGING;
  frame_info_at(21, 2, info);
  check(f20 && info[0] == 1, "POISON_SWAPPED: frame 20 poisoned, module quarantined from 21");
  v = rd(40, 0, A_CTX_STATUS);
  check(st_state(v) == S_IDLE && st_result(v) == 0x16 &&
            rd(40, 1, A_ERR_CODE) == (0x16u | (0x0080u << 16)),
        "POISON_SWAPPED: commit runs to IDLE with RESULT 0x16");
  check(rd(40, 2, A_UNCORR_CNT(STAGING)) == 1 && rd(40, 3, A_UNCORR_CNT(2)) == 1 &&
            (rd(40, 4, A_MOD_STATE) & 4u),
        "copy keeps the raw uncorrectable word: counted in both banks, module stays quarantined");
  /* staging row 5 uncorrectable before the copy presents it (24, 7): copied raw into m's bank */
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 10);
  cx_to(0);
  zero_commit(5, 2);
  cx_to(24);
  trl_model_bank_flip_at(24, 0, STAGING, 18 * 5 + 2, 0x3ULL);
  frame_info_at(23, 2, info);
  int f23 = info[0] == 0 && info[3] == 1 && info[1] == STAGING;
  frame_info_at(24, 2, info);
  check(f23 && info[0] == 1, "uncorrectable staging word in COPY: m quarantined from frame 24");
  v = rd(32, 0, A_CTX_STATUS);
  check(st_state(v) == S_IDLE && st_result(v) == 0x16 && rd(32, 1, A_UNCORR_CNT(2)) == 1 &&
            care_of(32, 1, A_UNCORR_CNT(2)) == 0xFFFFFFFFu,
        "POISON_SWAPPED; the copy holds the raw word (UNCORR_CNT of m)");
  /* staging row 3 uncorrectable in RETURN (presented (26, 5)): m reads its own clean bank */
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 10);
  cx_to(0);
  zero_commit(5, 2);
  cx_to(26);
  trl_model_bank_flip_at(26, 0, STAGING, 18 * 3 + 1, 0x3ULL);
  frame_info_at(26, 2, info);
  int f26 = info[0] == 0 && info[3] == 0 && info[1] == 2;
  v = rd(32, 0, A_CTX_STATUS);
  check(f26 && st_state(v) == S_IDLE && st_result(v) == 0x16 &&
            rd(32, 1, A_ERR_CODE) == (0x16u | (0x0080u << 16)) && !(rd(32, 2, A_MOD_STATE) & 4u) &&
            rd(32, 3, A_UNCORR_CNT(2)) == 0 && rd(32, 4, A_UNCORR_CNT(STAGING)) == 1 &&
            rd(32, 5, A_STAGE_WIN(18 * 3 + 1)) == 0,
        "uncorrectable staging word in RETURN: POISON_SWAPPED, m not quarantined, staging zeroed");
}

/* CLEAR of staging and of a module bank: row r at the end of (s+1, r), a module clear from the
 * first step s >= its step with s >= u + 4; write-backs off while busy. */
static void test_ctx_clear(void) {
  unsigned image[IMAGE_WORDS];
  for (int w = 0; w < IMAGE_WORDS; w++) image[w] = 0x01010101u * (unsigned)(w + 1);
  cx_reset();
  trl_model_bank_load(STAGING, image);
  trl_model_bank_load(2, image);
  trl_model_module_state(0, 2, 0, 0);
  trl_model_module_state(0, 3, 0, 0);
  cx_to(0);
  check(rd(3, 0, A_STAGE_WIN(5)) == image[5] && rd(3, 1, A_CTX_WIN(2, 179)) == image[179],
        "windows read the banks");
  wr(4, 2, A_CTX_CMD, CMD(CLEAR, STAGING));  /* step 4: rows at the ends of (5, 0)..(5, 9) */
  check(wr(5, 3, A_CTX_CMD, CMD(STAGE, 0)) == 0x09, "STAGE while a clear runs refused");
  unsigned busy5 = rd(5, 5, A_CTX_STATUS);
  unsigned end59 = rd(5, 9, A_CTX_STATUS);
  unsigned v = rd(6, 0, A_CTX_STATUS);
  check(v == (ST_CLEAR_DONE | (4u << 12)) && care_of(6, 0, A_CTX_STATUS) == 0xFFFFFFFFu &&
            rd(6, 1, A_STAGE_WIN(5)) == 0 && rd(6, 2, A_STAGE_WIN(179)) == 0,
        "CLEAR staging: zero, CLEAR_DONE 1 and CLEAR_BUSY 0 from (s+2, 0), CLEAR_BANK N");
  check(busy5 == (ST_CLEAR_BUSY | (4u << 12)) && (care_of(5, 5, A_CTX_STATUS) & ST_CLEAR_FLAGS_T) &&
            (end59 & ST_CLEAR_BUSY) && !(care_of(5, 9, A_CTX_STATUS) & ST_CLEAR_FLAGS_T) &&
            !(care_of(5, 0, A_CTX_STATUS) & ST_CLEAR_BUSY),
        "CLEAR_BUSY 1, CLEAR_DONE 0 fixed from the step's next cycle; open on the edges' cycles");
  check(wr(7, 1, A_CTX_CMD, CMD(CLEAR, 2)) == 0x09, "CLEAR of an active module refused");
  /* QUARANTINE 2 at step 8 (u = 7), CLEAR 2 at step 9: s = 11, rows at the ends of (12, 0..9) */
  wr(8, 1, A_CTX_CMD, CMD(QUARANTINE, 2));
  wr(9, 1, A_CTX_CMD, CMD(CLEAR, 2));
  unsigned win_wait = rd(11, 0, A_CTX_WIN(2, 0));
  unsigned win_row0 = rd(12, 4, A_CTX_WIN(2, 0));
  unsigned busy12 = rd(12, 5, A_CTX_STATUS);
  unsigned done13 = rd(13, 0, A_CTX_STATUS);
  unsigned win_row9 = rd(13, 3, A_CTX_WIN(2, 179));
  check(win_wait == image[0] && care_of(11, 0, A_CTX_WIN(2, 0)) == 0xFFFFFFFFu &&
            win_row0 == 0 && care_of(12, 4, A_CTX_WIN(2, 0)) == 0xFFFFFFFFu &&
            win_row9 == 0 && care_of(13, 3, A_CTX_WIN(2, 179)) == 0xFFFFFFFFu,
        "module clear from s = u + 4: row 0 zero from the end of (s+1, 0), row 9 at (s+1, 9)");
  check(busy12 == (ST_CLEAR_BUSY | (2u << 12)) && care_of(12, 5, A_CTX_STATUS) == 0xFFFFFFFFu &&
            done13 == (ST_CLEAR_DONE | (2u << 12)) && care_of(13, 0, A_CTX_STATUS) == 0xFFFFFFFFu,
        "module clear: CLEAR_BUSY while it waits and runs, CLEAR_DONE from (s+2, 0)");
  /* long quarantined: s = its step 15, CLEAR_DONE from (17, 0) */
  wr(15, 1, A_CTX_CMD, CMD(CLEAR, 2));
  unsigned busy16 = rd(16, 8, A_CTX_STATUS);
  unsigned done17 = rd(17, 0, A_CTX_STATUS);
  check((busy16 & ST_CLEAR_FLAGS_T) == ST_CLEAR_BUSY && (done17 & ST_CLEAR_FLAGS_T) == ST_CLEAR_DONE &&
            care_of(17, 0, A_CTX_STATUS) == 0xFFFFFFFFu,
        "module clear of a bank no frame in flight reads: from its step");
  int info[4];
  frame_info_at(7, 2, info);
  check(info[0] == 0, "frames before the QUARANTINE step run on");
  /* module 3: QUARANTINE at step 20 (u = 19), CLEAR at step 21: waits to s = 23; a single flip
   * whose write-back falls in the wait leaves CORR_CNT[3] and the word open */
  wr(20, 1, A_CTX_CMD, CMD(QUARANTINE, 3));
  wr(21, 1, A_CTX_CMD, CMD(CLEAR, 3));
  cx_to(22);
  trl_model_bank_flip_at(22, 0, 3, 18 * 4 + 2, 1ULL << 4);  /* write-back due (22, 7) */
  unsigned done25 = rd(25, 1, A_CTX_STATUS);
  check(care_of(23, 0, A_CTX_WIN(3, 18 * 4 + 2)) == 0 && care_of(25, 0, A_CORR_CNT(3)) == 0 &&
            (done25 & ST_CLEAR_FLAGS_T) == ST_CLEAR_DONE && rd(25, 5, A_CTX_WIN(3, 18 * 4 + 2)) == 0 &&
            care_of(25, 5, A_CTX_WIN(3, 18 * 4 + 2)) == 0xFFFFFFFFu,
        "write-backs during a module clear's wait: the word and CORR_CNT open until rewritten");
  /* flips into a bank while its clear runs (step 30, rows at the ends of (31, 0..9)): exact */
  wr(30, 1, A_CTX_CMD, CMD(CLEAR, 2));
  cx_to(31);
  trl_model_bank_flip_at(31, 5, 2, 18 * 0 + 3, 1ULL << 4);  /* row 0 already zero: written back */
  trl_model_bank_flip_at(31, 5, 2, 18 * 8 + 3, 1ULL << 4);  /* row 8 zeroed at its read edge */
  trl_model_bank_flip_at(31, 2, 2, 18 * 3 + 1, 0x3ULL << 4);  /* row 3 zeroed at its read edge */
  trl_model_bank_flip_at(31, 5, 1, 18 * 3 + 2, 1ULL << 4);  /* bank 1: no clear */
  cx_to(36);
  check(rd(36, 0, A_CORR_CNT(2)) == 1 && care_of(36, 0, A_CORR_CNT(2)) == 0xFFFFFFFFu &&
            rd(36, 1, A_UNCORR_CNT(2)) == 0 && care_of(36, 1, A_UNCORR_CNT(2)) == 0xFFFFFFFFu &&
            rd(36, 2, A_CTX_WIN(2, 18 * 8 + 3)) == 0 && rd(36, 3, A_CTX_WIN(2, 3)) == 0,
        "flips during a clear's rows: one write-back after it ends, the rest zeroed, exact");
  check(rd(36, 4, A_CORR_CNT(1)) == 1 && care_of(36, 4, A_CORR_CNT(1)) == 0xFFFFFFFFu,
        "a flip into another bank stays exact");
  wr(41, 1, A_CORR_CNT(3), 0);
  cx_to(43);
  check(care_of(43, 0, A_CORR_CNT(3)) == 0xFFFFFFFFu && rd(43, 0, A_CORR_CNT(3)) == 0,
        "the count exact again after its clear");
}

/* Scrub and view timing of single flips; write-backs blocked by writes. */
static void test_ctx_scrub(void) {
  static const struct {
    int x, p, row, word, bit, frame, frame_l2;  /* frame_l2: the layer-2 view's frame, or -1 */
  } flips[] = {
      {10, 0, 3, 0, 5, 8, -1},     /* layer-1 word, read (10, 3) */
      {20, 5, 3, 0, 5, 19, -1},    /* after the read: next crossing */
      {30, 3, 3, 0, 5, 28, -1},    /* during the read cycle: seen */
      {40, 4, 3, 0, 5, 39, -1},    /* a cycle later: next crossing */
      {50, 0, 5, 2, 7, 47, -1},    /* layer-2 word, row >= 3 */
      {60, 0, 1, 2, 7, 56, -1},    /* layer-2 word, row <= 2 */
      {70, 9, 8, 17, 0, 69, 68},   /* parameter word 8: both views, so two frames */
      {80, 2, 2, 17, 9, 76, -1},   /* parameter word 2: layer-2 view */
      {90, 0, 9, 0, 1, 88, -1},    /* row 9 word 0 */
      {100, 0, 0, 17, 3, 98, -1},  /* parameter word 0: layer-1 view */
      {110, 0, 6, 10, 35, 107, -1} /* check bit, layer-2 word */
  };
  int n_flips = (int)(sizeof(flips) / sizeof(flips[0]));
  cx_reset();
  trl_model_reg_write(-1, 0, A_CTRL, 1);
  for (int m = 0; m < N4; m++) trl_model_module_state(0, m, 0, 0);
  cx_to(0);
  for (int i = 0; i < n_flips; i++) {
    cx_to(flips[i].x);
    trl_model_bank_flip_at(flips[i].x, flips[i].p, 0, 18 * flips[i].row + flips[i].word,
                           1ULL << flips[i].bit);
  }
  cx_to(130);
  for (int i = 0; i < n_flips; i++) {
    char what[96];
    int ok = 1;
    for (int t = flips[i].frame - 3; t <= flips[i].frame + 3; t++) {
      int expect = t == flips[i].frame || t == flips[i].frame_l2;
      if ((int)(header_of(t, 0) & 1u) != expect) ok = 0;
    }
    sprintf(what, "flip (%d, %d) row %d word %d: C on frame %d (and %d) only", flips[i].x,
            flips[i].p, flips[i].row, flips[i].word, flips[i].frame, flips[i].frame_l2);
    check(ok, what);
  }
  check(rd(130, 0, A_CORR_CNT(0)) == (unsigned)n_flips && rd(130, 1, A_CORR_CNT(1)) == 0,
        "CORR_CNT: one write-back per flip");
  check(rd(130, 2, A_ERR_STATUS) == 0, "single flips raise nothing");
  check(wr(130, 3, A_CORR_CNT(0), 0) == 0 && rd(131, 0, A_CORR_CNT(0)) == 0, "CORR_CNT clear");
  cx_to(132);
  trl_model_bank_flip_at(132, 0, 0, 18 * 4 + 2, 1ULL << 1);
  trl_model_bank_flip_at(132, 0, 0, 18 * 4 + 5, 1ULL << 9);
  check(rd(134, 0, A_CORR_CNT(0)) == 1 && care_of(134, 0, A_CORR_CNT(0)) == 0xFFFFFFFFu,
        "CORR_CNT: two corrected words of one row, one row write-back, one count");

  /* double flips: poison from the first frame that reads it, quarantine from the crossing of
   * its presentation; one count per row */
  cx_to(140);
  trl_model_bank_flip_at(140, 0, 1, 18 * 5 + 3, 0x3ULL);  /* presented (140, 7) */
  cx_to(150);
  trl_model_bank_flip_at(150, 0, 2, 18 * 8 + 0, 0x3ULL);  /* presented (151, 0) */
  cx_to(155);
  trl_model_bank_flip_at(155, 0, 1, 18 * 5 + 4, 0x6ULL);  /* same row */
  trl_model_bank_flip_at(155, 1, 1, 18 * 6 + 4, 0x6ULL);  /* another row */
  trl_model_bank_flip_at(155, 2, STAGING, 18 * 6 + 4, 0x6ULL);  /* no frame selects staging */
  check(!(rd(140, 5, A_MOD_STATE) & 2u) && (rd(141, 0, A_MOD_STATE) & 2u),
        "MOD_STATE shows the automatic quarantine from step 140");
  int info[4];
  int ok = 1;
  for (int t = 135; t <= 142; t++) {
    frame_info_at(t, 1, info);
    int poison = t >= 137;
    int quar = t >= 140;
    if (info[3] != poison || info[0] != quar) ok = 0;
    frame_info_at(t, 0, info);
    if (info[0]) ok = 0;
  }
  check(ok, "uncorrectable layer-2 word: poison from frame 137, quarantine from 140, bank 1 only");
  ok = 1;
  for (int t = 146; t <= 152; t++) {
    frame_info_at(t, 2, info);
    if (info[3] != (t >= 148) || info[0] != (t >= 151)) ok = 0;
  }
  check(ok, "uncorrectable row 8 word 0: poison from frame 148, quarantine from 151");
  check(rd(160, 0, A_UNCORR_CNT(1)) == 2 && rd(160, 1, A_UNCORR_CNT(2)) == 1 &&
            rd(160, 2, A_UNCORR_CNT(STAGING)) == 1,
        "UNCORR_CNT once per row until the row is written");
  check(((rd(160, 3, A_ERR_STATUS) >> 4) & 1u) && !(rd(160, 4, A_MOD_STATE) & 9u),
        "ERR_STATUS.UNCORR; modules 0, 3 untouched by staging");

  /* write-backs in staging: blocked by the zeroing after STAGE, skipped if rewritten */
  cx_reset();
  cx_to(0);
  wr(10, 1, A_CTX_CMD, CMD(STAGE, 0));  /* step 10, zeroing at the ends of (11, 0..9) */
  trl_model_bank_flip_at(11, 0, STAGING, 18 * 7 + 4, 1ULL << 3);  /* wb due (12, 0) */
  check(rd(13, 0, A_CORR_CNT(STAGING)) == 0,
        "write-back blocked by the zeroing, then the word rewritten: no count");
  cx_to(14);
  trl_model_bank_flip_at(14, 0, STAGING, 18 * 7 + 4, 1ULL << 3);  /* wb at (15, 0) */
  check(rd(16, 0, A_CORR_CNT(STAGING)) == 1, "staging write-back counted");
  wr(17, 1, A_STAGE_WIN(18 * 9 + 2), 0xABCu);  /* stored at the end of (18, 0) */
  cx_to(17);
  trl_model_bank_flip_at(17, 9, STAGING, 18 * 9 + 2, 1ULL << 20);  /* read (17, 9), wb (18, 2) */
  check(rd(20, 0, A_CORR_CNT(STAGING)) == 1 && rd(20, 1, A_STAGE_WIN(18 * 9 + 2)) == 0xABCu,
        "word written since its read: no write-back");

  /* a backdoor load is no write (Test access): the write-back of a read before it wins */
  static unsigned img[180];
  for (int w = 0; w < 180; w++) img[w] = 0x100u + (unsigned)w;
  cx_to(22);
  trl_model_bank_flip_at(22, 4, STAGING, 18 * 4 + 6, 1ULL << 2);  /* read (22, 4), wb (22, 7) */
  trl_model_bank_load_at(22, 6, STAGING, img);
  check(rd(23, 5, A_STAGE_WIN(18 * 4 + 6)) == 0 &&
            rd(23, 6, A_STAGE_WIN(18 * 4 + 5)) == 0x100u + 77u,
        "load before a pending write-back: the old word written over it");
  cx_to(24);
  trl_model_bank_flip_at(24, 4, STAGING, 18 * 4 + 7, 1ULL << 2);  /* wb (24, 7) */
  trl_model_bank_load_at(24, 8, STAGING, img);
  check(rd(26, 2, A_STAGE_WIN(18 * 4 + 7)) == 0x100u + 79u && rd(26, 3, A_CORR_CNT(STAGING)) == 3,
        "load after the write-back: the loaded word stays");
}

/* ARMED watchdog: BCR keeps BC off 0. */
static void test_ctx_watchdog(void) {
  unsigned v;
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 20);
  trl_model_reg_write(-1, 0, A_BCR_VALUE, 5);
  cx_bcr_every = 10;
  cx_to(0);
  zero_commit(2, 1);  /* COMMIT step 5, ARMED at step 7 */
  check(st_state(rd(42, 0, A_CTX_STATUS)) == S_ARMED, "ARMED while BC never reaches 0");
  v = rd(46, 0, A_CTX_STATUS);
  check(st_state(v) == S_LOADING && st_result(v) == 0x20, "watchdog after ORBIT_LEN + 16 ARMED");
  check((trl_model_read_care(44, 0, A_CTX_STATUS) & 7u) == 0 &&
            trl_model_read_care(46, 0, A_CTX_STATUS) == 0xFFFFFFFFu,
        "watchdog trip step open by one either side");
  check(rd(46, 1, A_ERR_CODE) == (0x20u | (0x02D4u << 16)) && rd(46, 2, A_WDOG_LAST) == 1 &&
            rd(46, 3, A_WDOG_TRIP_CNT) == 1,
        "watchdog: ERR_CODE 0x20 at 0x02D4, WDOG_LAST 1, WDOG_TRIP_CNT 1");
  v = rd(46, 4, A_ERR_STATUS);
  check(((v >> 6) & 1u) && !((v >> 5) & 1u), "watchdog sets ERR_STATUS.WDOG only");
  check(trl_model_alarm(46), "alarm on a watchdog trip");
}

/* Commit state forced by backdoor: no progress, the watchdog of the state trips it. */
static void test_ctx_force(void) {
  unsigned v;
  int info[4];
  int m = -1;
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 20);
  trl_model_module_state(0, 1, 0, 0);
  cx_to(0);
  wr(2, 1, A_CTX_CMD, CMD(STAGE, 1));
  /* CHECKING forced during (6, 4): first step 6, trips at step 9 (CHECKING 4) */
  cx_to(6);
  trl_model_commit_force(6, 4, S_CHECKING);
  check(trl_model_write_settled(6, 5, A_CTX_CMD, CMD(ABORT, 0)) == 0 &&
            trl_model_write_settled(6, 6, A_CTX_CMD, CMD(ABORT, 0)) == 1,
        "forced state: context writes open on the cycle after the force");
  unsigned v7 = rd(7, 5, A_CTX_STATUS);
  unsigned v8 = rd(8, 5, A_CTX_STATUS);
  v = rd(12, 5, A_CTX_STATUS);
  check(v7 == (S_CHECKING | (1u << 4)) && care_of(7, 5, A_CTX_STATUS) == 0xFFFFFFFFu &&
            st_state(v8) == S_CHECKING && care_of(8, 5, A_CTX_STATUS) == 0xFFFFFFFFu,
        "forced CHECKING holds: no check runs");
  check(st_state(v) == S_LOADING && st_result(v) == 0x20 && care_of(12, 5, A_CTX_STATUS) == 0xFFFFFFFFu &&
            !(care_of(10, 5, A_CTX_STATUS) & 1u) && st_state(trl_model_ctx_status_at(8)) == S_CHECKING &&
            st_state(trl_model_ctx_status_at(9)) == S_LOADING,
        "forced CHECKING: watchdog at the 4th step that sees it, LOADING, RESULT WATCHDOG");
  v = rd(12, 9, A_ERR_STATUS);
  check(rd(12, 6, A_ERR_CODE) == (0x20u | (0x02D4u << 16)) && rd(12, 7, A_WDOG_LAST) == 1 &&
            rd(12, 8, A_WDOG_TRIP_CNT) == 1 && ((v >> 6) & 1u) && !((v >> 5) & 1u),
        "forced CHECKING trip: ERR_CODE, WDOG_LAST 1, WDOG_TRIP_CNT, ERR_STATUS.WDOG");
  /* ARMED forced during (14, 4): no SWAP at BC 0, trips at step 13 + ORBIT_LEN + 16 = 49 */
  cx_to(14);
  trl_model_commit_force(14, 4, S_ARMED);
  v = rd(41, 5, A_CTX_STATUS);
  check(st_state(v) == S_ARMED && trl_model_last_swap(&m) == -1, "forced ARMED: no SWAP at BC 0");
  v = rd(52, 5, A_CTX_STATUS);
  check(st_state(v) == S_LOADING && st_result(v) == 0x20 && rd(52, 6, A_WDOG_TRIP_CNT) == 2 &&
            st_state(trl_model_ctx_status_at(48)) == S_ARMED &&
            st_state(trl_model_ctx_status_at(49)) == S_LOADING,
        "forced ARMED: watchdog at ORBIT_LEN + 16 steps");
  /* SWAP forced during (55, 4): target 1 released; trips at step 78 to IDLE, 1 quarantined */
  cx_to(55);
  trl_model_commit_force(55, 4, S_SWAP);
  v = rd(60, 5, A_CTX_STATUS);
  check(v == (S_SWAP | (1u << 4) | (0x20u << 16)) && !(rd(60, 6, A_MOD_STATE) & 0x20002u),
        "forced SWAP: target, select and module state untouched");
  v = rd(82, 5, A_CTX_STATUS);
  unsigned care = care_of(82, 5, A_CTX_STATUS);
  check(st_state(v) == S_IDLE && !(care & (0xFFu << 16)) && (rd(82, 6, A_MOD_STATE) & 2u) &&
            care_of(82, 6, A_MOD_STATE) == 0xFFFFFFFFu && rd(82, 7, A_WDOG_TRIP_CNT) == 3,
        "forced SWAP: watchdog after 24 steps, IDLE, target quarantined, RESULT left open");
  frame_info_at(77, 1, info);
  int q77 = info[0];
  frame_info_at(79, 1, info);
  check(!q77 && info[0] == 1 && info[1] == 1, "forced SWAP trip: target quarantined from frame 78");
  /* the encoding that is no state, forced during (85, 4): trips at step 108 */
  cx_to(85);
  trl_model_commit_force(85, 4, 7);
  v = rd(90, 5, A_CTX_STATUS);
  check((v & 7u) == 7u && !(care_of(90, 5, A_CTX_STATUS) & 7u), "forced non-state: STATE open");
  v = rd(112, 5, A_CTX_STATUS);
  check(st_state(v) == S_IDLE && (care_of(112, 5, A_CTX_STATUS) & 7u) == 7u &&
            rd(112, 6, A_WDOG_TRIP_CNT) == 4,
        "forced non-state: watched like SWAP..RETURN");
  /* ABORT accepted in a forced CHECKING: LOADING, ABORT_CMD, no trip */
  cx_to(115);
  trl_model_commit_force(115, 4, S_CHECKING);
  check(wr(116, 3, A_CTX_CMD, CMD(ABORT, 0)) == 0, "ABORT in a forced CHECKING accepted");
  v = rd(125, 5, A_CTX_STATUS);
  check(st_state(v) == S_LOADING && st_result(v) == 0x13 && rd(125, 6, A_WDOG_TRIP_CNT) == 4,
        "ABORT leaves the forced state: ABORT_CMD, no watchdog");
  check(rd(125, 7, A_VOTER_MISMATCH_CNT) == 5 && ((rd(125, 8, A_ERR_STATUS) >> 3) & 1u),
        "five forced states: five voter mismatch cycles, ERR_STATUS.VOTER");
}

/* Training counter forced by backdoor (Test access): the watchdog ends the window after
 * TRAIN_LEN + 1 crossings (Watchdogs, id 3). TRAIN_LEN 4; LINK_RESET at 10 with the counter
 * forced to 200 at (12, 3), at 40 unforced, at 50 forced to 0 at (51, 5). */
static int tw_x;
static void tw_to(int x) {
  while (tw_x < x) {
    tw_x++;
    trl_model_fc(tw_x, (tw_x == 10 || tw_x == 40 || tw_x == 50) ? 0x55 : 0xA5);
    drive_all(tw_x, 4, NULL);
    if (tw_x == 12) trl_model_train_force(12, 3, 200);
    if (tw_x == 51) trl_model_train_force(51, 5, 0);
  }
}

static unsigned tw_rd(int x, int p, int addr) {
  unsigned v = 0;
  tw_to(x);
  trl_model_reg_read(x, p, addr, &v);
  return v;
}

static unsigned tw_care(int x, int p, int addr) {
  tw_to(x + 2);
  return trl_model_read_care(x, p, addr);
}

static int tw_trains(int from, int to) {  /* bit i: frame from + i is a training frame */
  unsigned words[MAX_WORDS];
  int bits = 0;
  tw_to(to + 6);
  for (int k = from; k <= to; k++) bits |= trl_model_frame(k, words) << (k - from);
  return bits;
}

static void test_train_watchdog(void) {
  trl_model_reset(4);
  tw_x = -1;
  trl_model_reg_write(-1, 0, 0x0014, 4);
  check(tw_rd(13, 5, 0x02D0) == 0 && tw_rd(13, 6, 0x02D4) == 0, "forced training: no trip before the bound");
  check(tw_trains(9, 16) == 0x3E, "forced training: frames 10..14 (TRAIN_LEN + 1), off from 15");
  check(tw_care(16, 5, 0x02D0) == 0 && tw_care(16, 6, 0x02D4) == 0 && tw_care(16, 7, 0x001C) == 0 &&
            !(tw_care(16, 8, 0x0018) & (1u << 6)),
        "training watchdog: trip crossing open for the counts, ERR_CODE and ERR_STATUS.WDOG");
  unsigned v = tw_rd(21, 4, 0x0018);
  check(tw_rd(21, 0, 0x02D4) == 3 && tw_rd(21, 1, 0x02D0) == 1 &&
            tw_rd(21, 2, 0x001C) == (0x20u | (0x02D4u << 16)) && v == ((1u << 6) | (1u << 3)) &&
            trl_model_alarm(21) && tw_care(21, 0, 0x02D4) == 0xFFFFFFFFu &&
            tw_care(21, 2, 0x001C) == 0xFFFFFFFFu,
        "training watchdog: WDOG_LAST 3, WDOG_TRIP_CNT 1, ERR_CODE 0x20 at 0x02D4, ERR_STATUS.WDOG and VOTER");
  check(tw_rd(21, 5, 0x02CC) == 1 && tw_care(21, 5, 0x02CC) == 0xFFFFFFFFu,
        "training counter forced: one voter mismatch cycle");
  check(tw_rd(25, 0, 0x02C8) == 5 && tw_care(25, 0, 0x02C8) == 0xFFFFFFFFu,
        "training watchdog: TRAIN_DROP_CNT counts the TRAIN_LEN + 1 frames, exact");
  check(trl_model_reg_write(25, 3, 0x02C8, 0) == 0 && tw_rd(27, 0, 0x02C8) == 0 &&
            tw_care(27, 0, 0x02C8) == 0xFFFFFFFFu,
        "training watchdog: TRAIN_DROP_CNT exact after its clear");
  check(tw_trains(39, 45) == 0x1E && tw_trains(49, 53) == 0x06,
        "unforced window: TRAIN_LEN frames; counter forced to 0 ends the window");
  check(tw_rd(60, 0, 0x02D0) == 1 && tw_rd(60, 1, 0x02C8) == 6 && tw_care(60, 1, 0x02C8) == 0xFFFFFFFFu,
        "no trip without a force; TRAIN_DROP_CNT counts both later windows");
  check(tw_rd(60, 2, 0x02CC) == 2, "training counter forced to 0: a voter mismatch as well");
}

/* TRAIN_LEN written inside a window (Fast commands, LINK_RESET; Watchdogs, id 3): the window's
 * start sets its length and its watchdog bound. TRAIN_LEN 8, LINK_RESET at 10, TRAIN_LEN 2 in
 * force from 12; LINK_RESET at 30; TRAIN_LEN 3, LINK_RESET at 40, TRAIN_LEN 12 in force from 41
 * and the counter forced to 200 at (41, 3). */
static int tl_x;
static void tl_to(int x) {
  while (tl_x < x) {
    tl_x++;
    trl_model_fc(tl_x, (tl_x == 10 || tl_x == 30 || tl_x == 40) ? 0x55 : 0xA5);
    drive_all(tl_x, 4, NULL);
    if (tl_x == 12) trl_model_reg_write(12, 4, 0x0014, 2);
    if (tl_x == 35) trl_model_reg_write(35, 2, 0x0014, 3);
    if (tl_x == 41) {
      trl_model_reg_write(41, 2, 0x0014, 12);
      trl_model_train_force(41, 3, 200);
    }
  }
}

static unsigned tl_rd(int x, int p, int addr) {
  unsigned v = 0;
  tl_to(x);
  trl_model_reg_read(x, p, addr, &v);
  return v;
}

static int tl_trains(int from, int to) {
  unsigned words[MAX_WORDS];
  int bits = 0;
  tl_to(to + 6);
  for (int k = from; k <= to; k++) bits |= trl_model_frame(k, words) << (k - from);
  return bits;
}

static void test_train_len_write(void) {
  trl_model_reset(4);
  tl_x = -1;
  trl_model_reg_write(-1, 0, 0x0014, 8);
  check(tl_trains(9, 19) == 0x1FE && tl_rd(26, 0, 0x02D0) == 0,
        "TRAIN_LEN 8 lowered to 2 inside the window: 8 frames, no watchdog trip");
  check(tl_trains(29, 33) == 0x06, "the next LINK_RESET takes the written TRAIN_LEN 2");
  check(tl_trains(39, 46) == 0x1E,
        "TRAIN_LEN 3 raised to 12 inside a forced window: the bound of the start, frames 40..43");
  unsigned care = 0;
  unsigned v = tl_rd(52, 0, 0x02D0);
  trl_model_reg_read(52, 1, 0x02D4, &care);
  check(v == 1 && care == 3, "the forced window's trip: WDOG_TRIP_CNT 1, WDOG_LAST 3");
  v = tl_rd(52, 2, 0x02C8);
  tl_to(54);
  check(v == 14 && trl_model_read_care(52, 2, 0x02C8) == 0xFFFFFFFFu,
        "TRAIN_DROP_CNT 8 + 2 + 4, exact");
}

/* Copies differing (Registers, VOTER_MISMATCH_CNT): one count per cycle, whichever units. */
static void test_voter_count(void) {
  unsigned v;
  unsigned status;
  trl_model_reset(4);
  tl_x = -1;
  tl_to(4);
  tl_to(5);
  trl_model_voter_mismatch(5, 3);
  trl_model_voter_mismatch(5, 3);
  trl_model_voter_mismatch(5, 4);
  tl_to(6);
  trl_model_voter_mismatch(6, 1);
  tl_to(8);
  check(trl_model_read_care(6, 2, 0x02CC) == 0 && (trl_model_read_care(6, 3, 0x0018) & 0x8u) == 0,
        "voter mismatches: count and ERR_STATUS.VOTER open in the next crossing");
  v = tl_rd(9, 0, 0x02CC);
  trl_model_reg_read(9, 1, 0x0018, &status);
  tl_to(11);
  check(v == 3 && status == 0x8u && trl_model_read_care(9, 0, 0x02CC) == 0xFFFFFFFFu,
        "voter mismatches in cycles 53, 53, 54, 61: VOTER_MISMATCH_CNT 3, ERR_STATUS.VOTER");
  trl_model_reg_write(11, 2, 0x02CC, 0);
  check(tl_rd(13, 0, 0x02CC) == 0, "VOTER_MISMATCH_CNT cleared");
}

/* RETURN's staging zeroing held by a module clear: start and IDLE steps left open. */
static void test_ctx_held(void) {
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, 10);
  cx_to(0);
  zero_commit(5, 2);  /* SWAP at 20 */
  check(wr(28, 2, A_CTX_CMD, CMD(CLEAR, 3)) == 0, "CLEAR of a quarantined module during RETURN");
  unsigned v = rd(30, 5, A_CTX_STATUS);
  check(st_state(v) == S_RETURN && !(care_of(30, 5, A_CTX_STATUS) & (ST_CLEAR_BUSY | 7u)) &&
            care_of(30, 6, A_STAGE_WIN(0)) == 0 &&
            trl_model_write_settled(30, 7, A_CTX_CMD, CMD(STAGE, 0)) == 0,
        "held zeroing: state, CLEAR_BUSY, staging words and STAGE open");
  v = rd(36, 5, A_CTX_STATUS);
  check(st_state(v) == S_IDLE && st_result(v) == 0x01 && care_of(36, 5, A_CTX_STATUS) == ~(1u << 8) &&
            rd(36, 6, A_STAGE_WIN(0)) == 0 && trl_model_write_settled(36, 7, A_CTX_CMD, CMD(STAGE, 0)) == 1,
        "held zeroing: IDLE and COMMITTED once the engine is free, exact after");
}

/* ------------------------------------------------------------------ phase restart */

#define A_FC_STATUS 0x0020
#define A_FRAME_ERR_CNT(m) (0x0200 + 4 * (m))
#define RESTART_XING 30

/* Every latent 25 in every module: all four overloaded, two quanta a crossing, so D moves in
 * every frame; module 1's latent 0 also follows cell 0 (cx_codes1). */
static void busy_net(net_t *net) {
  memset(net, 0, sizeof(*net));
  net->w1[0][0] = 3;
  net->bias[0] = 5;
  net->shift_l1 = 1;
  net->w2[0][0] = 2;
  for (int n = 0; n < NUM_LATENTS; n++) net->bias[4 + n] = 100;
  net->shift_l2 = 2;
  net->threshold = 1;
}

/* Lock, ALIGN_DELAY[1] = 2, all released, LINK_RESET at 28 (training through the force), then
 * the phase forced on (RESTART_XING, phase) with module 2 missing beat beat_missing there. */
static void restart_run(int phase, int beat_missing, int *d_kept) {
  net_t net;
  unsigned image[IMAGE_WORDS];
  busy_net(&net);
  build_image(&net, image);
  cx_reset();
  cx_codes1 = 1;
  for (int b = 0; b < N4; b++) trl_model_bank_load(b, image);
  trl_model_reg_write(-1, 0, A_ALIGN_DELAY(1), 2);
  for (int m = 0; m < N4; m++) trl_model_module_state(0, m, 0, 0);
  cx_to(28);
  trl_model_fc(28, 0x55);
  cx_to(RESTART_XING);
  int zero[NUM_CELLS];
  memset(zero, 0, sizeof(zero));
  trl_model_input(RESTART_XING, 2, zero, 0xFF & ~(1 << beat_missing));
  trl_model_deficits(RESTART_XING - (phase > 6 ? 5 : 6), d_kept);
  trl_model_phase_restart(RESTART_XING, phase);
  cx = -1;
}

/* Commit of image to module m with ORBIT_LEN orbit: STAGE at (1, 1), image and STAGE_CRC at 3,
 * COMMIT at (4, 2): step 4, ARMED at step 6. */
static void restart_commit(const unsigned *image, int m, unsigned orbit) {
  cx_reset();
  trl_model_reg_write(-1, 0, A_ORBIT_LEN, orbit);
  cx_to(0);
  wr(1, 1, A_CTX_CMD, CMD(STAGE, m));
  cx_to(3);
  trl_model_bank_load(STAGING, image);
  wr(3, 2, A_STAGE_CRC, trl_model_image_crc(image));
  wr(4, 2, A_CTX_CMD, CMD(COMMIT, m));
}

/* Phase restarts inside the commit and clear FSMs (Timing, Phase restart, cut work). */
static void test_phase_restart_ctx(void) {
  net_t net;
  unsigned image[IMAGE_WORDS];
  int m = -1;
  small_net(&net);
  build_image(&net, image);
  /* CHECKING: step 4, pass (5, 2)..(6, 1), forced on (5, 5): the pass again (0, 2)..(1, 1),
   * result at step 1 (the second step made after the COMMIT); BC(8) = 0 with ORBIT_LEN 8, so
   * SWAP at step 8 */
  restart_commit(image, 1, 8);
  cx_to(5);
  trl_model_phase_restart(5, 5);
  cx = -1;
  check(st_state(rd(1, 5, A_CTX_STATUS)) == S_CHECKING && care_of(1, 5, A_CTX_STATUS) == ~0u &&
            st_state(rd(3, 5, A_CTX_STATUS)) == S_ARMED && care_of(3, 5, A_CTX_STATUS) == ~0u,
        "phase restart in CHECKING: the pass again in crossing 0, result at step 1");
  cx_to(9);
  check(trl_model_last_swap(&m) == -1,
        "phase restart in CHECKING: BC(8) = 0 is no boundary before a BCR (no SWAP)");
  /* forced on (6, 5), after the pass: its result on the lost step 6 comes at step 0 */
  restart_commit(image, 1, 8);
  cx_to(6);
  trl_model_phase_restart(6, 5);
  cx = -1;
  check(st_state(rd(0, 5, A_CTX_STATUS)) == S_CHECKING && st_state(rd(2, 5, A_CTX_STATUS)) == S_ARMED &&
            care_of(2, 5, A_CTX_STATUS) == ~0u,
        "phase restart in CHECKING after the pass: the result at step 0");
  /* a failing check across the restart: CRC against a changed image, CHECK_CRC at step 2 */
  restart_commit(image, 1, 8);
  cx_to(5);
  trl_model_bank_flip_at(5, 0, STAGING, 3, 1ULL << 2);  /* corrected: the CRC still passes */
  trl_model_phase_restart(5, 8);
  cx = -1;
  check(st_state(rd(3, 5, A_CTX_STATUS)) == S_ARMED, "phase restart in CHECKING: a corrected word passes");
  /* COPY: SWAP at 10 (ORBIT_LEN 10), COPY at step 13, rows presented (14, 1)..(15, 0), forced
   * on (14, 4) (step 14 lost): the copy again (0, 1)..(1, 0), RETURN at step 1, IDLE at step 5 */
  restart_commit(image, 2, 10);
  cx_to(14);
  check(trl_model_last_swap(&m) == 10 && m == 2, "phase restart in COPY: SWAP at 10");
  trl_model_phase_restart(14, 4);
  cx = -1;
  unsigned v1 = rd(1, 5, A_CTX_STATUS);
  unsigned w0 = rd(1, 6, A_CTX_WIN(2, 53));
  unsigned w179 = rd(1, 7, A_CTX_WIN(2, 179));
  unsigned v3 = rd(3, 5, A_CTX_STATUS);
  unsigned v7 = rd(7, 5, A_CTX_STATUS);
  check(st_state(v1) == S_COPY && (care_of(1, 5, A_CTX_STATUS) & ST_FIXED) == ST_FIXED &&
            st_state(v3) == S_RETURN && w0 == image[53] && w179 == image[179] &&
            care_of(1, 6, A_CTX_WIN(2, 53)) == ~0u,
        "phase restart in COPY: the copy again in crossing 0, RETURN at step 1");
  check(st_state(v7) == S_IDLE && st_result(v7) == 1 && rd(7, 6, A_STAGE_WIN(0)) == 0 &&
            (care_of(7, 5, A_CTX_STATUS) & ST_FIXED) == ST_FIXED,
        "phase restart in COPY: IDLE at step 5, COMMITTED, staging zero");
  /* RETURN: zeroing at step 18, rows (19, r), forced on (19, 6): rows again in crossing 0, IDLE
   * at step 0 */
  restart_commit(image, 2, 10);
  cx_to(19);
  trl_model_phase_restart(19, 6);
  cx = -1;
  unsigned r0 = rd(0, 5, A_CTX_STATUS);
  unsigned r2 = rd(2, 5, A_CTX_STATUS);
  unsigned s0 = rd(2, 6, A_STAGE_WIN(0));
  unsigned s179 = rd(2, 7, A_STAGE_WIN(179));
  unsigned b71 = rd(2, 8, A_CTX_WIN(2, 71));
  check(st_state(r0) == S_RETURN && (r0 & ST_CLEAR_BUSY) &&
            (care_of(0, 5, A_CTX_STATUS) & ST_FIXED) == ST_FIXED && st_state(r2) == S_IDLE &&
            st_result(r2) == 1 && !(r2 & ST_CLEAR_BUSY) &&
            (care_of(2, 5, A_CTX_STATUS) & ST_FIXED) == ST_FIXED && s0 == 0 && s179 == 0 &&
            b71 == image[71],
        "phase restart in RETURN's zeroing: rows again in crossing 0, IDLE at step 0");
  /* SWAP at 10, forced on (12, 3) (step 12 lost): the steps go on, COPY at step 1 of the new
   * lock (the third step after the SWAP), RETURN at step 3 */
  restart_commit(image, 2, 10);
  cx_to(12);
  trl_model_phase_restart(12, 3);
  cx = -1;
  check(st_state(rd(1, 5, A_CTX_STATUS)) == S_SWAP && st_state(rd(3, 5, A_CTX_STATUS)) == S_COPY &&
            st_state(rd(5, 5, A_CTX_STATUS)) == S_RETURN && rd(5, 6, A_CTX_WIN(2, 53)) == image[53] &&
            (care_of(5, 5, A_CTX_STATUS) & ST_FIXED) == ST_FIXED,
        "phase restart in SWAP: the steps go on, COPY at step 1, RETURN at step 3");
  /* module clear's wait: QUARANTINE 2 at step 8 (u = 7), CLEAR 2 at step 9 waits to s = 11;
   * forced on (10, 4) (step 10 lost): s = step 1 of the new lock, CLEAR_DONE from (3, 0) */
  cx_reset();
  trl_model_bank_load(2, image);
  trl_model_module_state(0, 2, 0, 0);
  cx_to(0);
  wr(8, 1, A_CTX_CMD, CMD(QUARANTINE, 2));
  wr(9, 1, A_CTX_CMD, CMD(CLEAR, 2));
  cx_to(10);
  trl_model_phase_restart(10, 4);
  cx = -1;
  unsigned w1 = rd(0, 6, A_CTX_WIN(2, 0));
  unsigned c2 = rd(2, 5, A_CTX_STATUS);
  unsigned c3 = rd(3, 0, A_CTX_STATUS);
  check((c2 & ST_CLEAR_FLAGS_T) == ST_CLEAR_BUSY && w1 == image[0] &&
            care_of(0, 6, A_CTX_WIN(2, 0)) == ~0u && (c3 & ST_CLEAR_FLAGS_T) == ST_CLEAR_DONE &&
            care_of(3, 0, A_CTX_STATUS) == ~0u && rd(3, 1, A_CTX_WIN(2, 179)) == 0,
        "phase restart in a module clear's wait: the wait counts steps, CLEAR_DONE from (3, 0)");
  /* the CLEAR's own step forced (10, 0): applied at step 0, u + 4 steps = step 2 */
  cx_reset();
  trl_model_bank_load(2, image);
  trl_model_module_state(0, 2, 0, 0);
  cx_to(0);
  wr(8, 1, A_CTX_CMD, CMD(QUARANTINE, 2));
  wr(9, 1, A_CTX_CMD, CMD(CLEAR, 2));
  cx_to(10);
  trl_model_phase_restart(10, 0);
  cx = -1;
  check((rd(3, 5, A_CTX_STATUS) & ST_CLEAR_FLAGS_T) == ST_CLEAR_BUSY &&
            (rd(4, 0, A_CTX_STATUS) & ST_CLEAR_FLAGS_T) == ST_CLEAR_DONE,
        "phase restart on a module CLEAR's step: its wait counts steps, CLEAR_DONE from (4, 0)");
}

static void test_phase_restart(void) {
  int d24[MAX_MODULES] = {0}, d25[MAX_MODULES] = {0}, d[MAX_MODULES] = {0};
  unsigned words[MAX_WORDS];
  /* forced on phase 6: frame 24 (allocated on (29, 6)) is the last kept; frame 0 all header
   * only, so D after it is D after frame 24 */
  restart_run(6, 7, d24);
  for (int m = 0; m < N4; m++) trl_model_module_state(0, m, 1, 0);
  for (int m = 0; m < N4; m++) trl_model_module_state(1, m, 0, 0);
  cx_to(6);
  check(trl_model_frame(0, words) == 0, "phase restart: training window restarted");
  trl_model_deficits(0, d);
  check(memcmp(d, d24, sizeof(d)) == 0 && d24[0] != 0,
        "phase restart on phase 6: D as left by the frame allocated on (29, 6)");
  int ok_bc = 1;
  for (int t = 0; t < 3; t++) ok_bc &= (header_of(t, 0) >> 3 & 0x1FFu) == (unsigned)t;
  check(ok_bc, "phase restart: BC(0) = 0 of the new count");
  unsigned v_last = rd(4, 2, A_WDOG_LAST);
  unsigned v_trip = rd(4, 3, A_WDOG_TRIP_CNT);
  unsigned v_voter = rd(4, 4, A_VOTER_MISMATCH_CNT);
  unsigned v_status = rd(4, 5, A_ERR_STATUS);
  unsigned v_code = rd(4, 6, A_ERR_CODE);
  check(v_last == 4 && v_trip == 1 && v_voter == 1 && v_status == 0x48u && v_code == 0x02D40020u,
        "phase restart: WDOG_LAST 4, WDOG_TRIP_CNT, VOTER_MISMATCH_CNT, ERR_STATUS, ERR_CODE");
  check(rd(4, 7, A_FC_STATUS) == 1 && rd(4, 8, A_FRAME_ERR_CNT(2)) == 0,
        "phase restart: relocked; a beat after the forced phase not seen, not counted");
  check(trl_model_read_care(0, 5, A_WDOG_TRIP_CNT) == 0 && care_of(4, 3, A_WDOG_TRIP_CNT) != 0,
        "phase restart: the trip count open in the first crossing of the new lock only");
  /* module 1 (ALIGN_DELAY 2) on frame 1 reads an arrival of the old count: zero codes, so the
   * latents of module 0 (zero inputs, same bank); on frame 2 its own lit arrival */
  int lat0[NUM_LATENTS], lat1[NUM_LATENTS];
  double real[NUM_LATENTS];
  trl_model_latents(1, 0, lat0, real);
  trl_model_latents(1, 1, lat1, real);
  int same1 = memcmp(lat0, lat1, sizeof(lat0)) == 0;
  trl_model_latents(2, 0, lat0, real);
  trl_model_latents(2, 1, lat1, real);
  check(same1 && lat0[0] != lat1[0], "phase restart: ring restarted, slots zero until written");

  /* forced on phase 7: frame 25 (allocated on (30, 6)) is kept as well; beat 6 seen missing */
  restart_run(7, 6, d25);
  for (int m = 0; m < N4; m++) trl_model_module_state(0, m, 1, 0);
  cx_to(6);
  trl_model_deficits(0, d);
  check(memcmp(d, d25, sizeof(d)) == 0 && memcmp(d25, d24, sizeof(d)) != 0,
        "phase restart on phase 7: D as left by the frame allocated on (30, 6)");
  check(rd(2, 3, A_FRAME_ERR_CNT(2)) == 1, "phase restart: a missing beat before the forced phase counted");

  /* a commit ARMED at the force, relocked by a BCR: BC(0) = BCR_VALUE 0 is a boundary (the BCR
   * synchronizes at once), so SWAP at step 0 */
  net_t net;
  unsigned image[IMAGE_WORDS];
  small_net(&net);
  build_image(&net, image);
  cx_reset();
  cx_to(0);
  wr(2, 3, A_CTX_CMD, CMD(STAGE, 1));
  cx_to(4);
  trl_model_bank_load(STAGING, image);
  wr(5, 1, A_STAGE_CRC, trl_model_image_crc(image));
  wr(6, 2, A_CTX_CMD, CMD(COMMIT, 1));
  check(st_state(rd(9, 5, A_CTX_STATUS)) == S_ARMED, "phase restart: ARMED before the force");
  cx_to(10);
  trl_model_phase_restart(10, 3);
  trl_model_fc(0, 0xAA);
  cx_drive(0);
  cx = 0;
  int m = -1;
  check(st_state(rd(1, 5, A_CTX_STATUS)) == S_SWAP && trl_model_last_swap(&m) == 0 && m == 1,
        "phase restart in ARMED: SWAP at step 0 of the new lock");
  check(st_state(rd(12, 5, A_CTX_STATUS)) == S_IDLE && st_result(rd(12, 6, A_CTX_STATUS)) == 1,
        "phase restart in ARMED: the commit runs to IDLE, COMMITTED");

  /* a clear cut in its row crossing writes its rows again in crossing 0 of the new lock; one
   * whose step is the forced edge starts at step 0 */
  cx_reset();
  trl_model_bank_load(STAGING, image);
  cx_to(0);
  wr(3, 2, A_CTX_CMD, CMD(CLEAR, STAGING));
  cx_to(4);
  trl_model_phase_restart(4, 5);
  cx = -1;
  unsigned v_busy0 = rd(0, 4, A_CTX_STATUS);
  unsigned v_done = rd(1, 0, A_CTX_STATUS);
  check((v_busy0 & ST_CLEAR_FLAGS_T) == ST_CLEAR_BUSY && care_of(0, 4, A_CTX_STATUS) == ~0u &&
            (v_done & ST_CLEAR_FLAGS_T) == ST_CLEAR_DONE && care_of(1, 0, A_CTX_STATUS) == ~0u &&
            rd(1, 1, A_STAGE_WIN(17)) == 0 && rd(1, 2, A_STAGE_WIN(179)) == 0 &&
            care_of(1, 2, A_STAGE_WIN(179)) == ~0u,
        "phase restart in a clear's rows: rows again in crossing 0, CLEAR_DONE from (1, 0), exact");
  wr(4, 2, A_CTX_CMD, CMD(CLEAR, STAGING));
  cx_to(5);
  trl_model_phase_restart(5, 0);  /* the edge of step 4 is the forced one */
  cx = -1;
  check((rd(0, 5, A_CTX_STATUS) & ST_CLEAR_FLAGS_T) == ST_CLEAR_DONE &&
            (rd(1, 5, A_CTX_STATUS) & ST_CLEAR_FLAGS_T) == ST_CLEAR_BUSY &&
            (rd(2, 5, A_CTX_STATUS) & ST_CLEAR_FLAGS_T) == ST_CLEAR_DONE,
        "phase restart on a command's step: the clear at step 0 of the new lock");

  /* TRAIN_DROP_CNT at a restart: LINK_RESET at 20 (16 frames), phase forced in crossing 30:
   * frames 20..24 counted (24 being sent), 25 not though allocated on (30, 6) */
  const int restart_phases[3] = {0, 6, 7};
  for (int i = 0; i < 3; i++) {
    int phase = restart_phases[i];
    cx_reset();
    cx_to(20);
    trl_model_fc(20, 0x55);
    cx_to(30);
    trl_model_phase_restart(30, phase);
    cx = -1;
    unsigned v_drop = rd(8, 2, A_TRAIN_DROP_CNT);
    check(v_drop == 5u && care_of(8, 2, A_TRAIN_DROP_CNT) == 0xFFFFFFFFu &&
              trl_model_frame(0, words) == 0,
          i == 0   ? "phase restart on phase 0: TRAIN_DROP_CNT counts frames 20..24, exact"
          : i == 1 ? "phase restart on phase 6: TRAIN_DROP_CNT counts frames 20..24, exact"
                   : "phase restart on phase 7: TRAIN_DROP_CNT counts frames 20..24, exact");
  }
  test_phase_restart_ctx();
}

/* ------------------------------------------------------------------ off-phase strobe runs */

#define A_FC_PHASE_ERR_CNT 0x02C4
#define ERRS_FC_BIT 0x02u
#define ERRS_VOTER_BIT 0x08u
#define ERRS_WDOG_BIT 0x40u

/* On to crossing x with inputs but no phase-0 strobe. */
static void cx_skip(int x) {
  while (cx < x) {
    cx++;
    cx_drive(cx);
  }
}

/* Four in a row on one phase (Fast commands): a phase-0 strobe or one on another phase breaks a
 * run; crossings with no strobe do not. */
static void test_offphase_break(void) {
  int x = -1, p = -1;
  int due = 0;
  cx_reset();
  cx_to(4);
  for (int k = 5; k <= 7; k++) {  /* three on phase 3, then a phase-0 strobe and three more */
    cx_skip(k);
    trl_model_fc_offphase(k, 3, 0xAA);
  }
  cx_to(8);
  for (int k = 8; k <= 10; k++) {
    cx_skip(k);
    trl_model_fc_offphase(k, 3, 0xA5);
    due |= trl_model_restart_due(&x, &p);
  }
  cx_skip(11);  /* phase 4 between runs of three on phase 3 */
  trl_model_fc_offphase(11, 4, 0x96);
  for (int k = 12; k <= 14; k++) {
    cx_skip(k);
    trl_model_fc_offphase(k, 3, 0xF0);
  }
  cx_skip(15);
  trl_model_fc_offphase(15, 4, 0x55);
  for (int k = 16; k <= 23; k++) {  /* alternating 2 and 7, two strobes in crossing 23 */
    cx_skip(k);
    trl_model_fc_offphase(k, (k % 2) ? 7 : 2, 0xA5);
    due |= trl_model_restart_due(&x, &p);
  }
  trl_model_fc_offphase(23, 9, 0xAA);
  due |= trl_model_restart_due(&x, &p);
  check(!due, "off-phase runs broken by a phase-0 strobe and by other phases: no restart due");
  cx_to(30);
  check(rd(30, 2, A_FC_PHASE_ERR_CNT) == 20 && rd(30, 3, A_WDOG_TRIP_CNT) == 0 &&
            rd(30, 4, A_FC_STATUS) == 1,
        "off-phase runs of three and alternating: 20 counted, no trip, still locked");
}

/* busy_net traffic, a run of four on phase 4 in crossings 10, 12, 13, 14 (none in 11), fourth
 * on (14, 4); forced instead: three on 4, one on 5 and trl_model_phase_restart(14, 6). Frames 0..5
 * of the new lock and D after each, the registers read in crossing 12. */
static void trip_run(int forced, unsigned frames[6][MAX_WORDS], int d[6][MAX_MODULES], unsigned *regs) {
  net_t net;
  unsigned image[IMAGE_WORDS];
  int x = -1, p = -1;
  busy_net(&net);
  build_image(&net, image);
  cx_reset();
  cx_codes1 = 1;
  for (int b = 0; b < N4; b++) trl_model_bank_load(b, image);
  for (int m = 0; m < N4; m++) trl_model_module_state(0, m, 0, 0);
  cx_to(9);
  const int at[4] = {10, 12, 13, 14};
  for (int i = 0; i < 4; i++) {
    cx_skip(at[i]);
    check(!trl_model_restart_due(&x, &p), "off-phase run: no restart due before the fourth");
    trl_model_fc_offphase(at[i], (forced && i == 3) ? 5 : 4, 0xA5);
  }
  if (forced) {
    trl_model_phase_restart(14, 6);
  } else {
    check(trl_model_restart_due(&x, &p) && x == 14 && p == 6,
          "off-phase run: the fourth on (14, 4) restarts on (14, 6)");
  }
  cx = -1;
  cx_to(12);
  for (int t = 0; t < 6; t++) {
    trl_model_frame(t, frames[t]);
    trl_model_deficits(t, d[t]);
  }
  const int addr[6] = {A_WDOG_LAST, A_WDOG_TRIP_CNT, A_VOTER_MISMATCH_CNT, A_ERR_STATUS, A_ERR_CODE,
                       A_FC_PHASE_ERR_CNT};
  for (int i = 0; i < 6; i++) regs[i] = rd(12, 1 + i, addr[i]);
}

static void test_offphase_trip(void) {
  unsigned frames[2][6][MAX_WORDS];
  int d[2][6][MAX_MODULES];
  unsigned regs[2][6];
  int x = -1, p = -1;
  memset(frames, 0, sizeof(frames));
  memset(d, 0, sizeof(d));
  trip_run(0, frames[0], d[0], regs[0]);
  trip_run(1, frames[1], d[1], regs[1]);
  check(memcmp(frames[0], frames[1], sizeof(frames[0])) == 0 &&
            memcmp(d[0], d[1], sizeof(d[0])) == 0 && (d[0][0][0] != 0 || d[0][1][0] != 0),
        "off-phase trip: frames 0..5 and D of the new lock as after a forced value on that cycle");
  check(regs[0][0] == 4 && regs[0][1] == 1 && regs[0][2] == 0 &&
            regs[0][3] == (ERRS_FC_BIT | ERRS_WDOG_BIT) && regs[0][4] == 0x02D40020u &&
            regs[0][5] == 4,
        "off-phase trip: WDOG_LAST 4, WDOG_TRIP_CNT 1, no voter mismatch, ERR_STATUS FC and WDOG, "
        "ERR_CODE WATCHDOG, FC_PHASE_ERR_CNT 4");
  check(regs[1][2] == 1 && regs[1][3] == (regs[0][3] | ERRS_VOTER_BIT),
        "forced value: the same with a cycle of voter mismatch");

  /* fourth on phase 8 and 9: the trip cycle in the next crossing; the frame sent in the fourth's
   * crossing is of the old count, a strobe on the trip cycle is ignored */
  const int run_phase[2] = {8, 9};
  for (int i = 0; i < 2; i++) {
    cx_reset();
    cx_to(9);
    for (int k = 10; k <= 13; k++) {
      cx_skip(k);
      trl_model_fc_offphase(k, run_phase[i], 0x96);
    }
    int due = trl_model_restart_due(&x, &p);
    unsigned bc = (header_of(7, 0) >> 3) & 0x1FFu;
    unsigned locked = 0;
    if (i == 0) {
      trl_model_fc(14, 0xA5);  /* on (14, 0), the trip cycle */
      trl_model_reg_read(-1, 0, A_FC_STATUS, &locked);
    }
    check(due && x == 14 && p == i && bc == 7 && locked == 0,
          i == 0 ? "off-phase run on phase 8: trip on (14, 0), frame 7 of the old count, "
                   "a strobe on the trip cycle ignored"
                 : "off-phase run on phase 9: trip on (14, 1), frame 7 of the old count");
    cx = -1;
    cx_to(8);
    check(((header_of(0, 0) >> 3) & 0x1FFu) == 0 && rd(8, 2, A_FC_STATUS) == 1 &&
              rd(8, 3, A_WDOG_LAST) == 4 && rd(8, 4, A_FC_PHASE_ERR_CNT) == 4,
          i == 0 ? "off-phase trip on phase 8: relocked by the next strobe, BC(0) = 0"
                 : "off-phase trip on phase 9: relocked by the next strobe, BC(0) = 0");
  }

}

/* Off-phase runs count only strobes with a code of the table (Fast commands): noise strobes on one
 * phase never trip, and neither count in a run nor end one, on any phase. */
#define A_FC_CODE_ERR_CNT 0x02C0
#define NOISE_CODE 0x13 /* no code of the table */

static void test_offphase_noise(void) {
  int x = -1, p = -1;
  int due = 0;
  /* command-only sender: a BCR every 8 crossings, noise on phase 6 in every crossing between */
  cx_reset();
  cx_to(4);
  for (int k = 5; k <= 22; k++) {
    if (k % 8 == 0) cx_to(k);
    else cx_skip(k);
    trl_model_fc_offphase(k, 6, NOISE_CODE + k);
    due |= trl_model_restart_due(&x, &p);
  }
  cx_to(24);
  check(!due && rd(24, 2, A_FC_PHASE_ERR_CNT) == 18 && rd(24, 3, A_FC_STATUS) == 1 &&
            rd(24, 4, A_WDOG_TRIP_CNT) == 0,
        "noise strobes on one phase, 18 in a row: counted, no restart");
  /* three on phase 3, a noise strobe on phase 3 and on phase 5, a noise phase-0 strobe, then the
   * fourth of the table on phase 3: trip on (10, 5) */
  cx_reset();
  cx_to(4);
  for (int k = 5; k <= 7; k++) {
    cx_skip(k);
    trl_model_fc_offphase(k, 3, 0xA5);
  }
  cx_skip(8);
  trl_model_fc_offphase(8, 3, NOISE_CODE);
  trl_model_fc_offphase(8, 5, NOISE_CODE);
  trl_model_fc(9, NOISE_CODE);
  cx_drive(9);
  cx = 9;
  check(!trl_model_restart_due(&x, &p), "noise on the run's phase, another and phase 0: no trip yet");
  cx_skip(10);
  trl_model_fc_offphase(10, 3, 0xAA);
  due = trl_model_restart_due(&x, &p);
  check(due && x == 10 && p == 5, "noise neither counts in a run nor ends one: the fourth trips");
  cx = -1;
  cx_to(4);
  check(rd(4, 1, A_FC_PHASE_ERR_CNT) == 6 && rd(4, 2, A_FC_CODE_ERR_CNT) == 1 &&
            rd(4, 3, A_WDOG_TRIP_CNT) == 1 && rd(4, 4, A_FC_STATUS) == 1 &&
            rd(4, 5, A_VOTER_MISMATCH_CNT) == 0,
        "noise in a run: six off-phase and one code error counted, one trip, relocked");
  /* the run of the table breaks on a strobe of the table on another phase, not on noise there */
  cx_reset();
  cx_to(4);
  for (int k = 5; k <= 7; k++) {
    cx_skip(k);
    trl_model_fc_offphase(k, 2, 0xF0);
    trl_model_fc_offphase(k, 8, NOISE_CODE);
  }
  cx_skip(8);
  trl_model_fc_offphase(8, 4, 0x55);
  for (int k = 9; k <= 11; k++) {
    cx_skip(k);
    trl_model_fc_offphase(k, 2, 0xF0);
  }
  check(!trl_model_restart_due(&x, &p),
        "a strobe of the table on another phase ends the run, noise between does not trip");
  cx_skip(12);
  trl_model_fc_offphase(12, 2, 0xF0);
  due = trl_model_restart_due(&x, &p);
  check(due && x == 12 && p == 4, "the new run on phase 2 trips at its fourth, (12, 4)");
}

/* A phase jump (two copies of the phase counter or of its shadow to another value, inside 0..9
 * too) is a forced value: the same as trl_model_phase_restart on that cycle, no strobe waited for. */
static void jump_run(int jump, int phase, unsigned frames[6][MAX_WORDS], int d[6][MAX_MODULES],
                     unsigned *regs) {
  net_t net;
  unsigned image[IMAGE_WORDS];
  busy_net(&net);
  build_image(&net, image);
  cx_reset();
  cx_codes1 = 1;
  for (int b = 0; b < N4; b++) trl_model_bank_load(b, image);
  for (int m = 0; m < N4; m++) trl_model_module_state(0, m, 0, 0);
  cx_to(14);
  if (jump) trl_model_phase_upset(14, phase, (phase + 3) % 10);
  else trl_model_phase_restart(14, phase);
  cx = -1;
  cx_to(12);
  for (int t = 0; t < 6; t++) {
    trl_model_frame(t, frames[t]);
    trl_model_deficits(t, d[t]);
  }
  const int addr[7] = {A_WDOG_LAST, A_WDOG_TRIP_CNT, A_VOTER_MISMATCH_CNT, A_ERR_STATUS, A_ERR_CODE,
                       A_FC_PHASE_ERR_CNT, A_FC_STATUS};
  for (int i = 0; i < 7; i++) regs[i] = rd(12, 1 + i, addr[i]);
}

static void test_phase_jump(void) {
  unsigned frames[2][6][MAX_WORDS];
  int d[2][6][MAX_MODULES];
  unsigned regs[2][7];
  int x = -1, p = -1;
  const int jump_phase[3] = {0, 3, 9};
  for (int i = 0; i < 3; i++) {
    memset(frames, 0, sizeof(frames));
    memset(d, 0, sizeof(d));
    jump_run(0, jump_phase[i], frames[0], d[0], regs[0]);
    jump_run(1, jump_phase[i], frames[1], d[1], regs[1]);
    check(memcmp(frames[0], frames[1], sizeof(frames[0])) == 0 &&
              memcmp(d[0], d[1], sizeof(d[0])) == 0 && memcmp(regs[0], regs[1], sizeof(regs[0])) == 0 &&
              (d[0][0][0] != 0 || d[0][1][0] != 0),
          i == 0   ? "phase jump on phase 0: frames, D and registers as after a forced value"
          : i == 1 ? "phase jump on phase 3: frames, D and registers as after a forced value"
                   : "phase jump on phase 9: frames, D and registers as after a forced value");
    check(regs[1][0] == 4 && regs[1][1] == 1 && regs[1][2] == 1 &&
              regs[1][3] == (ERRS_VOTER_BIT | ERRS_WDOG_BIT) && regs[1][4] == 0x02D40020u &&
              regs[1][5] == 0 && regs[1][6] == 1,
          "phase jump: WDOG_LAST 4, one trip, one voter mismatch, no off-phase strobe, relocked");
  }
  /* the jump's cycle: unlocked at once, the next strobe is crossing 0 of the new lock */
  cx_reset();
  cx_to(20);
  trl_model_phase_upset(20, 3, 7);
  unsigned locked = 1;
  trl_model_reg_read(-1, 0, A_FC_STATUS, &locked);
  check(locked == 0 && !trl_model_restart_due(&x, &p), "phase jump on (20, 3): unlocked from there");
  cx = -1;
  cx_to(3);
  check(((header_of(0, 0) >> 3) & 0x1FFu) == 0 && rd(3, 1, A_FC_STATUS) == 1,
        "phase jump: relocked by the next strobe, BC(0) = 0");
  /* a jump inside a clear's row crossing: the rows again in crossing 0 (review case R1) */
  net_t net;
  unsigned image[IMAGE_WORDS];
  small_net(&net);
  build_image(&net, image);
  cx_reset();
  trl_model_bank_load(STAGING, image);
  cx_to(0);
  wr(3, 2, A_CTX_CMD, CMD(CLEAR, STAGING));
  cx_to(4);
  trl_model_phase_upset(4, 5, 8);  /* forward, past the rows due */
  cx = -1;
  check((rd(0, 4, A_CTX_STATUS) & ST_CLEAR_FLAGS_T) == ST_CLEAR_BUSY &&
            (rd(1, 0, A_CTX_STATUS) & ST_CLEAR_FLAGS_T) == ST_CLEAR_DONE &&
            rd(1, 2, A_STAGE_WIN(179)) == 0 && care_of(1, 2, A_STAGE_WIN(179)) == ~0u,
        "phase jump in a clear's rows: rows again in crossing 0, CLEAR_DONE from (1, 0)");
  /* only a strobe with a code of the table locks, after reset and after a restart; noise while
   * unlocked is not counted */
  cx_reset();
  trl_model_fc(0, NOISE_CODE);
  unsigned unlocked = 1;
  trl_model_reg_read(-1, 0, A_FC_STATUS, &unlocked);
  cx_to(6);
  trl_model_phase_upset(6, 2, 5);
  trl_model_fc(0, NOISE_CODE + 1);
  unsigned relocked = 1;
  trl_model_reg_read(-1, 0, A_FC_STATUS, &relocked);
  cx = -1;
  cx_to(4);
  check(unlocked == 0 && relocked == 0 && rd(4, 1, A_FC_STATUS) == 1 &&
            rd(4, 2, A_FC_CODE_ERR_CNT) == 0 && rd(4, 3, A_WDOG_TRIP_CNT) == 1,
        "noise while unlocked: no lock, not counted; the next strobe of the table locks");
  /* a jump to a value not the phase due only: the same phase is no jump */
  cx_reset();
  cx_to(5);
  trl_model_phase_upset(5, 4, 4);
  check(rd(6, 1, A_FC_STATUS) == 1 && rd(6, 2, A_WDOG_TRIP_CNT) == 0, "a write of the phase due: no jump");
}

/* ---- second round of the phase rule (Phase-jump review J4, J5, J7) */

#define ROW_WORDS 18 /* words per context row */

/* Relock after a restart with a BCR in crossing bcr_at of the new count (-1 none); the other
 * strobes IDLE. Runs the model to crossing x. */
static void relock_bcr_to(int bcr_at, int x) {
  while (cx < x) {
    cx++;
    trl_model_fc(cx, cx == bcr_at ? 0xAA : 0xA5);
    cx_drive(cx);
  }
}

/* J5: a commit ARMED across a restart swaps only at the first orbit boundary after a BCR, or
 * its watchdog returns it to LOADING. ORBIT_LEN 8, COMMIT step 4, ARMED at step 6, restart on
 * (7, 3) before the boundary at 8. */
static void test_relock_armed(void) {
  unsigned image[IMAGE_WORDS];
  net_t net;
  int m = -1;
  small_net(&net);
  build_image(&net, image);
  /* no BCR: BC(8) = 0 of the new count is no boundary; watchdog after ORBIT_LEN + 16 steps */
  restart_commit(image, 1, 8);
  cx_to(7);
  trl_model_phase_restart(7, 3);
  cx = -1;
  relock_bcr_to(-1, 12);
  unsigned armed = rd(12, 5, A_CTX_STATUS);
  int swap = trl_model_last_swap(&m);
  relock_bcr_to(-1, 30);
  unsigned wd = rd(30, 5, A_CTX_STATUS);
  check(st_state(armed) == S_ARMED && swap == -1 && st_state(wd) == S_LOADING &&
            st_result(wd) == 0x20 && rd(30, 6, A_WDOG_LAST) == 1 && rd(30, 7, A_WDOG_TRIP_CNT) == 2,
        "ARMED across a restart, no BCR: no SWAP at BC 0 of the new count, watchdog to LOADING");
  /* BCR in crossing 5 with BCR_VALUE 3: BC(5) = 3, the first boundary is BC(10) = 0 */
  restart_commit(image, 1, 8);
  wr(5, 1, A_BCR_VALUE, 3);
  cx_to(7);
  trl_model_phase_restart(7, 3);
  cx = -1;
  relock_bcr_to(5, 9);
  unsigned before = rd(9, 5, A_CTX_STATUS);
  relock_bcr_to(5, 11);
  swap = trl_model_last_swap(&m);
  check(st_state(before) == S_ARMED && swap == 10 && m == 1,
        "ARMED across a restart: SWAP at the first boundary after the BCR (step 10), not at 8");
  /* a relocking BCR synchronizes at once: BC(0) = BCR_VALUE 0 is a boundary */
  restart_commit(image, 1, 8);
  cx_to(7);
  trl_model_phase_restart(7, 3);
  cx = -1;
  relock_bcr_to(0, 2);
  swap = trl_model_last_swap(&m);
  check(swap == 0 && m == 1, "ARMED across a restart, relock on a BCR: SWAP at step 0");
  /* the first lock after reset counts as synchronized: SWAP at BC(8) = 0 with no BCR */
  restart_commit(image, 1, 8);
  cx_to(9);
  check(trl_model_last_swap(&m) == 8 && m == 1, "no restart: SWAP at BC(8) = 0 without a BCR");
}

/* J4: a check pass cut by a forced value on (5, 2)..(6, 1) (rows 0..9) is redone in crossing 0,
 * result at step 1; the image fails on row 9 only (range: row 9 word 0 not zero; or an
 * uncorrectable word in row 9), so a result taken before row 9 would pass or give CHECK_CRC. */
static void test_relock_check(void) {
  const int cut_xing[4] = {6, 6, 5, 5};
  const int cut_phase[4] = {1, 0, 7, 2};
  for (int kind = 0; kind < 2; kind++) {
    for (int i = 0; i < 4; i++) {
      unsigned image[IMAGE_WORDS];
      memset(image, 0, sizeof(image));
      if (kind == 0) image[ROW_WORDS * 9] = 1;  /* breaks the range check only */
      restart_commit(image, 1, 8);
      if (kind == 1) trl_model_bank_flip_at(3, 5, STAGING, ROW_WORDS * 9 + 5, 0x3ULL);
      cx_to(cut_xing[i]);
      trl_model_phase_restart(cut_xing[i], cut_phase[i]);
      cx = -1;
      unsigned v1 = rd(1, 5, A_CTX_STATUS);
      unsigned v3 = rd(3, 5, A_CTX_STATUS);
      int code = kind == 0 ? 0x12 : 0x10;
      char what[120];
      snprintf(what, sizeof(what), "check pass cut on (%d, %d), %s on row 9: %s, %s at step 1",
               cut_xing[i], cut_phase[i], kind == 0 ? "range" : "ECC",
               i == 0 ? "complete" : "redone", kind == 0 ? "CHECK_RANGE" : "CHECK_UNCORR");
      check(st_state(v1) == S_CHECKING && (care_of(1, 5, A_CTX_STATUS) & ST_FIXED) == ST_FIXED &&
                st_state(v3) == S_LOADING && st_result(v3) == code &&
                (care_of(3, 5, A_CTX_STATUS) & ST_FIXED) == ST_FIXED &&
                st_state(trl_model_ctx_status_at(0)) == S_CHECKING &&
                st_state(trl_model_ctx_status_at(1)) == S_LOADING,
            what);
    }
  }
}

/* A check pass cut on its last row's cycle (6, 1) is complete: a staging word changed on (0, 1)
 * of the new lock is not read, so the pass gives ARMED at step 1; one cut on row 8 (6, 0) runs
 * again, reads the change and fails with CHECK_CRC at step 1. */
static void test_relock_check_complete(void) {
  const int cut_phase[2] = {1, 0};
  for (int i = 0; i < 2; i++) {
    net_t net;
    unsigned image[IMAGE_WORDS];
    unsigned changed[IMAGE_WORDS];
    small_net(&net);
    build_image(&net, image);
    memcpy(changed, image, sizeof(changed));
    changed[ROW_WORDS * 5 + 17] ^= 1u;  /* bias of latent 6, read again at the end of (0, 5) */
    restart_commit(image, 1, 100);
    cx_to(6);
    trl_model_phase_restart(6, cut_phase[i]);
    cx = -1;
    cx_to(0);
    trl_model_bank_load_at(0, 1, STAGING, changed);
    unsigned v1 = rd(1, 5, A_CTX_STATUS);
    unsigned v3 = rd(3, 5, A_CTX_STATUS);
    int ok = st_state(v1) == S_CHECKING && st_state(trl_model_ctx_status_at(0)) == S_CHECKING &&
             (care_of(3, 5, A_CTX_STATUS) & ST_FIXED) == ST_FIXED;
    if (i == 0) {
      check(ok && st_state(v3) == S_ARMED && st_state(trl_model_ctx_status_at(1)) == S_ARMED,
            "check pass cut on its last row: complete, a later staging change not read, ARMED at step 1");
    } else {
      check(ok && st_state(v3) == S_LOADING && st_result(v3) == 0x11 &&
                st_state(trl_model_ctx_status_at(1)) == S_LOADING,
            "check pass cut on row 8: redone, reads the staging change, CHECK_CRC at step 1");
    }
  }
}

/* J6: a CTX_CMD accepted before a forced value whose step it cut is applied at step 0 of the new
 * lock; a CTX_CMD requested in crossing 0 of the new lock is refused (CMD_REFUSED, nothing
 * changed), one on (1, 0) or later accepted. ERR_CODE cleared while unlocked, so the refusal is
 * the code captured. */
#define ERR_CODE_CMD_REFUSED ((0x0080u << 16) | 0x09u)

static void relock_clear_err_code(void) {
  check(trl_model_reg_write(-1, 0, A_ERR_CODE, 0) == 0, "ERR_CODE clear while unlocked accepted");
}

static void test_relock_cmd(void) {
  net_t net;
  unsigned image[IMAGE_WORDS];
  int info[4];
  small_net(&net);
  build_image(&net, image);

  /* COMMIT 1 on (4, 2), forced on its step's cycle (5, 0): CHECKING at step 0, ARMED at step 2 */
  restart_commit(image, 1, 100);
  trl_model_module_state(5, 2, 0, 0);
  cx_to(5);
  trl_model_phase_restart(5, 0);
  relock_clear_err_code();
  cx = -1;
  int refused = wr(0, 4, A_CTX_CMD, CMD(QUARANTINE, 2));
  int align = wr(1, 0, A_ALIGN_DELAY(1), 3);
  unsigned code = rd(1, 4, A_ERR_CODE);
  int later = wr(2, 3, A_CTX_CMD, CMD(QUARANTINE, 2));
  frame_info_at(1, 2, info);
  int q1 = info[0];
  frame_info_at(2, 2, info);
  check(refused == 0x09 && align == 0x03 && later == 0 && q1 == 0 && info[0] == 1 &&
            st_state(trl_model_ctx_status_at(0)) == S_CHECKING &&
            st_state(trl_model_ctx_status_at(2)) == S_ARMED && code == ERR_CODE_CMD_REFUSED,
        "COMMIT cut on its step: CHECKING at step 0 (ALIGN_DELAY on (1, 0) ALIGN_ACTIVE), crossing-0 command refused");

  /* QUARANTINE 1 requested on (4, 3), forced on (4, 6) with the write pending: frame 0 quarantined */
  cx_reset();
  for (int m = 0; m < N4; m++) trl_model_module_state(0, m, 0, 0);
  wr(4, 3, A_CTX_CMD, CMD(QUARANTINE, 1));
  trl_model_phase_restart(4, 6);
  relock_clear_err_code();
  cx = -1;
  refused = wr(0, 9, A_CTX_CMD, CMD(QUARANTINE, 2));
  later = wr(1, 0, A_CTX_CMD, CMD(QUARANTINE, 2));
  unsigned mod1 = rd(1, 3, A_MOD_STATE);
  code = rd(2, 3, A_ERR_CODE);
  frame_info_at(0, 1, info);
  int q_cut = info[0];
  frame_info_at(0, 2, info);
  int q_refused = info[0];
  frame_info_at(1, 2, info);
  check(refused == 0x09 && later == 0 && q_cut == 1 && q_refused == 0 && info[0] == 1 &&
            (mod1 & 0xFu) == 0x2u && code == ERR_CODE_CMD_REFUSED,
        "QUARANTINE pending at the forced value: applied at step 0, (0, 9) refused, (1, 0) accepted");

  /* STAGE 2 requested on (3, 8), forced on (3, 9): LOADING at step 0, staging cleared in crossing 1 */
  cx_reset();
  trl_model_bank_load(STAGING, image);
  wr(3, 8, A_CTX_CMD, CMD(STAGE, 2));
  trl_model_phase_restart(3, 9);
  cx = -1;
  refused = wr(0, 2, A_CTX_CMD, CMD(QUARANTINE, 0));
  unsigned c0 = rd(0, 5, A_CTX_STATUS);
  later = wr(1, 0, A_CTX_CMD, CMD(ABORT, 0));  /* accepted only in LOADING */
  unsigned c1 = rd(1, 5, A_CTX_STATUS);
  unsigned c2 = rd(2, 1, A_CTX_STATUS);
  unsigned staged = rd(2, 2, A_STAGE_WIN(40));
  check(refused == 0x09 && later == 0 && !(c0 & ST_CLEAR_BUSY) && (c1 & ST_CLEAR_BUSY) &&
            !(c2 & ST_CLEAR_BUSY) && (care_of(1, 5, A_CTX_STATUS) & ST_CLEAR_BUSY) &&
            st_state(trl_model_ctx_status_at(0)) == S_LOADING && staged == 0 &&
            st_state(trl_model_ctx_status_at(1)) == S_IDLE,
        "STAGE pending at (3, 9): LOADING and staging zeroed in crossing 1, ABORT on (1, 0) accepted");

  /* ABORT of an ARMED commit on (7, 3), forced on (8, 0): LOADING with ABORT_CMD at step 0 */
  restart_commit(image, 1, 100);
  cx_to(7);
  wr(7, 3, A_CTX_CMD, CMD(ABORT, 0));
  cx_to(8);
  trl_model_phase_restart(8, 0);
  cx = -1;
  refused = wr(0, 7, A_CTX_CMD, CMD(QUARANTINE, 0));
  later = wr(1, 0, A_CTX_CMD, CMD(STAGE, 3));  /* refused while ARMED */
  unsigned s0 = trl_model_ctx_status_at(0);
  check(refused == 0x09 && later == 0 && st_state(s0) == S_LOADING && st_result(s0) == 0x13,
        "ABORT cut on its step: LOADING with ABORT_CMD at step 0, STAGE on (1, 0) accepted");

  /* CLEAR 2 (quarantined since reset) on (3, 2), forced on (4, 0): rows in crossing 1 */
  cx_reset();
  trl_model_bank_load(2, image);
  wr(3, 2, A_CTX_CMD, CMD(CLEAR, 2));
  cx_to(4);
  trl_model_phase_restart(4, 0);
  cx = -1;
  refused = wr(0, 1, A_CTX_CMD, CMD(QUARANTINE, 0));
  unsigned d0 = rd(0, 5, A_CTX_STATUS);
  unsigned d1 = rd(1, 5, A_CTX_STATUS);
  unsigned d2 = rd(2, 0, A_CTX_STATUS);
  check(refused == 0x09 && (d0 & ST_CLEAR_FLAGS_T) == 0 && (d1 & ST_CLEAR_FLAGS_T) == ST_CLEAR_BUSY &&
            (d2 & ST_CLEAR_FLAGS_T) == ST_CLEAR_DONE && ((d2 >> 12) & 0xFu) == 2u &&
            rd(2, 3, A_CTX_WIN(2, 100)) == 0,
        "CLEAR cut on its step: rows in crossing 1, CLEAR_DONE from (2, 0)");

  /* no command cut: a CTX_CMD in crossing 0 of the new lock is accepted as usual */
  cx_reset();
  cx_to(3);
  trl_model_phase_restart(3, 4);
  cx = -1;
  check(wr(0, 4, A_CTX_CMD, CMD(QUARANTINE, 1)) == 0,
        "no command cut: a CTX_CMD in crossing 0 of the new lock accepted");
}

/* J8: a STAGE_WIN write accepted before a forced value whose step it cut is stored at step 0 of
 * the new lock; a STAGE_WIN write requested in crossing 0 of the new lock is refused
 * (STAGE_CLOSED, nothing stored), one on (1, 0) or later accepted. */
#define ERR_CODE_STAGE_CLOSED(w) (((unsigned)A_STAGE_WIN(w) << 16) | 0x08u)

static void test_relock_stage(void) {
  /* STAGE 2 at (1, 1), LOADING with the staging zeroed by crossing 3 */
  const int forced_phase[2] = {0, 6};  /* (5, 0): the write's step; (4, 6): the write pending */
  for (int i = 0; i < 2; i++) {
    cx_reset();
    wr(1, 1, A_CTX_CMD, CMD(STAGE, 2));
    int cut = wr(4, 3, A_STAGE_WIN(40), 0x1234567u);
    cx_to(forced_phase[i] == 0 ? 5 : 4);
    trl_model_phase_restart(forced_phase[i] == 0 ? 5 : 4, forced_phase[i]);
    relock_clear_err_code();
    cx = -1;
    int refused0 = wr(0, 2, A_STAGE_WIN(41), 0xAAAAu);
    int refused9 = wr(0, 9, A_STAGE_WIN(42), 0xBBBBu);
    unsigned code = rd(1, 0, A_ERR_CODE);
    int later = wr(1, 0, A_STAGE_WIN(43), 0xCCCCu);
    unsigned w40 = rd(2, 1, A_STAGE_WIN(40));
    unsigned w41 = rd(2, 2, A_STAGE_WIN(41));
    unsigned w42 = rd(2, 3, A_STAGE_WIN(42));
    unsigned w43 = rd(2, 4, A_STAGE_WIN(43));
    check(cut == 0 && refused0 == 0x08 && refused9 == 0x08 && later == 0 &&
              code == ERR_CODE_STAGE_CLOSED(41) && w40 == 0x1234567u && w41 == 0 && w42 == 0 &&
              w43 == 0xCCCCu && care_of(2, 1, A_STAGE_WIN(40)) == ~0u,
          i == 0 ? "STAGE_WIN cut on its step (5, 0): stored at step 0, crossing-0 writes STAGE_CLOSED, (1, 0) accepted"
                 : "STAGE_WIN pending at (4, 6): stored at step 0, crossing-0 writes STAGE_CLOSED, (1, 0) accepted");
  }
  /* no STAGE_WIN cut: one in crossing 0 of the new lock is accepted as usual */
  cx_reset();
  wr(1, 1, A_CTX_CMD, CMD(STAGE, 2));
  cx_to(4);
  trl_model_phase_restart(4, 4);
  cx = -1;
  check(wr(0, 4, A_STAGE_WIN(7), 0x77u) == 0 && rd(2, 1, A_STAGE_WIN(7)) == 0x77u,
        "no STAGE_WIN cut: a STAGE_WIN write in crossing 0 of the new lock accepted");
}

/* J9: a COPY cut by a forced value reads the staging rows presented (0, 1)..(1, 2) of the new lock:
 * rows 9 and 0, first read while unlocked, are copied from their reads at (0, 9) and (1, 0); a row
 * read once (row 2 at (0, 2)) keeps that read. The staging words changed by a deposit on (0, 5). */
static void test_relock_copy(void) {
  net_t net;
  unsigned image[IMAGE_WORDS];
  unsigned changed[IMAGE_WORDS];
  small_net(&net);
  build_image(&net, image);
  const int w_row0 = 5, w_row2 = 2 * ROW_WORDS + 4, w_row9 = 9 * ROW_WORDS + 3;
  memcpy(changed, image, sizeof(changed));
  changed[w_row0] ^= 0x5u;
  changed[w_row2] ^= 0x5u;
  changed[w_row9] ^= 0x5u;
  /* SWAP at 10, COPY at step 13, forced on (14, 4) as in test_phase_restart_ctx */
  restart_commit(image, 2, 10);
  cx_to(14);
  trl_model_phase_restart(14, 4);
  cx = -1;
  cx_to(0);
  trl_model_bank_load_at(0, 5, STAGING, changed);
  unsigned r0 = rd(3, 1, A_CTX_WIN(2, w_row0));
  unsigned r2 = rd(3, 2, A_CTX_WIN(2, w_row2));
  unsigned r9 = rd(3, 3, A_CTX_WIN(2, w_row9));
  check(r0 == changed[w_row0] && r9 == changed[w_row9] && r2 == image[w_row2] &&
            care_of(3, 3, A_CTX_WIN(2, w_row9)) == ~0u,
        "COPY cut: rows 9 and 0 copied from their reads in crossings 0 and 1, row 2 from (0, 2)");
  /* a one-bit flip into staging row 9 on (0, 6): the copy takes the corrected word, re-encoded */
  restart_commit(image, 2, 10);
  cx_to(14);
  trl_model_phase_restart(14, 4);
  cx = -1;
  cx_to(0);
  trl_model_bank_flip_at(0, 6, STAGING, w_row9, 1ULL << 9);
  check(rd(3, 3, A_CTX_WIN(2, w_row9)) == image[w_row9] && rd(3, 4, A_CORR_CNT(STAGING)) == 1 &&
            rd(3, 5, A_CORR_CNT(2)) == 0,
        "COPY cut, one-bit staging flip in row 9: the target word corrected, one staging write-back");
}

/* J7: flips while unlocked after a restart (no strobe for thousands of cycles) are corrected by
 * the scrub, one CORR_CNT count each (an uncorrectable one counted once in UNCORR_CNT); the
 * words read corrected after the relock. */
static void test_relock_scrub(void) {
  unsigned image[IMAGE_WORDS];
  net_t net;
  small_net(&net);
  build_image(&net, image);
  cx_reset();
  for (int b = 0; b < N4; b++) trl_model_bank_load(b, image);
  for (int m = 0; m < N4; m++) trl_model_module_state(0, m, 0, 0);
  cx_to(8);
  trl_model_phase_restart(8, 6);
  for (int b = 0; b < N4; b++) trl_model_bank_flip_unlocked(b, ROW_WORDS * (b + 2) + b, 1ULL << (b + 3));
  trl_model_bank_flip_unlocked(1, ROW_WORDS * 9 + 17, 1ULL << 38);  /* a check bit */
  trl_model_bank_flip_unlocked(STAGING, ROW_WORDS * 4 + 1, 0x6ULL);
  cx = -1;
  cx_to(6);
  int ok = 1;
  for (int b = 0; b < N4; b++) {
    unsigned want = b == 1 ? 2u : 1u;
    ok &= rd(6, b, A_CORR_CNT(b)) == want;
    ok &= rd(6, 9, A_CTX_WIN(b, ROW_WORDS * (b + 2) + b)) == image[ROW_WORDS * (b + 2) + b];
  }
  check(ok, "flips while unlocked: corrected by the scrub, one CORR_CNT count per row");
  unsigned status = rd(7, 1, A_ERR_STATUS);
  check(rd(7, 2, A_UNCORR_CNT(STAGING)) == 1 && rd(7, 3, A_CORR_CNT(STAGING)) == 0 &&
            ((status >> 4) & 1u) && rd(7, 4, A_MOD_STATE) == 0,
        "uncorrectable staging word while unlocked: UNCORR_CNT once, ERR_STATUS.UNCORR, no quarantine");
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
  test_packer_deficit();
  test_i2c_events();
  test_arithmetic();
  test_bc_and_train();
  test_context();
  test_registers();
  test_ctx_crc();
  test_ctx_check();
  test_ctx_commit();
  test_ctx_swap();
  test_ctx_clear();
  test_ctx_scrub();
  test_ctx_watchdog();
  test_ctx_force();
  test_ctx_held();
  test_phase_restart();
  test_train_watchdog();
  test_train_len_write();
  test_voter_count();
  test_offphase_break();
  test_offphase_trip();
  test_offphase_noise();
  test_phase_jump();
  test_relock_armed();
  test_relock_check();
  test_relock_check_complete();
  test_relock_cmd();
  test_relock_scrub();
  test_relock_stage();
  test_relock_copy();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
