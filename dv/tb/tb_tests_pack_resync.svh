// Packer tests with RESYNC: the fairness loads under RESYNC at fixed rates, and the deficit
// pattern of the deficit-rule review (case D2) with the RTL's deficits against the model's.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */
localparam int RESYNC_WINDOW = 4096;
localparam int DEFICIT_BITS = (NUM_MODULES == 12) ? 20 : 7;  // Packer, deficit table
localparam int DPAT_TAIL = 12;  // quarantined crossings after the pattern: D must hold

bit     resync_always_ovl[NUM_MODULES];  // L > G in every crossing of the window
int     resync_off_plan;  // frames of an active module with n != 12

// ================================================================ fairness with RESYNC
// One aligned crossing: the fairness sums of share_measure, L > G per module, and n = 12 on
// every active module (threshold 0, so n counts the latents above 0).
function automatic void resync_measure(input int t, input logic [NUM_MODULES-1:0] quar);
  int  len    [NUM_MODULES];
  int  ovl    [NUM_MODULES];
  int  granted[NUM_MODULES];
  int  lat    [NUM_LATENTS];
  real reals  [NUM_LATENTS];
  int  n;
  share_measure(t, 0);
  trl_model_grants(t, len, ovl, granted);
  for (int m = 0; m < NUM_MODULES; m++) begin
    if (ovl[m] == 0) resync_always_ovl[m] = 0;
    if (quar[m]) continue;
    trl_model_latents(t, m, lat, reals);
    n = 0;
    for (int k = 0; k < NUM_LATENTS; k++) n += (lat[k] > 0) ? 1 : 0;
    if (n != NUM_LATENTS) begin
      resync_off_plan++;
      share_fail($sformatf("fairness_resync: aligned %0d module %0d has %0d latents, planned 12",
                           t, m, n));
    end
  end
endfunction

// Spread of the bits above the guarantee over the modules flagged in sel.
function automatic void resync_spread(input bit sel[NUM_MODULES], output int count,
                                      output longint lo, output longint hi);
  longint s;
  longint bits;
  s = share_unit();
  count = 0;
  lo = 0;
  hi = 0;
  for (int m = 0; m < NUM_MODULES; m++) begin
    if (!sel[m]) continue;
    bits = 6 * share_got[m] / s;
    if (count == 0 || bits < lo) lo = bits;
    if (count == 0 || bits > hi) hi = bits;
    count++;
  end
endfunction

// RESYNC_WINDOW aligned crossings from the next one, RESYNC on the first and every period-th.
task automatic resync_window(input string name, input int period,
                             input logic [NUM_MODULES-1:0] quar);
  /*verilator no_inline_task*/
  int     t0;
  int     t;
  int     n_resync;
  int     n_trunc;
  int     n_ovl;
  int     n_in_p;
  longint lo_a;
  longint hi_a;
  longint lo_g;
  longint hi_g;
  real    dev;
  real    lo_b;
  real    hi_b;
  longint s;
  s = share_unit();
  share_clear();
  for (int m = 0; m < NUM_MODULES; m++) resync_always_ovl[m] = 1;
  resync_off_plan = 0;
  t0 = xing + 1;
  n_resync = 0;
  for (int x = t0; x < t0 + RESYNC_WINDOW; x += period) begin
    fc_sched[x] = FC_RESYNC;  // arrives in crossing x, acts on aligned crossing x
    n_resync++;
  end
  forever begin
    run_xings(1);
    t = xing - int'(LATENCY_XINGS) - 1;  // compared by the scoreboard at the end of t + 6
    if (t >= t0 && t < t0 + RESYNC_WINDOW) resync_measure(t, quar);
    if (t >= t0 + RESYNC_WINDOW - 1) break;
  end
  resync_spread(share_always_trunc, n_trunc, lo_a, hi_a);
  resync_spread(resync_always_ovl, n_ovl, lo_g, hi_g);
  n_in_p = 0;
  lo_b = 0.0;
  hi_b = 0.0;
  for (int m = 0; m < NUM_MODULES; m++) begin
    if (!share_in_p[m]) continue;
    dev = 6.0 * real'(share_got[m] - share_fair[m]) / real'(s);
    if (n_in_p == 0 || dev < lo_b) lo_b = dev;
    if (n_in_p == 0 || dev > hi_b) hi_b = dev;
    n_in_p++;
  end
  $display(
      "FIGURE fairness_resync: %s: %0d RESYNC in %0d crossings; %0d modules truncated in every crossing, bits above the guarantee %0d..%0d, spread %0d (target <= 100)",
      name, n_resync, share_frames, n_trunc, lo_a, hi_a, hi_a - lo_a);
  $display(
      "FIGURE fairness_resync: %s: L > G reading (for information): %0d modules with L > G in every crossing, bits above the guarantee %0d..%0d, spread %0d",
      name, n_ovl, lo_g, hi_g, hi_g - lo_g);
  $display(
      "FIGURE fairness_resync: %s: fair-share deviation over the %0d modules in P at least once %0.1f..%0.1f bits, spread %0.1f (target <= 100); %0d crossings with a partial round; %0d frames off the n = 12 plan",
      name, n_in_p, lo_b, hi_b, hi_b - lo_b, share_p_rounds, resync_off_plan);
  if (share_frames != RESYNC_WINDOW)
    fail($sformatf("fairness_resync: %s: window measured %0d frames", name, share_frames));
  if (n_trunc < 2) fail($sformatf("fairness_resync: %s: %0d modules truncated in every crossing, the load wants them all", name, n_trunc));
  if (hi_a - lo_a > 100)
    fail($sformatf("fairness_resync: %s: spread %0d above 100", name, hi_a - lo_a));
  if (n_in_p > 0 && hi_b - lo_b > 100.0)
    fail($sformatf("fairness_resync: %s: fair-share spread %0.1f above 100", name, hi_b - lo_b));
endtask

// Loads of the build, one window each: every active module saturated (n = 12 every crossing).
task automatic test_fairness_resync();
  /*verilator no_inline_task*/
  logic [NUM_MODULES-1:0] quar;
  int periods[$];
  int first_quar[$];  // 1: module 0 quarantined, the other modules full
  string who;
  string name;
  if (NUM_MODULES == 12) begin
    periods = '{255, 237, 3, 7};
    first_quar = '{0, 0, 0, 1};
  end else begin
    periods = '{227};
    first_quar = '{0};
  end
  set_traffic(TR_SAT, 0.0, 0.0);
  foreach (periods[k]) begin
    quar = '0;
    quar[0] = first_quar[k][0];
    set_state(quar, '0);
    run_xings(2);
    if (quar[0]) who = "module 0 quarantined, the rest";
    else who = "all";
    name = $sformatf("%s full, RESYNC every %0d", who, periods[k]);
    resync_window(name, periods[k], quar);
  end
  $display("FIGURE fairness_resync: packets within their guarantee truncated: %0d (target 0)",
           fair_violations);
endtask

task automatic run_fairness_resync();
  /*verilator no_inline_task*/
  set_traffic(TR_SAT, 0.0, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  bring_up();
  load_contexts(CTX_POSITIVE, 0);
  for (int m = 0; m < NUM_MODULES; m++) share_thr[m] = 0;
  lock(FC_IDLE);
  test_fairness_resync();
  finish_test();
endtask

// ================================================================ deficit pattern (case D2)
// From reset: one crossing with every module at n = 12 (|P| = N, p = 2), then crossings in which
// P is the modules that have not won yet, with p = 1, down to |P| = 2. The others send a
// header (quarantined) or their low count within the guarantee; the mix is searched per
// crossing so that p = 1. Low counts (latents on at zero input) are chosen so that a mix exists.
int     dpat_low_n  [NUM_MODULES];
// model deficits, in 1/S quantum, after each aligned crossing that changed them (N per change)
longint dpat_exp    [$];
int     dpat_exp_t  [$];  // its aligned crossing
// RTL deficits at each change (N per change), and the crossing it was seen in
longint dpat_rtl    [$];
int     dpat_rtl_x  [$];
int     dpat_matched = 0;  // changes compared in order
longint dpat_rtl_last[NUM_MODULES];
longint dpat_model_last[NUM_MODULES];
longint dpat_pred   [NUM_MODULES];  // deficits by the Packer rule, for the plan
logic [NUM_MODULES-1:0] dpat_pred_win[int];  // planned winners per aligned crossing
int     dpat_lag_min = 1000;  // crossings from the aligned crossing to its RTL change
int     dpat_lag_max = -1;
longint dpat_abs_max = 0;  // largest |D| the RTL held
longint dpat_model_abs_max = 0;  // and the model

// Contexts: POSITIVE (zero input gives 0), latents 0..low-1 biased U{1..3} output LSB, so a
// module on zero input has n = low and on saturated input n = 12.
task automatic dpat_load_contexts();
  /*verilator no_inline_task*/
  int unsigned     img       [CTX_IMAGE_WORDS];
  longint unsigned state;
  longint unsigned bias_state;
  int              low_large [4] = '{1, 4, 2, 4};
  int              low_small [4] = '{3, 8, 0, 0};
  for (int m = 0; m < NUM_MODULES; m++) begin
    dpat_low_n[m] = (NUM_MODULES == 12) ? low_large[m%4] : low_small[m%4];
    state = seed_state(seed, 32'h1000 + m);
    gen_context(state, CTX_POSITIVE, 0);
    bias_state = seed_state(seed, 32'h1100 + m);
    for (int n = 0; n < NUM_LATENTS; n++)
      ctx_bias[4+n] = (n < dpat_low_n[m]) ? lcg_range(bias_state, 1, 3) << ctx_sh2 : 0;
    pack_context(img);
    bank_load(m, img);
    share_thr[m] = 0;
  end
endtask

// Quarantine mask of the modules outside P such that p = want (Packer steps 1-3 on the planned
// lengths: P saturated, x = 12 - K; the others 16 bits or 28 + 6 low). 0 when none exists.
function automatic bit dpat_plan(input bit in_p[NUM_MODULES], input int want,
                                 output logic [NUM_MODULES-1:0] quar);
  int others[$];
  int k;
  int used;
  int q;
  int lvl;
  int x;
  x = NUM_LATENTS - KEEP_MIN;
  k = 0;
  for (int m = 0; m < NUM_MODULES; m++) begin
    if (in_p[m]) k++;
    else others.push_back(m);
  end
  for (int sub = 0; sub < (1 << others.size()); sub++) begin
    used = k * (BASE_PKT_BITS + LATENT_BITS * KEEP_MIN);
    foreach (others[i])
      used += sub[i] ? HDR_BITS : BASE_PKT_BITS + LATENT_BITS * dpat_low_n[others[i]];
    q = (int'(LINK_BITS) - used) / int'(LATENT_BITS);
    lvl = 0;
    while (lvl < x && k * (lvl + 1) <= q) lvl++;
    if (lvl >= x || q - k * lvl != want) continue;
    quar = '0;
    foreach (others[i]) quar[others[i]] = sub[i];
    return 1;
  end
  quar = '0;
  return 0;
endfunction

function automatic void dpat_rtl_deficits(output longint d[NUM_MODULES], output bit copies_equal);
  logic [NUM_MODULES*DEFICIT_BITS-1:0] c0;
  logic [DEFICIT_BITS-1:0] v;
`ifdef TB_TOP_NETLIST
  c0 = '0;
  copies_equal = 0;
`else
  c0 = dut.u_pack.u_alloc.u_deficit.copy_q[0];
  copies_equal = c0 == dut.u_pack.u_alloc.u_deficit.copy_q[1] &&
      c0 == dut.u_pack.u_alloc.u_deficit.copy_q[2];
`endif
  for (int m = 0; m < NUM_MODULES; m++) begin
    v = c0[DEFICIT_BITS*m+:DEFICIT_BITS];
    d[m] = longint'($signed(v));
  end
endfunction

function automatic string dpat_str(input longint d[NUM_MODULES]);
  string s;
  s = "";
  for (int m = 0; m < NUM_MODULES; m++) s = {s, $sformatf(" %0d", d[m])};
  return s;
endfunction

// Per cycle: each change of the RTL deficits is queued with its crossing.
function automatic void dpat_sample();
  longint d[NUM_MODULES];
  bit same;
  bit copies_equal;
  dpat_rtl_deficits(d, copies_equal);
  if (!copies_equal) fail("deficit_pattern: the three copies of u_deficit differ");
  same = 1;
  for (int m = 0; m < NUM_MODULES; m++) begin
    if (d[m] != dpat_rtl_last[m]) same = 0;
    if (d[m] > dpat_abs_max) dpat_abs_max = d[m];
    if (-d[m] > dpat_abs_max) dpat_abs_max = -d[m];
  end
  if (same) return;
  for (int m = 0; m < NUM_MODULES; m++) dpat_rtl_last[m] = d[m];
  for (int m = 0; m < NUM_MODULES; m++) dpat_rtl.push_back(d[m]);
  dpat_rtl_x.push_back(xing);
endfunction

// The RTL's changes against the model's, in order; a model change whose RTL change has not come
// by the time the model gives it (crossing t + 7) fails.
function automatic void dpat_compare();
  longint d[NUM_MODULES];
  longint e[NUM_MODULES];
  int t;
  int x;
  while (dpat_exp_t.size() != 0 && dpat_rtl_x.size() != 0) begin
    for (int m = 0; m < NUM_MODULES; m++) d[m] = dpat_rtl.pop_front();
    x = dpat_rtl_x.pop_front();
    for (int m = 0; m < NUM_MODULES; m++) e[m] = dpat_exp.pop_front();
    t = dpat_exp_t.pop_front();
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (d[m] != e[m]) begin
        fail($sformatf("deficit_pattern: RTL deficits changed to%s in crossing %0d, the model's after aligned %0d are%s",
                       dpat_str(d), x, t, dpat_str(e)));
        break;
      end
    end
    if (x < t + 5) fail($sformatf("deficit_pattern: deficits of aligned %0d seen in crossing %0d, before its descriptors", t, x));
    if (x - t < dpat_lag_min) dpat_lag_min = x - t;
    if (x - t > dpat_lag_max) dpat_lag_max = x - t;
    dpat_matched++;
  end
  while (dpat_exp_t.size() != 0) begin
    for (int m = 0; m < NUM_MODULES; m++) e[m] = dpat_exp.pop_front();
    t = dpat_exp_t.pop_front();
    fail($sformatf("deficit_pattern: the model's deficits after aligned %0d%s not in the RTL by crossing %0d",
                   t, dpat_str(e), xing));
  end
endfunction

// Model deficits after aligned crossing t (trl_model_deficits), and the same from the model's
// grants by the Packer rule: D = fair share - granted, share_measure's sums since reset. Called
// once frame t has been compared, so the model has every input and state of it.
function automatic void dpat_model_step(input int t);
  int deficit[NUM_MODULES];
  longint d[NUM_MODULES];
  logic [NUM_MODULES-1:0] won;
  bit changed;
  share_measure(t, 0);
  trl_model_deficits(t, deficit);
  changed = 0;
  won = '0;
  for (int m = 0; m < NUM_MODULES; m++) begin
    d[m] = longint'(deficit[m]);
    if (d[m] != share_fair[m] - share_got[m])
      fail($sformatf("deficit_pattern: aligned %0d module %0d: model D %0d, from its grants %0d",
                     t, m, d[m], share_fair[m] - share_got[m]));
    if (d[m] != dpat_model_last[m]) changed = 1;
    if (d[m] > dpat_model_abs_max) dpat_model_abs_max = d[m];
    if (-d[m] > dpat_model_abs_max) dpat_model_abs_max = -d[m];
    won[m] = d[m] < dpat_model_last[m];
    dpat_model_last[m] = d[m];
  end
  if (dpat_pred_win.exists(t)) begin
    $display("INFO deficit_pattern: aligned %0d: winners %b (planned %b), model D%s", t, won,
             dpat_pred_win[t], dpat_str(d));
    if (won != dpat_pred_win[t])
      fail($sformatf("deficit_pattern: aligned %0d: model winners %b, planned %b", t, won,
                     dpat_pred_win[t]));
  end
  if (changed) begin
    for (int m = 0; m < NUM_MODULES; m++) dpat_exp.push_back(d[m]);
    dpat_exp_t.push_back(t);
  end
  dpat_compare();
endfunction

// Winners of pattern crossing c by the Packer rule (p largest D in P, ties in rotated order from
// s = c - t_first after the RESYNC), and the deficit update; the winners leave P.
function automatic int dpat_predict(input int c, input int t_first, input int want,
                                    inout bit in_p[NUM_MODULES]);
  logic [NUM_MODULES-1:0] win;
  int np;
  int best;
  int m;
  longint s;
  s = share_unit();
  np = 0;
  for (int k = 0; k < NUM_MODULES; k++) np += in_p[k] ? 1 : 0;
  win = '0;
  for (int w = 0; w < want; w++) begin
    best = -1;
    for (int k = 0; k < NUM_MODULES; k++) begin
      m = (c - t_first + k) % NUM_MODULES;
      if (in_p[m] && !win[m] && (best < 0 || dpat_pred[m] > dpat_pred[best])) best = m;
    end
    if (best >= 0) win[best] = 1'b1;
  end
  for (int k = 0; k < NUM_MODULES; k++) begin
    if (!in_p[k]) continue;
    dpat_pred[k] += longint'(want) * s / longint'(np) - (win[k] ? s : 0);
    if (win[k]) in_p[k] = 0;
  end
  dpat_pred_win[c] = win;
  return np - want;
endfunction

task automatic test_deficit_pattern();
  /*verilator no_inline_task*/
  bit in_p[NUM_MODULES];
  logic [NUM_MODULES-1:0] quar;
  int t_first;
  int t_last;
  int size_p;
  int want;
  longint s;
  longint d_max;
  s = share_unit();
`ifndef TB_TOP_NETLIST
  if ($bits(dut.u_pack.u_alloc.u_deficit.copy_q[0]) != NUM_MODULES * DEFICIT_BITS)
    fail($sformatf("deficit_pattern: u_deficit has %0d bits, the deficit table gives %0d x %0d",
                   $bits(dut.u_pack.u_alloc.u_deficit.copy_q[0]), NUM_MODULES, DEFICIT_BITS));
`endif
  share_clear();
  for (int m = 0; m < NUM_MODULES; m++) begin
    in_p[m] = 1;
    dpat_rtl_last[m] = 0;
    dpat_model_last[m] = 0;
    tr_mode[m] = TR_ZERO;
  end
  t_first = 20;  // every module quarantined until then: no partial round, D = 0
  fc_sched[t_first] = FC_RESYNC;  // s = 0 on the first crossing of the pattern
  t_last = -1;
  want = 2;
  size_p = NUM_MODULES;
  // Cycle by cycle: after the tick (xing, phase) is the next cycle to drive. On phase 0 frame
  // xing - 7 has been compared, so the model's deficits of it are final; on phase 7 the state of
  // frame xing is in (phase 5) and the next crossing is planned from the predicted winners.
  forever begin
    tick();
    dpat_sample();
    if (phase == 0 && xing >= int'(LATENCY_XINGS) + 1) dpat_model_step(xing - int'(LATENCY_XINGS) - 1);
    if (t_last >= 0 && xing >= t_last + DPAT_TAIL) break;
    if (phase != 7) continue;
    if (xing >= t_first && t_last < 0) begin
      size_p = dpat_predict(xing, t_first, want, in_p);
      want = 1;
      if (size_p < 2) t_last = xing;
    end
    if (xing + 1 >= t_first && t_last < 0) begin
      if (!dpat_plan(in_p, want, quar)) begin
        fail($sformatf("deficit_pattern: no length mix gives p = %0d with |P| = %0d", want,
                       size_p));
        t_last = xing;
        quar = '1;
      end
      for (int m = 0; m < NUM_MODULES; m++) tr_mode[m] = in_p[m] ? TR_SAT : TR_ZERO;
    end else begin
      quar = '1;
      for (int m = 0; m < NUM_MODULES; m++) tr_mode[m] = TR_ZERO;
    end
    sched_quar[xing+1] = quar;
    sched_sel[xing+1]  = '0;
  end
  run_xings(1);
  d_max = dpat_model_abs_max;
  if (dpat_rtl_x.size() != 0)
    fail($sformatf("deficit_pattern: %0d RTL deficit changes the model does not have, the first in crossing %0d",
                   dpat_rtl_x.size(), dpat_rtl_x[0]));
  $display(
      "FIGURE deficit_pattern: %0d crossings of the pattern (aligned %0d..%0d), %0d deficit changes compared, RTL change %0d..%0d crossings after its aligned crossing",
      t_last - t_first + 1, t_first, t_last, dpat_matched, dpat_lag_min, dpat_lag_max);
  $display(
      "FIGURE deficit_pattern: largest |D| / S reached: RTL %0.3f (%0d, S = %0d), model %0.3f; bound B = (N - 1) S / 2 = %0d (%0.1f S)",
      real'(dpat_abs_max) / real'(s), dpat_abs_max, s, real'(d_max) / real'(s),
      (NUM_MODULES - 1) * s / 2, real'(NUM_MODULES - 1) / 2.0);
  if (2 * dpat_abs_max > (NUM_MODULES - 1) * s)
    fail($sformatf("deficit_pattern: |D| %0d above the bound (N - 1) S / 2", dpat_abs_max));
  $display("INFO deficit_pattern: final deficits RTL%s, model%s", dpat_str(dpat_rtl_last),
           dpat_str(dpat_model_last));
endtask

task automatic run_deficit_pattern();
  /*verilator no_inline_task*/
  set_traffic(TR_ZERO, 0.0, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  bring_up();
  dpat_load_contexts();
  lock(FC_IDLE);
  test_deficit_pattern();
  finish_test();
endtask

function automatic bit pack_resync_test_known(input string name);
  return name == "fairness_resync" || name == "deficit_pattern";
endfunction

task automatic run_pack_resync_test(input string name);
  /*verilator no_inline_task*/
  if (name == "fairness_resync") run_fairness_resync();
  else run_deficit_pattern();
endtask
/* verilator lint_on WIDTHEXPAND */
