// trl_pack unit bench: random packet descriptors into the packer, every lane frame compared with
// the reference model's packer. Plusargs: +seed=<n> (default 1), +xings=<n> (default 2000),
// +hold_desc (hold the last descriptor between valids instead of driving random bits),
// +no_resync (no RESYNC, for the fairness figure without restarts), +no_dummy (no strobes with
// xmeta.valid = 0 before aligned crossing 0, as trl_fmt sends them), +no_scenarios (random part
// only). After the random part: the review case and saturated loads with random quarantine
// subsets, SCEN_XINGS crossings each, with the fair-share deviation of the test plan.
module tb_pack;
  import trl_pkg::*;

  import "DPI-C" function void trl_model_pack_reset(input int num_modules);
  import "DPI-C" function int trl_model_pack_frame(
    input int resync,
    input int train,
    input int bc,
    input int latents[NUM_MODULES*NUM_LATENTS],
    input int present[NUM_MODULES*NUM_LATENTS],
    input int header_only[NUM_MODULES],
    input int c_flag[NUM_MODULES],
    output int unsigned words[LINK_WORDS],
    output int granted[NUM_MODULES]
  );

  localparam int unsigned MAX_XINGS = 20000;
  localparam int unsigned SCEN_XINGS = 4096;  // per scenario part
  localparam int unsigned XING_ARRAY = MAX_XINGS + 2 * SCEN_XINGS + 8;
  localparam int unsigned DESC_XINGS = 5;  // descriptors of aligned crossing t at (t+5, 1)
  localparam int unsigned DESC_PHASE = 1;
  localparam int unsigned EVT_PHASE = 1;
  localparam int unsigned LAST_PHASE = CYCLES_PER_XING - 1;
  localparam int unsigned MAX_REPORTS = 5;
  localparam int unsigned TRAIN_MAX = 16;
  localparam int unsigned MAX_QUAR = 5;  // quarantine subsets of 1 to 5 modules
  localparam int unsigned FILL_MAX = 4;  // latents per filler module of the review case
  localparam int unsigned QUAR_SEG_MIN = 32;  // crossings per quarantine subset
  localparam int unsigned QUAR_SEG_SPAN = 129;
  localparam int unsigned FAIR_TARGET = 100;  // bits

  typedef enum int unsigned {
    ClsFull,    // all twelve latents present
    ClsRandom,  // random latents and threshold
    ClsTies,    // small values, many ties
    ClsEmpty,   // nothing above the threshold
    ClsQuar,    // header only
    ClsCount,
    ClsExact    // exactly want_q latents present (scenario parts)
  } mod_class_e;

  typedef enum int unsigned {
    ModeRandom,
    ModeSaturated,
    ModeQuarantine,
    ModeMix,
    ModeCount
  } seg_mode_e;

  typedef enum int unsigned {
    PartRandom,  // random segments, +xings crossings
    PartReview,  // review case: i in every partial round, two groups taking turns
    PartQuar,    // all full, random quarantine subsets
    PartCount
  } part_e;

  typedef enum int unsigned {
    RoleI,
    RoleEven,  // 12 latents on even crossings, n_low on odd
    RoleOdd,
    RoleFill
  } role_e;

  // ---------------------------------------------------------------- clock, DUT, checker
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #1.25 clk = ~clk;  // 400 MHz, time unit 1 ns from the make fragment

  trl_timing_if timing ();
  trl_desc_if desc ();
  trl_health_if health ();
  logic [NUM_LANES-1:0][LANE_BITS-1:0] lane_data;
  logic lane_sof;

  trl_pack u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_tmr_ni ({TMR_COPIES{rst_n}}),
      .timing     (timing),
      .desc       (desc),
      .lane_data_o(lane_data),
      .lane_sof_o (lane_sof),
      .health     (health)
  );

  trl_pack_checker u_chk (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .locked_i    (timing.locked),
      .phase_i     (timing.phase),
      .desc_valid_i(desc.valid),
      .desc_i      (desc.desc),
      .xmeta_i     (desc.xmeta),
      .lane_data_i (lane_data),
      .lane_sof_i  (lane_sof),
      .train_drop_i(health.train_drop)
  );

  // ---------------------------------------------------------------- random numbers (xorshift64*)
  longint unsigned rng_q;

  function automatic int unsigned rnd(input int unsigned range);
    rng_q ^= rng_q >> 12;
    rng_q ^= rng_q << 25;
    rng_q ^= rng_q >> 27;
    return int'(((rng_q * 64'h2545F4914F6CDD1D) >> 32) % longint'(range));
  endfunction

  // ---------------------------------------------------------------- stimulus state
  int unsigned seed;
  int unsigned num_xings;
  bit hold_desc;
  bit no_resync;
  bit no_dummy;
  int unsigned dummy_from;  // first crossing with a strobe of xmeta.valid = 0
  xing_meta_t xmeta_of[XING_ARRAY];
  int unsigned exp_words[XING_ARRAY][LINK_WORDS];
  bit exp_train[XING_ARRAY];
  mod_class_e cls_q[NUM_MODULES];
  logic [NUM_MODULES-1:0] heavy;  // full and never quarantined: overloaded in every crossing
  seg_mode_e mode_q;
  int unsigned seg_left_q;
  bit report_corrected_q;
  int unsigned train_left_q;
  int unsigned bc_q;
  bit no_scenarios;
  int unsigned total_xings;
  int unsigned want_q[NUM_MODULES];
  role_e role_q[NUM_MODULES];
  int unsigned fill_n_q[NUM_MODULES];
  int unsigned role_i;
  // statistics
  int unsigned n_resync;
  int unsigned n_train;
  int unsigned n_train_extra;  // training frames after the last compared one
  int unsigned n_trunc;
  longint unsigned granted_sum[NUM_MODULES];
  bit overloaded_all[NUM_MODULES];
  longint unsigned spread_max;
  // fair-share deviation per part: quanta granted and fair shares in 1/S quantum
  longint fair_got[PartCount][NUM_MODULES];
  longint fair_share[PartCount][NUM_MODULES];
  bit fair_in_p[PartCount][NUM_MODULES];
  bit fair_trunc_all[PartCount][NUM_MODULES];
  int unsigned fair_p_rounds[PartCount];
  longint seg_got[NUM_MODULES];  // current quarantine subset
  longint seg_share[NUM_MODULES];
  bit seg_in_p[NUM_MODULES];
  bit seg_trunc_all[NUM_MODULES];
  real seg_spread_max;
  longint seg_a_max;  // (a) within one subset, bits
  int unsigned n_segs;
  int unsigned n_fair_bad;  // model grants not following steps 1-3 of the rule
  int unsigned i_in_p;
  int unsigned i_won;

  function automatic void new_segment();
    int unsigned nq;
    logic [MODULE_IDX_BITS-1:0] pick;
    mode_q = seg_mode_e'(rnd(ModeCount));
    seg_left_q = 20 + rnd(180);
    report_corrected_q = rnd(2) != 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      case (mode_q)
        ModeSaturated: cls_q[m] = ClsFull;
        ModeMix: cls_q[m] = (rnd(3) == 0) ? ClsQuar : (rnd(2) == 0) ? ClsFull : ClsRandom;
        default: cls_q[m] = mod_class_e'(rnd(ClsQuar));
      endcase
    end
    if (mode_q == ModeQuarantine) begin
      nq = 1 + rnd((NUM_MODULES - $countones(heavy) < MAX_QUAR) ? NUM_MODULES - $countones(heavy) :
                   MAX_QUAR);
      while (nq > 0) begin
        pick = MODULE_IDX_BITS'(rnd(NUM_MODULES));
        if (!heavy[pick] && cls_q[pick] != ClsQuar) begin
          cls_q[pick] = ClsQuar;
          nq--;
        end
      end
    end
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (heavy[m]) cls_q[m] = ClsFull;
    end
  endfunction

  function automatic part_e part_of(input int unsigned t);
    if (t < num_xings) return PartRandom;
    if (t < num_xings + SCEN_XINGS) return PartReview;
    return PartQuar;
  endfunction

  // S = lcm(1..N): p / |P| is a whole number of 1/S quanta.
  function automatic longint share_unit();
    longint s;
    longint a;
    longint b;
    longint r;
    s = 1;
    for (int k = 2; k <= NUM_MODULES; k++) begin
      a = s;
      b = k;
      while (b != 0) begin
        r = a % b;
        a = b;
        b = r;
      end
      s = s / a * k;
    end
    return s;
  endfunction

  // Review case latent count of the two groups' low crossings: K + 1 (one quantum wanted); the
  // 3-module build has no spare quanta then, so 1 (within G).
  function automatic int unsigned low_n();
    return (NUM_MODULES == 3) ? 1 : KEEP_MIN + 1;
  endfunction

  // Review case roles, shuffled over the indices: i; N / 4 (at least 1) modules with 12 latents
  // on even crossings and low_n on odd, as many the reverse; fillers within G: N = 12 five with
  // U{1..4} latents redrawn until they sum to 13, N = 4 one with 4, N = 3 none.
  function automatic void review_roles();
    int unsigned perm[NUM_MODULES];
    int unsigned tmp;
    int unsigned k;
    int unsigned group;
    int unsigned n_fill;
    int unsigned total;
    int unsigned sum;
    for (int m = 0; m < NUM_MODULES; m++) perm[m] = m;
    for (int m = NUM_MODULES - 1; m > 0; m--) begin
      k = rnd(m + 1);
      tmp = perm[m];
      perm[m] = perm[k];
      perm[k] = tmp;
    end
    group = (NUM_MODULES / 4 > 0) ? NUM_MODULES / 4 : 1;
    n_fill = NUM_MODULES - 1 - 2 * group;
    total = (n_fill == 1) ? FILL_MAX : 13;
    role_i = perm[0];
    role_q[perm[0]] = RoleI;
    for (int g = 0; g < group; g++) begin
      role_q[perm[1+g]] = RoleEven;
      role_q[perm[1+group+g]] = RoleOdd;
    end
    if (n_fill > 0) begin
      do begin
        sum = 0;
        for (int f = 0; f < n_fill; f++) begin
          k = perm[1+2*group+f];
          role_q[k] = RoleFill;
          fill_n_q[k] = (n_fill == 1) ? total : 1 + rnd(FILL_MAX);
          sum += fill_n_q[k];
        end
      end while (sum != total);
    end
  endfunction

  function automatic int unsigned plan_n(input int m, input int unsigned t);
    case (role_q[m])
      RoleI:    return NUM_LATENTS;
      RoleEven: return (t % 2 == 0) ? NUM_LATENTS : low_n();
      RoleOdd:  return (t % 2 == 1) ? NUM_LATENTS : low_n();
      default:  return fill_n_q[m];
    endcase
  endfunction

  // Quarantine part: a new subset of 1..min(5, N - 1) modules; the rest all full, or in every
  // other subset (by a coin) each full or a random class, so that N = 4 has partial rounds too.
  function automatic void new_quar_segment();
    int unsigned nq;
    int unsigned pick;
    bit mixed;
    seg_left_q = QUAR_SEG_MIN + rnd(QUAR_SEG_SPAN);
    mixed = rnd(2) != 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      cls_q[m] = (mixed && rnd(2) != 0) ? mod_class_e'(rnd(ClsQuar)) : ClsFull;
    end
    nq = 1 + rnd((NUM_MODULES - 1 < MAX_QUAR) ? NUM_MODULES - 1 : MAX_QUAR);
    while (nq > 0) begin
      pick = rnd(NUM_MODULES);
      if (cls_q[pick] != ClsQuar) begin
        cls_q[pick] = ClsQuar;
        nq--;
      end
    end
  endfunction

  function automatic real spread_of(input longint got[NUM_MODULES],
                                    input longint share[NUM_MODULES], input bit in_p[NUM_MODULES],
                                    output int unsigned n_in_p);
    real lo;
    real hi;
    real dev;
    lo = 0.0;
    hi = 0.0;
    n_in_p = 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (!in_p[m]) continue;
      dev = 6.0 * real'(got[m] - share[m]) / real'(share_unit());
      if (n_in_p == 0 || dev < lo) lo = dev;
      if (n_in_p == 0 || dev > hi) hi = dev;
      n_in_p++;
    end
    return hi - lo;
  endfunction

  function automatic void seg_close();
    int unsigned n_in_p;
    int unsigned n_tr;
    longint lo;
    longint hi;
    longint bits;
    real sp;
    sp = spread_of(seg_got, seg_share, seg_in_p, n_in_p);
    if (n_in_p > 0 && sp > seg_spread_max) seg_spread_max = sp;
    n_tr = 0;
    lo   = 0;
    hi   = 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (!seg_trunc_all[m]) continue;
      bits = 6 * seg_got[m] / share_unit();
      if (n_tr == 0 || bits < lo) lo = bits;
      if (n_tr == 0 || bits > hi) hi = bits;
      n_tr++;
    end
    if (n_tr > 1 && hi - lo > seg_a_max) seg_a_max = hi - lo;
    for (int m = 0; m < NUM_MODULES; m++) begin
      seg_got[m] = 0;
      seg_share[m] = 0;
      seg_in_p[m] = 0;
      seg_trunc_all[m] = 1'b1;
    end
  endfunction

  // Fairness sums of one crossing from the bench's own descriptors (steps 1-3 of Packer: x, q,
  // l, p, P) and the model's grants: fair share x_m outside P, l + p / |P| in P.
  function automatic void fair_update(input int unsigned t, input int hdr[NUM_MODULES],
                                      input int unsigned cnt[NUM_MODULES],
                                      input int granted[NUM_MODULES]);
    part_e  part;
    int     x       [NUM_MODULES];
    int     len;
    int     used;
    int     q;
    int     lvl;
    int     sum;
    int     p;
    int     np;
    int     base;
    int     winners;
    longint s;
    longint share;
    part = part_of(t);
    s = share_unit();
    used = 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      len  = (hdr[m] != 0) ? HDR_BITS : BASE_PKT_BITS + LATENT_BITS * cnt[m];
      x[m] = (len > GUARANTEE_BITS) ? cnt[m] - KEEP_MIN : 0;
      used += (len > GUARANTEE_BITS) ? BASE_PKT_BITS + LATENT_BITS * KEEP_MIN : len;
    end
    q   = (LINK_BITS - used) / LATENT_BITS;
    lvl = 0;
    forever begin
      sum = 0;
      for (int m = 0; m < NUM_MODULES; m++) sum += (x[m] < lvl + 1) ? x[m] : lvl + 1;
      if (lvl >= NUM_LATENTS || sum > q) break;
      lvl++;
    end
    sum = 0;
    np  = 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      sum += (x[m] < lvl) ? x[m] : lvl;
      np += (x[m] > lvl) ? 1 : 0;
    end
    p = (np == 0) ? 0 : q - sum;
    if (np > 0) fair_p_rounds[part]++;
    winners = 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      base = (x[m] < lvl) ? x[m] : lvl;
      if (x[m] > lvl && granted[m] == base + 1) winners++;
      else if (granted[m] != base) n_fair_bad++;
      share = (x[m] > lvl) ? longint'(lvl) * s + longint'(p) * s / longint'(np) : longint'(x[m]) * s;
      fair_got[part][m] += longint'(granted[m]) * s;
      fair_share[part][m] += share;
      if (x[m] > lvl) fair_in_p[part][m] = 1'b1;
      if (granted[m] >= x[m]) fair_trunc_all[part][m] = 1'b0;
      if (part == PartQuar) begin
        seg_got[m] += longint'(granted[m]) * s;
        seg_share[m] += share;
        if (x[m] > lvl) seg_in_p[m] = 1'b1;
        if (granted[m] >= x[m]) seg_trunc_all[m] = 1'b0;
      end
    end
    if (winners != p) n_fair_bad++;
    if (part == PartReview && x[role_i] > lvl) begin
      i_in_p++;
      i_won += (granted[role_i] > lvl) ? 1 : 0;
    end
  endfunction

  // Crossing metadata of aligned crossing t, made when its event is due at (t+1, 1).
  function automatic xing_meta_t make_xmeta(input int unsigned t);
    xing_meta_t meta;
    if (t != 0) begin
      bc_q = (bc_q + 1 >= ORBIT_LEN_RESET) ? 0 : bc_q + 1;
    end
    if (rnd(300) == 0) bc_q = rnd(ORBIT_LEN_RESET);  // BCR
    if (train_left_q > 0) begin
      train_left_q--;
    end
    if (rnd(150) == 0) train_left_q = 1 + rnd(TRAIN_MAX);  // LINK_RESET, restarts a window
    if (t >= num_xings) train_left_q = 0;  // scenario parts: no training, no RESYNC
    meta.valid = 1'b1;
    meta.bc = BC_BITS'(bc_q);
    meta.test = rnd(30) == 0;
    meta.resync = rnd(40) == 0 && !no_resync && t < num_xings;
    meta.train = train_left_q > 0;
    meta.report_corrected = 1'b0;  // filled from CTRL at the stamp
    return meta;
  endfunction

  // Descriptors of aligned crossing t; the model's frame goes to the expected list.
  function automatic void make_desc(input int unsigned t, output pkt_desc_t [NUM_MODULES-1:0] dsc,
                                    output xing_meta_t meta);
    int lat[NUM_MODULES*NUM_LATENTS];
    int pres[NUM_MODULES*NUM_LATENTS];
    int hdr[NUM_MODULES];
    int cfl[NUM_MODULES];
    int granted[NUM_MODULES];
    int unsigned words[LINK_WORDS];
    int unsigned value[NUM_LATENTS];
    int unsigned thr;
    int unsigned count;
    int unsigned rank;
    int is_train;
    longint unsigned lo;
    longint unsigned hi;
    int unsigned cnt[NUM_MODULES];
    bit chosen[NUM_LATENTS];
    int unsigned k;
    part_e part;
    part = part_of(t);
    if (part == PartRandom) begin
      if (seg_left_q == 0) new_segment();
    end else if (part == PartReview) begin
      if (t == num_xings) review_roles();
      for (int m = 0; m < NUM_MODULES; m++) begin
        cls_q[m]  = ClsExact;
        want_q[m] = plan_n(m, t);
      end
      seg_left_q = 1;
    end else begin
      if (t == num_xings + SCEN_XINGS || seg_left_q == 0) begin
        if (t != num_xings + SCEN_XINGS) seg_close();
        new_quar_segment();
        n_segs += (t < total_xings) ? 1 : 0;
      end
    end
    seg_left_q--;
    meta = xmeta_of[t];
    meta.report_corrected = report_corrected_q;
    for (int m = 0; m < NUM_MODULES; m++) begin
      case (cls_q[m])
        ClsFull:  thr = 0;
        ClsExact: thr = 0;
        ClsTies:  thr = rnd(4);
        ClsEmpty: thr = 2 ** LATENT_BITS - 1;
        default:  thr = rnd(2 ** LATENT_BITS);
      endcase
      if (cls_q[m] == ClsExact) begin  // want_q[m] latents at random places, the rest 0
        for (int n = 0; n < NUM_LATENTS; n++) chosen[n] = 1'b0;
        k = 0;
        while (k < want_q[m]) begin
          int unsigned j;
          j = rnd(NUM_LATENTS);
          if (!chosen[j]) begin
            chosen[j] = 1'b1;
            k++;
          end
        end
      end
      count = 0;
      for (int n = 0; n < NUM_LATENTS; n++) begin
        case (cls_q[m])
          ClsFull:  value[n] = 1 + rnd(2 ** LATENT_BITS - 1);
          ClsExact: value[n] = chosen[n] ? 1 + rnd(2 ** LATENT_BITS - 1) : 0;
          ClsTies:  value[n] = rnd(8);
          default:  value[n] = rnd(2 ** LATENT_BITS);
        endcase
        dsc[m].latent[n]  = LATENT_BITS'(value[n]);
        dsc[m].present[n] = value[n] > thr;
        count += (value[n] > thr) ? 1 : 0;
      end
      // rank among present: value descending, lower index first; absent ones get garbage
      for (int n = 0; n < NUM_LATENTS; n++) begin
        rank = 0;
        for (int j = 0; j < NUM_LATENTS; j++) begin
          if (j != n && value[j] > thr && (value[j] > value[n] || (value[j] == value[n] && j < n)))
            rank++;
        end
        dsc[m].rank[n] = RANK_BITS'(dsc[m].present[n] ? rank : rnd(2 ** RANK_BITS));
      end
      dsc[m].count = COUNT_BITS'(count);
      cnt[m] = count;
      dsc[m].header_only = cls_q[m] == ClsQuar ||
          (!heavy[m] && part == PartRandom && rnd(100) == 0);  // poisoned now and then
      dsc[m].len = LEN_BITS'(dsc[m].header_only ? HDR_BITS : BASE_PKT_BITS + LATENT_BITS * count);
      dsc[m].c_flag = report_corrected_q && rnd(4) == 0;
      for (int n = 0; n < NUM_LATENTS; n++) begin
        lat[NUM_LATENTS*m+n]  = int'(value[n]);
        pres[NUM_LATENTS*m+n] = int'(dsc[m].present[n]);
      end
      hdr[m] = int'(dsc[m].header_only);
      cfl[m] = int'(dsc[m].c_flag);
      if (part == PartRandom && (dsc[m].header_only || 32'(dsc[m].len) <= GUARANTEE_BITS))
        overloaded_all[m] = 1'b0;
    end
    is_train = trl_model_pack_frame(int'(meta.resync), int'(meta.train), int'(meta.bc), lat, pres,
                                    hdr, cfl, words, granted);
    if ((is_train != 0) != meta.train) begin
      $error("model: training %0d for a crossing with train %0d (t %0d)", is_train, meta.train, t);
    end
    exp_words[t] = words;
    exp_train[t] = is_train != 0;
    if (t >= total_xings) begin  // drives the stream to the end of the last frame only
      n_train_extra += is_train != 0 ? 1 : 0;
      return;
    end
    n_resync += meta.resync ? 1 : 0;
    n_train += is_train != 0 ? 1 : 0;
    fair_update(t, hdr, cnt, granted);
    if (part != PartRandom) return;
    // fairness over the modules overloaded in every crossing so far
    lo = '1;
    hi = 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      granted_sum[m] += longint'(granted[m]);
      if (heavy[m]) begin
        if (granted_sum[m] < lo) lo = granted_sum[m];
        if (granted_sum[m] > hi) hi = granted_sum[m];
      end
    end
    if (hi - lo > spread_max) spread_max = hi - lo;
  endfunction

  function automatic pkt_desc_t [NUM_MODULES-1:0] rand_descs();
    logic [NUM_MODULES*$bits(pkt_desc_t)-1:0] bits;
    for (int b = 0; b < $bits(bits); b++) bits[b] = rnd(2) != 0;
    return bits;
  endfunction

  // ---------------------------------------------------------------- driver
  int unsigned cur_x;
  int unsigned cur_p;
  bit running;
  pkt_desc_t [NUM_MODULES-1:0] desc_next;
  xing_meta_t xmeta_next;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("xings=%d", num_xings)) num_xings = 2000;
    if (num_xings > MAX_XINGS) num_xings = MAX_XINGS;
    hold_desc = $test$plusargs("hold_desc");
    no_resync = $test$plusargs("no_resync");
    no_dummy = $test$plusargs("no_dummy");
    no_scenarios = $test$plusargs("no_scenarios");
    total_xings = num_xings + (no_scenarios ? 0 : 2 * SCEN_XINGS);
    rng_q = 64'h9E3779B97F4A7C15 * (longint'(seed) + 1);
    rst_n = 1'b0;
    trl_model_pack_reset(NUM_MODULES);
    // two to three modules that are full in every crossing, for the fairness figure
    heavy = '0;
    while ($countones(heavy) < ((NUM_MODULES > 3) ? 3 : 2)) heavy[rnd(NUM_MODULES)] = 1'b1;
    for (int m = 0; m < NUM_MODULES; m++) begin
      overloaded_all[m] = 1'b1;
      granted_sum[m] = 0;
      seg_got[m] = 0;
      seg_share[m] = 0;
      seg_in_p[m] = 1'b0;
      seg_trunc_all[m] = 1'b1;
      for (int pt = 0; pt < PartCount; pt++) begin
        fair_got[pt][m] = 0;
        fair_share[pt][m] = 0;
        fair_in_p[pt][m] = 1'b0;
        fair_trunc_all[pt][m] = 1'b1;
      end
    end
    for (int pt = 0; pt < PartCount; pt++) fair_p_rounds[pt] = 0;
    seg_spread_max = 0.0;
    seg_a_max = 0;
    n_segs = 0;
    n_fair_bad = 0;
    i_in_p = 0;
    i_won = 0;
    seg_left_q = 0;
    train_left_q = 0;
    bc_q = 0;
    spread_max = 0;
    running = 1'b0;
    timing.locked = 1'b0;
    timing.phase = '0;
    timing.xing_start = 1'b0;
    timing.xing_slot = '0;
    timing.evt = '0;
    desc.valid = 1'b0;
    desc.desc = '0;
    desc.xmeta = '0;
    dummy_from = no_dummy ? DESC_XINGS : 1 + rnd(DESC_XINGS);
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3 + rnd(8)) @(posedge clk);
    for (int unsigned x = 0; x < total_xings + DESC_XINGS + 1; x++) begin
      for (int unsigned p = 0; p < CYCLES_PER_XING; p++) begin
        running <= 1'b1;
        cur_x <= x;
        cur_p <= p;
        timing.locked <= 1'b1;
        timing.phase <= PHASE_BITS'(p);
        timing.xing_start <= p == 0;
        timing.xing_slot <= SLOT_BITS'(x);
        if (p == EVT_PHASE && x >= 1) begin
          xmeta_of[x-1] = make_xmeta(x - 1);
          timing.evt <= xmeta_of[x-1];
        end
        if (p == DESC_PHASE && x >= DESC_XINGS) begin
          make_desc(x - DESC_XINGS, desc_next, xmeta_next);
          desc.valid <= 1'b1;
          desc.desc  <= desc_next;
          desc.xmeta <= xmeta_next;
        end else if (p == DESC_PHASE && x >= dummy_from) begin
          desc.valid <= 1'b1;
          desc.desc  <= rand_descs();
          desc.xmeta <= '0;
        end else begin
          // garbage between descriptors: the packer must take them on valid only
          desc.valid <= 1'b0;
          if (!hold_desc) desc.desc <= rand_descs();
        end
        @(posedge clk);
      end
    end
    // the descriptor stream never stops while running: end between two edges
    @(negedge clk);
    finish_run();
  end

  // ---------------------------------------------------------------- monitor
  int unsigned seen_words[LINK_WORDS];
  int unsigned n_frames;
  int unsigned n_mismatch;
  int unsigned n_sof_err;
  int unsigned n_drop;
  int unsigned n_mismatch_pack;

  function automatic string frame_str(input int unsigned words[LINK_WORDS]);
    string s;
    s = "";
    for (int w = 0; w < LINK_WORDS; w++) s = {s, $sformatf(" %04h", words[w])};
    return s;
  endfunction

  initial begin
    forever begin
      int t;
      @(posedge clk);
      if (!rst_n || !running) continue;
      t = int'(cur_x) - (DESC_XINGS + 1);
      if (lane_sof != (t >= 0 && cur_p == 0)) begin
        n_sof_err++;
        if (n_sof_err <= MAX_REPORTS) begin
          $display("tb_pack: seed %0d crossing %0d phase %0d: lane_sof %0d", seed, cur_x, cur_p,
                   lane_sof);
        end
      end
      if (health.train_drop) n_drop++;
      if (health.mismatch_pack) n_mismatch_pack++;
      if (t >= 0 && t < int'(total_xings)) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          seen_words[cur_p*NUM_LANES+l] = int'(lane_data[l]);
        end
        if (cur_p == LAST_PHASE) begin
          n_frames++;
          n_trunc += (!exp_train[t] && has_trunc(exp_words[t])) ? 1 : 0;
          if (seen_words != exp_words[t]) begin
            n_mismatch++;
            if (n_mismatch <= MAX_REPORTS) begin
              $display(
                  "tb_pack: MISMATCH N=%0d seed %0d aligned crossing %0d (train %0d resync %0d)",
                  NUM_MODULES, seed, t, exp_train[t], xmeta_of[t].resync);
              $display("  expected%s", frame_str(exp_words[t]));
              $display("  seen    %s", frame_str(seen_words));
            end
          end
        end
      end
    end
  end

  // Any T flag in an expected packet frame (walks the headers).
  function automatic bit has_trunc(input int unsigned words[LINK_WORDS]);
    int unsigned ptr;
    logic [2:1] flags;  // header T, Q
    int unsigned map;
    ptr = 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      flags = 2'(field(words, ptr, HDR_BITS) >> 1);
      ptr += HDR_BITS;
      if (flags[2]) return 1'b1;
      if (flags[1]) continue;
      map = field(words, ptr, MAP_BITS);
      ptr += MAP_BITS + LATENT_BITS * $countones(map);
    end
    return 1'b0;
  endfunction

  function automatic int unsigned field(input int unsigned words[LINK_WORDS],
                                        input int unsigned ptr, input int unsigned width);
    int unsigned v;
    v = 0;
    for (int unsigned b = ptr; b < ptr + width; b++) begin
      v = (v << 1) | ((b < LINK_BITS) ? ((words[b/LANE_BITS] >> (LANE_BITS - 1 - b % LANE_BITS)) & 1) : 0);
    end
    return v;
  endfunction

  // Figures (a) (spread of the quanta above K between modules truncated in every crossing of
  // the part) and (b) (fair-share deviation spread); returns 0 when a scenario part misses 100.
  function automatic bit fair_report();
    string names[PartCount] = '{"random (information)", "review case", "quarantine subsets"};
    int unsigned n_in_p;
    int unsigned n_tr;
    longint lo;
    longint hi;
    longint s;
    real sp;
    string devs;
    bit ok;
    ok = 1'b1;
    s  = share_unit();
    for (int pt = 0; pt < PartCount; pt++) begin
      if (pt != PartRandom && no_scenarios) continue;
      n_tr = 0;
      lo   = 0;
      hi   = 0;
      devs = "";
      for (int m = 0; m < NUM_MODULES; m++) begin
        devs = {
          devs,
          $sformatf(" %0d:%0.1f", m, 6.0 * real'(fair_got[pt][m] - fair_share[pt][m]) / real'(s))
        };
        if (!fair_trunc_all[pt][m]) continue;
        if (n_tr == 0 || 6 * fair_got[pt][m] / s < lo) lo = 6 * fair_got[pt][m] / s;
        if (n_tr == 0 || 6 * fair_got[pt][m] / s > hi) hi = 6 * fair_got[pt][m] / s;
        n_tr++;
      end
      sp = spread_of(fair_got[pt], fair_share[pt], fair_in_p[pt], n_in_p);
      $display(
          "tb_pack: fairness N=%0d seed %0d %s: (a) %0d modules truncated in every crossing, spread %0d bits; (b) fair-share deviation spread %0.1f bits over %0d modules in P, %0d partial rounds",
          NUM_MODULES, seed, names[pt], n_tr, hi - lo, sp, n_in_p, fair_p_rounds[pt]);
      $display("tb_pack:   deviation module:bits%s", devs);
      if (pt != PartRandom && ((n_tr > 1 && hi - lo > FAIR_TARGET) || sp > real'(FAIR_TARGET)))
        ok = 1'b0;
    end
    if (!no_scenarios) begin
      $display(
          "tb_pack: fairness N=%0d seed %0d review case: module i = %0d in P in %0d of %0d crossings, won %0d partial quanta; quarantine subsets: %0d, largest within one subset (a) %0d bits, (b) %0.1f bits",
          NUM_MODULES, seed, role_i, i_in_p, SCEN_XINGS, i_won, n_segs, seg_a_max, seg_spread_max);
      if (seg_spread_max > real'(FAIR_TARGET) || seg_a_max > FAIR_TARGET) ok = 1'b0;
    end
    return ok;
  endfunction

  task automatic finish_run();
    longint unsigned lo;
    longint unsigned hi;
    string mods;
    bit pass;
    lo   = '1;
    hi   = 0;
    mods = "";
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (overloaded_all[m]) begin
        mods = {mods, $sformatf(" %0d:%0d", m, granted_sum[m])};
        if (granted_sum[m] < lo) lo = granted_sum[m];
        if (granted_sum[m] > hi) hi = granted_sum[m];
      end
    end
    $display("tb_pack: fairness N=%0d seed %0d: quanta above K over %0d crossings, module:total%s;",
             NUM_MODULES, seed, num_xings, mods);
    $display("tb_pack:   spread at the end %0d, largest spread during the run %0d", hi - lo,
             spread_max);
    pass = n_mismatch == 0 && n_sof_err == 0 && n_drop >= n_train &&
        n_drop <= n_train + n_train_extra && n_mismatch_pack == 0 &&
        n_frames == total_xings && n_fair_bad == 0;
    if (!no_scenarios) begin
      seg_close();
      pass &= fair_report() && i_in_p == SCEN_XINGS;
    end else void'(fair_report());
    $display(
        "tb_pack N=%0d seed=%0d crossings=%0d frames=%0d training=%0d resync=%0d truncated=%0d mismatches=%0d sof_errors=%0d train_drop=%0d/%0d mismatch_pack=%0d grants_off_rule=%0d %s",
        NUM_MODULES, seed, total_xings, n_frames, n_train, n_resync, n_trunc, n_mismatch,
        n_sof_err, n_drop, n_train, n_mismatch_pack, n_fair_bad, pass ? "PASS" : "FAIL");
    if (!pass) $fatal(1, "tb_pack failed");
    $finish;
  endtask
endmodule
