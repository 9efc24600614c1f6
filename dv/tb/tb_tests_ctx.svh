// Context store tests (Context store operations): commit, quarantine, clear, upsets, watchdogs.
// Each drives the context store over the register bus backdoor (u_i2c.reg_bus, Test access) and
// compares every lane frame and register read with the model; other backdoors are named per test.

// Register addresses (16 bits) and codes (8 bits) of the package are passed as int.
/* verilator lint_off WIDTHEXPAND */

// ================================================================ cover: per-crossing crosses
// commit state x the target's frame quarantined or not x fast-command class x clear busy x
// training, from the model's CTX_STATUS after step t and frame t. Which bank an unquarantined
// target frame reads is fixed by the state (staging in SWAP and COPY, its own bank otherwise:
// Commit timing) and checked by a_view_bank, so the cross does not split it: as a coordinate it
// made 168 of 504 bins impossible.
localparam int COV_STATES = 7;
localparam int COV_TARGET = 2;
localparam int COV_FC = 6;
localparam int COV_BINS = COV_STATES * COV_TARGET * COV_FC * 2 * 2;
int cov_hits[COV_BINS];
int cov_samples = 0;

// The same cross as a cover group: bins by name in the coverage data, merged over the test list
// by verilator_coverage (make coverage). Bin names are unique across the coverpoints.
covergroup cg_ctx_t with function sample (int state, int target, int fc, bit clear_busy, bit training);
  st: coverpoint state {
    bins idle = {0}; bins loading = {1}; bins checking = {2}; bins armed = {3}; bins swap = {4};
    bins copy = {5}; bins ret = {6};
  }
  tg: coverpoint target {bins quar = {0}; bins active = {1};}
  fcc: coverpoint fc {
    bins fc_none = {0}; bins bcr = {1}; bins resync = {2}; bins test = {3}; bins link_reset = {4};
    bins invalid = {5};
  }
  clr: coverpoint clear_busy {bins clr_idle = {0}; bins clr_busy = {1};}
  tr: coverpoint training {bins tr_off = {0}; bins tr_on = {1};}
  ctx: cross st, tg, fcc, clr, tr;
endgroup
cg_ctx_t cg_ctx = new;
// Frames of aligned crossings [cov_off_from, cov_off_to) are not sampled: a forced commit state
// (Test access) is none the FSM reaches, and the cross's exclusions say so.
int cov_off_from = 0;
int cov_off_to = 0;

function automatic void cover_sample(input int t, input int train);
  int unsigned sts;
  int          info[4];
  int          cs;
  int          tm;
  int          ts;
  int          fcc;
  int          idx;
  sts = trl_model_ctx_status_at(t);
  cs  = int'(sts & 7);
  fcc = fc_class_at.exists(t) ? fc_class_at[t] : 0;
  fc_class_at.delete(t);
  if (cs >= COV_STATES || (t >= cov_off_from && t < cov_off_to)) return;
  tm = int'((sts >> CTXS_TARGET_LSB) & 15);
  if (tm >= NUM_MODULES) tm = 0;
  trl_model_frame_info(t, tm, info);
  ts = (info[0] != 0) ? 0 : 1;
  idx = (((cs * COV_TARGET + ts) * COV_FC + fcc) * 2 + int'(sts[CTXS_CLEAR_BUSY])) * 2 +
      int'(train != 0);
  cov_hits[idx]++;
  cov_samples++;
  cg_ctx.sample(cs, ts, fcc, sts[CTXS_CLEAR_BUSY], train != 0);
endfunction

function automatic void cover_print();
  int hit;
  bit seen_cs[COV_STATES];
  bit seen_ts[COV_TARGET];
  bit seen_fc[COV_FC];
  bit seen_cb[2];
  bit seen_tr[2];
  int n_cs;
  int n_ts;
  int n_fc;
  int n_cb;
  int n_tr;
  int r;
  string hit_list;
  hit = 0;
  hit_list = "";
  for (int i = 0; i < COV_BINS; i++) begin
    if (cov_hits[i] == 0) continue;
    hit++;
    hit_list = {hit_list, $sformatf(" %0d:%0d", i, cov_hits[i])};
    r = i;
    seen_tr[r%2] = 1;
    r /= 2;
    seen_cb[r%2] = 1;
    r /= 2;
    seen_fc[r%COV_FC] = 1;
    r /= COV_FC;
    seen_ts[r%COV_TARGET] = 1;
    r /= COV_TARGET;
    seen_cs[r] = 1;
  end
  n_cs = 0;
  n_ts = 0;
  n_fc = 0;
  n_cb = 0;
  n_tr = 0;
  foreach (seen_cs[i]) n_cs += int'(seen_cs[i]);
  foreach (seen_ts[i]) n_ts += int'(seen_ts[i]);
  foreach (seen_fc[i]) n_fc += int'(seen_fc[i]);
  foreach (seen_cb[i]) n_cb += int'(seen_cb[i]);
  foreach (seen_tr[i]) n_tr += int'(seen_tr[i]);
  $display(
      "COVER ctx cross %0d/%0d (commit state x target frame x fc x clear busy x training, %0d crossings): states %0d/%0d, target %0d/%0d, fc %0d/%0d, clear busy %0d/2, training %0d/2",
      hit, COV_BINS, cov_samples, n_cs, COV_STATES, n_ts, COV_TARGET, n_fc, COV_FC, n_cb, n_tr);
  // Hit bins by index (row-major over the dims) for the merge over the test list.
  $display("COVBINS ctx dims %0d,%0d,%0d,2,2 samples %0d hits%s", COV_STATES, COV_TARGET, COV_FC,
           cov_samples, hit_list);
endfunction

// ================================================================ frame hooks
// Replay: frames of one run recorded by aligned crossing, a rerun of the seed compared with them.
typedef enum int {
  REC_NONE,
  REC_RECORD,
  REC_COMPARE
} rec_mode_e;
rec_mode_e rec_mode = REC_NONE;
logic [LINK_BITS-1:0] rec_frame[int];
int rec_from = 0;  // aligned crossings compared: [rec_from, rec_to)
int rec_to = 0;
int rec_compared = 0;
int rec_differ = 0;

// Isolation: packets of the baseline run per (frame, module); other modules of a rerun compared.
typedef struct packed {
  logic [HDR_BITS-1:0] hdr;
  logic [NUM_LATENTS-1:0] pres;
  logic [NUM_LATENTS-1:0][LATENT_BITS-1:0] lat;
} pkt_rec_t;
rec_mode_e pkt_mode = REC_NONE;
pkt_rec_t pkt_rec[int];
int iso_module = -1;  // module left out of the comparison
int iso_equal = 0;
int iso_subset = 0;
int iso_bad = 0;

// C flags: frames [c_from, c_to) counted, DUT headers against the model's corrected frames.
int c_from = 0;
int c_to = 0;
int c_dut = 0;
int c_model = 0;

// Q of one module per frame, as sent.
int qtrack_module = -1;
bit q_seen[int];

function automatic logic [LINK_BITS-1:0] seen_flat();
  logic [LINK_BITS-1:0] f;
  for (int w = 0; w < int'(LINK_WORDS); w++) f[LANE_BITS*w+:LANE_BITS] = seen_words[w];
  return f;
endfunction

function automatic pkt_rec_t pkt_of(input int m);
  pkt_rec_t p;
  p.hdr  = (dec_hdr[m] < 0) ? '1 : HDR_BITS'(dec_hdr[m]);
  p.pres = NUM_LATENTS'(dec_pres[m]);
  for (int n = 0; n < NUM_LATENTS; n++)
  p.lat[n] = LATENT_BITS'((dec_lat[m][n] < 0) ? 0 : dec_lat[m][n]);
  return p;
endfunction

// Other modules of an isolation rerun: equal where neither run truncated the packet, else one
// packet's latents a subset of the other's, same values; module, BC, Q and C always equal.
function automatic void iso_compare(input int t);
  pkt_rec_t a;
  pkt_rec_t b;
  logic [NUM_LATENTS-1:0] both;
  bit ok;
  for (int m = 0; m < NUM_MODULES; m++) begin
    if (m == iso_module || !pkt_rec.exists(16 * t + m)) continue;
    a  = pkt_rec[16*t+m];
    b  = pkt_of(m);
    ok = a.hdr[15:3] == b.hdr[15:3] && a.hdr[1:0] == b.hdr[1:0];
    if (!a.hdr[2] && !b.hdr[2]) begin
      ok = ok && a.pres == b.pres && a.lat == b.lat;
      if (ok) iso_equal++;
    end else begin
      both = a.pres & b.pres;
      ok   = ok && ((a.pres & ~b.pres) == '0 || (b.pres & ~a.pres) == '0);
      for (int n = 0; n < NUM_LATENTS; n++) if (both[n]) ok = ok && a.lat[n] == b.lat[n];
      if (ok) iso_subset++;
    end
    if (!ok) begin
      iso_bad++;
      if (iso_bad <= 4) begin
        fail($sformatf(
             "isolation: module %0d frame %0d: baseline hdr %04h pres %03h, rerun %s",
             m,
             t,
             a.hdr,
             a.pres,
             packet_str(
                 m
             )
             ));
      end
    end
  end
endfunction

function automatic void ctx_frame_hook(input int t, input int train);
  logic [LINK_BITS-1:0] f;
  int info[4];
  cover_sample(t, train);
  if (rec_mode == REC_NONE && pkt_mode == REC_NONE && qtrack_module < 0 &&
      !(t >= c_from && t < c_to))
    return;
  decode_frame(seen_words);
  if (rec_mode != REC_NONE && t >= rec_from && t < rec_to) begin
    f = seen_flat();
    if (rec_mode == REC_RECORD) rec_frame[t] = f;
    else if (rec_frame.exists(t)) begin
      rec_compared++;
      if (rec_frame[t] != f) begin
        rec_differ++;
        if (rec_differ <= 4) fail($sformatf("replay: frame of aligned crossing %0d differs", t));
      end
    end
  end
  if (train == 0) begin
    if (pkt_mode == REC_RECORD) begin
      for (int m = 0; m < NUM_MODULES; m++) pkt_rec[16*t+m] = pkt_of(m);
    end else if (pkt_mode == REC_COMPARE) begin
      iso_compare(t);
    end
    if (t >= c_from && t < c_to) begin
      for (int m = 0; m < NUM_MODULES; m++) begin
        c_dut += int'(dec_hdr[m] >= 0 && dec_hdr[m][0]);
        trl_model_frame_info(t, m, info);
        c_model += int'(info[2] != 0);
      end
    end
    if (qtrack_module >= 0 && dec_hdr[qtrack_module] >= 0) q_seen[t] = dec_hdr[qtrack_module][1];
  end
endfunction

// ================================================================ context operations
int orb_len = ORBIT_LEN_RESET;
int orb_b0 = 0;  // aligned crossing with BC = 0 after orbit_setup

function automatic int unsigned ctx_word(input int op, input int arg);
  return (int'(arg) << CTX_ARG_LSB) | op;
endfunction

// Picks a string (a ternary of two literals would pad the shorter one as packed bits).
function automatic string pick(input bit c, input string a, input string b);
  return c ? a : b;
endfunction

function automatic int st_of(input int unsigned v);
  return int'(v & 7);
endfunction

function automatic int result_of(input int unsigned v);
  return int'((v >> CTXS_RESULT_LSB) & 255);
endfunction

function automatic int step_of(input reg_op r);
  return (r.req_phase == CYCLES_PER_XING - 1) ? r.req_xing + 1 : r.req_xing;
endfunction

function automatic string state_name(input int s);
  case (s)
    0: return "IDLE";
    1: return "LOADING";
    2: return "CHECKING";
    3: return "ARMED";
    4: return "SWAP";
    5: return "COPY";
    6: return "RETURN";
    default: return "?";
  endcase
endfunction

task automatic ctx_cmd(input int op, input int arg, input int expect_code = 0);
  /*verilator no_inline_task*/
  reg_write(REG_CTX_CMD, ctx_word(op, arg), expect_code);
endtask

// Command requested on (x, p) (or later while the bus or the model's settle rule holds it).
task automatic ctx_cmd_at(input int x, input int p, input int op, input int arg,
                          input int expect_code, output reg_op r);
  /*verilator no_inline_task*/
  r = reg_at(x, p, 1, REG_CTX_CMD, ctx_word(op, arg), expect_code);
  reg_wait_done(r);
endtask

task automatic ctx_status(output int unsigned v);
  /*verilator no_inline_task*/
  reg_read(REG_CTX_STATUS, v, 0);
endtask

// CTX_STATUS polled on phase 2 of every crossing until STATE is want (a stable state: IDLE or
// LOADING). A step's change may show one crossing late (crossing resolution), so the fields are
// taken from a second read two crossings later; poll_hit_xing is the crossing of the first.
int poll_hit_xing;

task automatic do_poll_state(input int want, input int max_xings, output int unsigned v);
  /*verilator no_inline_task*/
  int stop;
  stop = xing + max_xings;
  forever begin
    ctx_status(v);
    if (st_of(v) == want) begin
      poll_hit_xing = xing;
      run_to(xing + 2, 2);
      ctx_status(v);
      if (st_of(v) != want)
        fail($sformatf(
             "CTX_STATUS %08h: STATE %s two crossings after %s",
             v,
             state_name(
                 st_of(v)
             ),
             state_name(
                 want
             )
             ));
      return;
    end
    if (xing >= stop) begin
      fail($sformatf(
           "CTX_STATUS %08h: STATE %s after %0d crossings, expected %s",
           v,
           state_name(
               st_of(v)
           ),
           max_xings,
           state_name(
               want
           )
           ));
      return;
    end
    run_to(xing + 1, 2);
  end
endtask

// CTX_STATUS polled until CLEAR_BUSY reads 0; n_busy counts the reads with it 1.
task automatic do_poll_clear_free(input int max_xings, output int unsigned v, output int n_busy);
  /*verilator no_inline_task*/
  int stop;
  stop   = xing + max_xings;
  n_busy = 0;
  forever begin
    ctx_status(v);
    if (!v[CTXS_CLEAR_BUSY]) return;
    n_busy++;
    if (xing >= stop) begin
      fail($sformatf("CTX_STATUS %08h: CLEAR_BUSY after %0d crossings", v, max_xings));
      return;
    end
  end
endtask

// CLEAR applied at step k: CTX_STATUS polled from crossing k + 2 (earlier reads may still show
// the last clear) until CLEAR_DONE reads 1 with CLEAR_BUSY 0.
task automatic do_poll_clear_done(input int k, input int max_xings, output int unsigned v,
                                  output int n_busy);
  /*verilator no_inline_task*/
  int stop;
  run_to(k + 2, 1);
  stop   = xing + max_xings;
  n_busy = 0;
  forever begin
    ctx_status(v);
    if (v[CTXS_CLEAR_DONE] && !v[CTXS_CLEAR_BUSY]) return;
    n_busy += int'(v[CTXS_CLEAR_BUSY]);
    if (xing >= stop) begin
      fail($sformatf(
           "CTX_STATUS %08h: clear not done %0d crossings after its step %0d", v, max_xings + 2, k
           ));
      return;
    end
  end
endtask

// Context image from its own stream (salt); profile -1 draws SIGNED, POSITIVE or WIDE.
task automatic do_make_image(input int unsigned salt, input int profile,
                             output int unsigned img[CTX_IMAGE_WORDS]);
  /*verilator no_inline_task*/
  longint unsigned state;
  int p;
  int thr;
  state = seed_state(seed, salt);
  p = (profile < 0) ? lcg_range(state, 0, 2) : profile;
  thr = lcg_range(state, 0, 3);
  gen_context(state, ctx_profile_e'(p), thr);
  pack_context(img);
endtask

// STAGE m and wait for LOADING with the staging clear done.
task automatic do_stage_open(input int m);
  /*verilator no_inline_task*/
  int unsigned v;
  int n_busy;
  ctx_cmd(CTX_OP_STAGE, m, 0);
  run_to(xing + 1, 2);
  do_poll_state(CS_LOADING, 4, v);
  do_poll_clear_free(4, v, n_busy);
endtask

// Staging words over the register bus (one write a crossing) or by the context backdoor, then
// STAGE_CRC over the bus.
task automatic do_stage_fill(input int unsigned img[CTX_IMAGE_WORDS], input bit by_bus);
  /*verilator no_inline_task*/
  if (by_bus) begin
    for (int w = 0; w < CTX_IMAGE_WORDS; w++) reg_write(REG_STAGE_WIN + 4 * w, img[w], 0);
  end else begin
    bank_load(STAGING_BANK, img);
  end
  reg_write(REG_STAGE_CRC, trl_model_image_crc(img), 0);
endtask

// ORBIT_LEN len and a BCR: BC(k) = (k - orb_b0) mod len from then on.
task automatic do_orbit_setup(input int len);
  /*verilator no_inline_task*/
  int x;
  reg_write(REG_ORBIT_LEN, len, 0);
  reg_write(REG_BCR_VALUE, 0, 0);
  x = xing + 2;
  fc_sched[x] = FC_BCR;
  orb_b0 = x;
  orb_len = len;
  run_to(x + 1, 0);
endtask

function automatic int next_boundary(input int from);
  int r;
  r = (from - orb_b0) % orb_len;
  return (r == 0) ? from : from + orb_len - r;
endfunction

// First crossing from xing + 1 on whose COMMIT (phase 2) leaves at least arm_xings crossings of
// ARMED before the boundary.
function automatic int commit_xing_for(input int arm_xings);
  int x;
  x = xing + 1;
  while (next_boundary(x + 3) - (x + 3) < arm_xings) x++;
  return x;
endfunction

// COMMIT m requested on (x, 2): step k, SWAP expected at the first boundary j >= k + 3.
task automatic do_commit_at(input int m, input int x, output int k, output int j);
  /*verilator no_inline_task*/
  reg_op r;
  ctx_cmd_at(x, 2, CTX_OP_COMMIT, m, 0, r);
  k = step_of(r);
  j = next_boundary(k + 3);
endtask

// Wait for the commit to end in IDLE; check the SWAP crossing the model reports and RESULT.
task automatic do_commit_finish(input int m, input int k, input int j, input int want_result,
                                input string what);
  /*verilator no_inline_task*/
  int unsigned v;
  int sw_m;
  int sw;
  run_to(j + 1, 2);
  do_poll_state(CS_IDLE, 18, v);
  sw = trl_model_last_swap(sw_m);
  $display(
      "FIGURE %s: COMMIT %0d at step %0d, SWAP at aligned crossing %0d (model %0d, module %0d), IDLE seen in crossing %0d, RESULT %02h",
      what, m, k, j, sw, sw_m, poll_hit_xing, result_of(v));
  if (sw != j || sw_m != m)
    fail($sformatf(
         "%s: the model swaps module %0d at %0d, expected %0d at the boundary %0d",
         what,
         sw_m,
         sw,
         m,
         j
         ));
  // IDLE by step j + 16, read exactly from crossing j + 18
  if (poll_hit_xing > j + 18)
    fail($sformatf("%s: IDLE seen %0d crossings after the SWAP", what, poll_hit_xing - j));
  if (result_of(v) != want_result)
    fail($sformatf("%s: RESULT %02h, expected %02h", what, result_of(v), want_result));
endtask

// Read the MOD_STATE quarantine bits.
task automatic do_read_quar(output logic [NUM_MODULES-1:0] q);
  /*verilator no_inline_task*/
  int unsigned v;
  reg_read(REG_MOD_STATE, v, 0);
  q = NUM_MODULES'(v);
endtask

// Module state backdoor to the DUT's present quarantine bits with m's changed (commit FSM IDLE).
task automatic do_release_module(input int m);
  /*verilator no_inline_task*/
  logic [NUM_MODULES-1:0] q;
  int unsigned v;
  reg_read(REG_MOD_STATE, v, 0);
  q = NUM_MODULES'(v) & ~(NUM_MODULES'(1) << m);
  set_state(q, NUM_MODULES'(v >> 16));
endtask

// A module's bank reloaded with its image by backdoor while quarantined (Test access rule).
task automatic do_reload_bank(input int m);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  run_xings(LATENCY_XINGS);
  for (int i = 0; i < CTX_IMAGE_WORDS; i++) img[i] = bank_img[m][i];
  bank_load(m, img);
  run_xings(1);
endtask

task automatic read_window(input int b, input int w, output int unsigned v);
  /*verilator no_inline_task*/
  if (b == STAGING_BANK) reg_read(REG_STAGE_WIN + 4 * w, v, 0);
  else reg_read(REG_CTX_WIN + 1024 * b + 4 * w, v, 0);
endtask

// Every word of a bank read through its window against img (zero when img is null).
task automatic do_check_bank_reads(input int b, input int unsigned img[CTX_IMAGE_WORDS],
                                   input string what);
  /*verilator no_inline_task*/
  int unsigned v;
  int bad;
  bad = 0;
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) begin
    read_window(b, w, v);
    if (v != img[w]) begin
      bad++;
      if (bad <= 3)
        fail($sformatf("%s: bank %0d word %0d reads %08h, expected %08h", what, b, w, v, img[w]));
    end
  end
  $display("FIGURE %s: bank %0d, %0d words read, %0d differ", what, b, CTX_IMAGE_WORDS, bad);
endtask

// ---------------------------------------------------------------- one copy of the helpers
// Each call of a task or function is inlined by the simulator, so the helpers run in one
// service process and the tests call small wrappers that post a request and wait for it.
typedef enum int {
  SVC_POLL_STATE,
  SVC_POLL_FREE,
  SVC_POLL_DONE,
  SVC_MAKE_IMAGE,
  SVC_STAGE_OPEN,
  SVC_STAGE_FILL,
  SVC_COMMIT_AT,
  SVC_COMMIT_FINISH,
  SVC_READ_QUAR,
  SVC_RELEASE,
  SVC_RELOAD,
  SVC_BANK_READS,
  SVC_ORBIT,
  SVC_START,
  SVC_LOAD
} svc_e;
svc_e svc_op;
int svc_i0;
int svc_i1;
int svc_i2;
int svc_i3;
int svc_o0;
int svc_o1;
int unsigned svc_v;
logic [NUM_MODULES-1:0] svc_q;
string svc_str;
int unsigned svc_img[CTX_IMAGE_WORDS];
bit svc_busy = 0;
event svc_go;

initial begin
  forever begin
    @(svc_go);
    case (svc_op)
      SVC_POLL_STATE: do_poll_state(svc_i0, svc_i1, svc_v);
      SVC_POLL_FREE: do_poll_clear_free(svc_i0, svc_v, svc_o0);
      SVC_POLL_DONE: do_poll_clear_done(svc_i0, svc_i1, svc_v, svc_o0);
      SVC_MAKE_IMAGE: do_make_image(svc_i0, svc_i1, svc_img);
      SVC_STAGE_OPEN: do_stage_open(svc_i0);
      SVC_STAGE_FILL: do_stage_fill(svc_img, svc_i0 != 0);
      SVC_COMMIT_AT: do_commit_at(svc_i0, svc_i1, svc_o0, svc_o1);
      SVC_COMMIT_FINISH: do_commit_finish(svc_i0, svc_i1, svc_i2, svc_i3, svc_str);
      SVC_READ_QUAR: do_read_quar(svc_q);
      SVC_RELEASE: do_release_module(svc_i0);
      SVC_RELOAD: do_reload_bank(svc_i0);
      SVC_BANK_READS: do_check_bank_reads(svc_i0, svc_img, svc_str);
      SVC_ORBIT: do_orbit_setup(svc_i0);
      SVC_START: do_ctx_start(svc_i0, svc_i1, svc_i2 != 0);
      SVC_LOAD: load_contexts(svc_i0, 2);
      default: ;
    endcase
    svc_busy = 0;
  end
end

task automatic svc_call(input svc_e op);
  /*verilator no_inline_task*/
  svc_op   = op;
  svc_busy = 1;
  ->svc_go;
  wait (!svc_busy);
endtask

task automatic poll_state(input int want, input int max_xings, output int unsigned v);
  /*verilator no_inline_task*/
  svc_i0 = want;
  svc_i1 = max_xings;
  svc_call(SVC_POLL_STATE);
  v = svc_v;
endtask

task automatic poll_clear_free(input int max_xings, output int unsigned v, output int n_busy);
  /*verilator no_inline_task*/
  svc_i0 = max_xings;
  svc_call(SVC_POLL_FREE);
  v = svc_v;
  n_busy = svc_o0;
endtask

task automatic poll_clear_done(input int k, input int max_xings, output int unsigned v,
                               output int n_busy);
  /*verilator no_inline_task*/
  svc_i0 = k;
  svc_i1 = max_xings;
  svc_call(SVC_POLL_DONE);
  v = svc_v;
  n_busy = svc_o0;
endtask

task automatic make_image(input int unsigned salt, input int profile,
                          output int unsigned img[CTX_IMAGE_WORDS]);
  /*verilator no_inline_task*/
  svc_i0 = int'(salt);
  svc_i1 = profile;
  svc_call(SVC_MAKE_IMAGE);
  img = svc_img;
endtask

task automatic stage_open(input int m);
  /*verilator no_inline_task*/
  svc_i0 = m;
  svc_call(SVC_STAGE_OPEN);
endtask

task automatic stage_fill(input int unsigned img[CTX_IMAGE_WORDS], input bit by_bus);
  /*verilator no_inline_task*/
  svc_img = img;
  svc_i0  = int'(by_bus);
  svc_call(SVC_STAGE_FILL);
endtask

task automatic commit_at(input int m, input int x, output int k, output int j);
  /*verilator no_inline_task*/
  svc_i0 = m;
  svc_i1 = x;
  svc_call(SVC_COMMIT_AT);
  k = svc_o0;
  j = svc_o1;
endtask

task automatic commit_finish(input int m, input int k, input int j, input int want_result,
                             input string what);
  /*verilator no_inline_task*/
  svc_i0  = m;
  svc_i1  = k;
  svc_i2  = j;
  svc_i3  = want_result;
  svc_str = what;
  svc_call(SVC_COMMIT_FINISH);
endtask

task automatic read_quar(output logic [NUM_MODULES-1:0] q);
  /*verilator no_inline_task*/
  svc_call(SVC_READ_QUAR);
  q = svc_q;
endtask

task automatic release_module(input int m);
  /*verilator no_inline_task*/
  svc_i0 = m;
  svc_call(SVC_RELEASE);
endtask

task automatic reload_bank(input int m);
  /*verilator no_inline_task*/
  svc_i0 = m;
  svc_call(SVC_RELOAD);
endtask

task automatic check_bank_reads(input int b, input int unsigned img[CTX_IMAGE_WORDS],
                                input string what);
  /*verilator no_inline_task*/
  svc_i0  = b;
  svc_img = img;
  svc_str = what;
  svc_call(SVC_BANK_READS);
endtask

task automatic orbit_setup(input int len);
  /*verilator no_inline_task*/
  svc_i0 = len;
  svc_call(SVC_ORBIT);
endtask

// Start of a context test; salt != 0 reseeds the traffic stream right before the lock, so a
// rerun with the same set-up drives the same inputs crossing by crossing. Profile -2 loads no
// context; garbage randomises banks and state copies at the reset.
task automatic do_ctx_start(input int profile, input int unsigned salt, input bit garbage);
  /*verilator no_inline_task*/
  bring_up(garbage);
  if (profile > -2) load_contexts(profile, 2);
  if (salt != 0) rng = seed_state(seed, salt);
  lock(FC_IDLE);
endtask

task automatic ctx_start(input int profile, input int unsigned salt = 0, input bit garbage = 0);
  /*verilator no_inline_task*/
  svc_i0 = profile;
  svc_i1 = int'(salt);
  svc_i2 = int'(garbage);
  svc_call(SVC_START);
endtask

// bring_up's garbage runs in a process of its own (bring_up itself may run in the service).
bit garbage_busy = 0;
event garbage_go;

initial begin
  forever begin
    @(garbage_go);
    do_ctx_garbage();
    garbage_busy = 0;
  end
end

task automatic ctx_garbage();
  /*verilator no_inline_task*/
  garbage_busy = 1;
  ->garbage_go;
  wait (!garbage_busy);
endtask

task automatic ctx_load_contexts(input int profile);
  /*verilator no_inline_task*/
  svc_i0 = profile;
  svc_call(SVC_LOAD);
endtask

// ================================================================ operator calls end to end
// STAGE, 180 STAGE_WIN words and STAGE_CRC, COMMIT to the next orbit boundary, QUARANTINE, CLEAR
// with every word read back as zero, then a staging CLEAR in LOADING. Module-state backdoor
// once at the start (modules released, commit FSM IDLE); everything else over the register bus.
task automatic test_ctx_ops();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned zero[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int k;
  int j;
  int n_busy;
  int x;
  reg_op op;
  logic [NUM_MODULES-1:0] q;
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) zero[w] = 0;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(40);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  make_image(32'h3000, -1, img);
  stage_open(m);
  check_bank_reads(STAGING_BANK, zero, "ctx_ops staging after STAGE");
  stage_fill(img, 1);
  check_bank_reads(STAGING_BANK, img, "ctx_ops staging written");
  run_xings(2);
  ctx_status(v);
  if (st_of(v) != CS_LOADING || !v[CTXS_CRC_WRITTEN] || ((v >> CTXS_TARGET_LSB) & 15) != m)
    fail($sformatf("CTX_STATUS %08h after STAGE %0d and STAGE_CRC", v, m));
  // CHECKING from step k, ARMED from step k + 2; read exactly from two crossings after the step
  commit_at(m, commit_xing_for(3), k, j);
  run_to(k + 2, 3);
  ctx_status(v);
  if (st_of(v) != CS_CHECKING) fail($sformatf("CTX_STATUS %08h two crossings after COMMIT", v));
  run_to(k + 4, 3);
  ctx_status(v);
  if (st_of(v) != CS_ARMED) fail($sformatf("CTX_STATUS %08h four crossings after COMMIT", v));
  commit_finish(m, k, j, CTX_RESULT_COMMITTED, "ctx_ops commit");
  check_bank_reads(m, img, "ctx_ops own bank after the commit");
  check_bank_reads(STAGING_BANK, zero, "ctx_ops staging after RETURN");
  // QUARANTINE, then CLEAR of the module bank: CLEAR_DONE only once every word is zero
  ctx_cmd(CTX_OP_QUARANTINE, m, 0);
  run_xings(2);
  read_quar(q);
  if (!q[m]) fail($sformatf("MOD_STATE %b: module %0d not quarantined", q, m));
  run_xings(2);
  ctx_cmd_at(-1, 0, CTX_OP_CLEAR, m, 0, op);
  x = step_of(op);
  poll_clear_done(x, 10, v, n_busy);
  if (!v[CTXS_CLEAR_DONE] || ((v >> CTXS_CLEAR_BANK_LSB) & 15) != m)
    fail($sformatf("CTX_STATUS %08h after CLEAR %0d", v, m));
  $display(
      "FIGURE ctx_ops: CLEAR %0d at step %0d, CLEAR_DONE read in crossing %0d, %0d reads with CLEAR_BUSY",
      m, x, xing, n_busy);
  check_bank_reads(m, zero, "ctx_ops own bank after CLEAR");
  // CLEAR of staging in LOADING
  stage_open((m + 1) % NUM_MODULES);
  for (int w = CTX_IMAGE_WORDS - CTX_WORDS; w < CTX_IMAGE_WORDS; w++)
    reg_write(REG_STAGE_WIN + 4 * w, img[w] | 1, 0);
  ctx_cmd_at(-1, 0, CTX_OP_CLEAR, STAGING_BANK, 0, op);
  poll_clear_done(step_of(op), 2, v, n_busy);
  if (!v[CTXS_CLEAR_DONE] || ((v >> CTXS_CLEAR_BANK_LSB) & 15) != STAGING_BANK)
    fail($sformatf("CTX_STATUS %08h after CLEAR of staging", v));
  check_bank_reads(STAGING_BANK, zero, "ctx_ops staging after CLEAR");
  ctx_cmd(CTX_OP_ABORT, 0, 0);
  run_xings(2);
  poll_state(CS_IDLE, 2, v);
endtask

// ================================================================ identical image, replayed
// All modules saturated; module m gets its own image again over the bus. The same seed is then
// rerun without the commit: every lane frame of the two runs must be identical. Module-state
// backdoor once at the start of both runs.
task automatic swap_same_run(input bit with_commit, input int m, inout int end_xing);
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int k;
  int j;
  set_traffic(TR_SAT, 0.0, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  ctx_start(-1, 32'h5A5E);
  set_state('0, '0);
  orbit_setup(40);
  if (with_commit) begin
    for (int i = 0; i < CTX_IMAGE_WORDS; i++) img[i] = bank_img[m][i];
    stage_open(m);
    stage_fill(img, 1);
    commit_at(m, commit_xing_for(2), k, j);
    commit_finish(m, k, j, CTX_RESULT_COMMITTED, "ctx_swap_same commit");
    run_xings(LATENCY_XINGS + 4);
    end_xing = xing;
  end else begin
    run_to(end_xing, 0);
  end
endtask

task automatic test_ctx_swap_same();
  /*verilator no_inline_task*/
  int m;
  int end_xing;
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  rec_mode = REC_RECORD;
  rec_from = 0;
  rec_to = 1 << 30;
  end_xing = 0;
  swap_same_run(1, m, end_xing);
  rec_to   = end_xing - LATENCY_XINGS;
  rec_mode = REC_COMPARE;
  swap_same_run(0, m, end_xing);
  run_xings(LATENCY_XINGS + 1);
  rec_mode = REC_NONE;
  $display(
      "FIGURE ctx_swap_same: module %0d, %0d frames against the run without the commit, %0d differ",
      m, rec_compared, rec_differ);
  if (rec_compared < end_xing - 2 * LATENCY_XINGS - 20)
    fail($sformatf("replay compared only %0d frames", rec_compared));
endtask

// ================================================================ new images
// Two commits of new images (another profile) under mixed traffic with some saturated modules;
// frames and window reads against the model. Module-state backdoor once at the start.
task automatic test_ctx_swap_new();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int m;
  int k;
  int j;
  set_traffic(TR_MIX, 0.4, 0.0);
  for (int i = 0; i < NUM_MODULES; i++) if (lcg_range(rng, 0, 2) == 0) tr_mode[i] = TR_SAT;
  set_state('0, '0);
  orbit_setup(30);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  for (int n = 0; n < 2; n++) begin
    make_image(32'h3100 + n, (n == 0) ? CTX_WIDE : CTX_POSITIVE, img);
    stage_open(m);
    stage_fill(img, n == 0);
    commit_at(m, commit_xing_for(1 + n), k, j);
    commit_finish(m, k, j, CTX_RESULT_COMMITTED, $sformatf("ctx_swap_new commit %0d", n));
    check_bank_reads(m, img, "ctx_swap_new own bank");
    m = (m + 1 + lcg_range(rng, 0, NUM_MODULES - 2)) % NUM_MODULES;
    run_xings(20);
  end
endtask

// ================================================================ single-bit upsets
// One flip of one codeword bit (data or check) of a random word of a random bank about every
// 1,000 crossings, context backdoor. REPORT_CORRECTED clear: no output change, checked by a
// rerun of the seed without flips; set: C where the model says. Module-state backdoor at start.
// Flip choices come from their own stream: the rerun without flips drives the same traffic.
longint unsigned flip_rng;

task automatic flip_one();
  /*verilator no_inline_task*/
  int p;
  p = lcg_range(flip_rng, 1, 10);
  if (p == CYCLES_PER_XING) run_to(xing + 1, 0);
  else run_to(xing, p);
  bank_flip(lcg_range(flip_rng, 0, NUM_BANKS - 1), lcg_range(flip_rng, 0, CTX_IMAGE_WORDS - 1),
            CODEWORD_BITS'(1) << lcg_range(flip_rng, 0, CODEWORD_BITS - 1));
endtask

task automatic upset_single_run(input bit with_flips, input int n_xings, output int n_flips);
  /*verilator no_inline_task*/
  int next_flip;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  ctx_start(-1, 32'h5A51);
  set_state('0, '0);
  flip_rng  = seed_state(seed, 32'hF11F);
  n_flips   = 0;
  next_flip = xing + 500 + lcg_range(flip_rng, 0, 999);
  while (xing < n_xings) begin
    if (with_flips && xing >= next_flip) begin
      flip_one();
      n_flips++;
      next_flip = xing + 500 + lcg_range(flip_rng, 0, 999);
    end
    run_xings(1);
  end
endtask

task automatic test_ctx_upset_single();
  /*verilator no_inline_task*/
  int n_a;
  int n_b;
  int n_r;
  int half;
  half = run_len;
  rec_mode = REC_RECORD;
  rec_from = LATENCY_XINGS;
  rec_to = half - LATENCY_XINGS;
  upset_single_run(1, half, n_a);
  // second part, REPORT_CORRECTED set
  reg_write(REG_CTRL, 1, 0);
  c_from = xing + 1;
  c_to = xing + half;
  rec_mode = REC_NONE;
  begin
    int next_flip;
    next_flip = xing + 500 + lcg_range(flip_rng, 0, 999);
    n_b = 0;
    while (xing < c_to) begin
      if (xing >= next_flip) begin
        flip_one();
        n_b++;
        next_flip = xing + 500 + lcg_range(flip_rng, 0, 999);
      end
      run_xings(1);
    end
  end
  run_xings(LATENCY_XINGS + 1);
  $display(
      "FIGURE ctx_upset_single: REPORT_CORRECTED set, %0d flips over %0d crossings: C on %0d packets, model corrected %0d",
      n_b, half, c_dut, c_model);
  if (c_dut != c_model) fail("C flags differ from the frames the model calls corrected");
  if (n_b > 0 && c_model == 0) fail("no frame read a corrected word");
  c_to = 0;
  // rerun of the first part without flips
  rec_mode = REC_COMPARE;
  upset_single_run(0, half, n_r);
  rec_mode = REC_NONE;
  $display(
      "FIGURE ctx_upset_single: REPORT_CORRECTED clear, %0d flips over %0d crossings: %0d frames against the run without flips, %0d differ",
      n_a, half, rec_compared, rec_differ);
  if (rec_compared < half - 3 * LATENCY_XINGS - 20)
    fail($sformatf("replay compared only %0d frames", rec_compared));
endtask

// ================================================================ double-bit upsets
// Two bits of a random word of an active module's bank (context backdoor): only that module is
// quarantined, from the frame the word is presented in; the model gives the frame, the figure is
// crossings from the flip. Bank reloaded and module released by backdoor between rounds.
task automatic test_ctx_upset_double();
  /*verilator no_inline_task*/
  logic [NUM_MODULES-1:0] q0;
  logic [NUM_MODULES-1:0] q1;
  int info[4];
  int m;
  int w;
  int f;
  int first_q;
  int lo;
  int hi;
  int bit0;
  int bit1;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  lo = 1000;
  hi = -1;
  for (int n = 0; n < 2 * NUM_MODULES; n++) begin
    m = n % NUM_MODULES;
    run_xings(10);
    read_quar(q0);
    run_to(xing, lcg_range(rng, 1, 9));
    f = xing;
    w = lcg_range(rng, 0, CTX_IMAGE_WORDS - 1);
    bit0 = lcg_range(rng, 0, CODEWORD_BITS - 1);
    do bit1 = lcg_range(rng, 0, CODEWORD_BITS - 1); while (bit1 == bit0);
    bank_flip(m, w, (CODEWORD_BITS'(1) << bit0) | (CODEWORD_BITS'(1) << bit1));
    run_xings(LATENCY_XINGS + 2);
    first_q = -1;
    for (int t = f - 1; t <= f + 4; t++) begin
      trl_model_frame_info(t, m, info);
      if (info[0] != 0 && first_q < 0) first_q = t;
    end
    read_quar(q1);
    $display(
        "FIGURE ctx_upset_double: module %0d word %0d bits %0d,%0d flipped in crossing %0d: quarantined from frame %0d (%0d crossings), MOD_STATE %b -> %b",
        m, w, bit0, bit1, f, first_q, first_q - f, q0, q1);
    if (first_q < 0 || first_q - f > 2)
      fail($sformatf("module %0d not quarantined within two crossings of the flip", m));
    if (q1 != (q0 | (NUM_MODULES'(1) << m)))
      fail($sformatf("MOD_STATE %b -> %b after a double-bit upset in module %0d", q0, q1, m));
    if (first_q >= 0) begin
      lo = (first_q - f < lo) ? first_q - f : lo;
      hi = (first_q - f > hi) ? first_q - f : hi;
    end
    reload_bank(m);
    release_module(m);
  end
  $display(
      "FIGURE ctx_upset_double: %0d double-bit upsets, quarantine %0d..%0d crossings after the flip, only the module hit",
      2 * NUM_MODULES, lo, hi);
endtask

// ================================================================ isolation
// The seed run three times: baseline, module x's bank corrupted (random words, context
// backdoor), module x quarantined by QUARANTINE. Every other module's packets equal the
// baseline's where neither run truncated them, else a subset of the same latents.
task automatic isolation_run(input int variant, input int x, input int n_xings);
  /*verilator no_inline_task*/
  int unsigned junk[CTX_IMAGE_WORDS];
  longint unsigned junk_rng;
  // POSITIVE contexts (every latent of a saturated module sent); x and one other module
  // saturated, the rest mixed: truncated packets and whole ones
  set_traffic(TR_MIX, 0.4, 0.0);
  tr_mode[x] = TR_SAT;
  tr_mode[(x+1)%NUM_MODULES] = TR_SAT;
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  ctx_start(CTX_POSITIVE, 32'h5A15);
  if (variant == 1) begin
    junk_rng = seed_state(seed, 32'h7E57);  // own stream: the traffic stays that of the baseline
    for (int w = 0; w < CTX_IMAGE_WORDS; w++) junk[w] = lcg_next(junk_rng) ^ bank_img[x][w];
    bank_load(x, junk);
  end
  set_state('0, '0);
  if (variant == 2) ctx_cmd(CTX_OP_QUARANTINE, x, 0);
  run_to(n_xings, 0);
endtask

task automatic test_ctx_isolation();
  /*verilator no_inline_task*/
  int x;
  int n_xings;
  x = lcg_range(rng, 0, NUM_MODULES - 1);
  n_xings = run_len;
  iso_module = x;
  pkt_mode = REC_RECORD;
  isolation_run(0, x, n_xings);
  for (int v = 1; v <= 2; v++) begin
    iso_equal = 0;
    iso_subset = 0;
    iso_bad = 0;
    pkt_mode = REC_COMPARE;
    isolation_run(v, x, n_xings);
    run_xings(LATENCY_XINGS + 1);
    $display(
        "FIGURE ctx_isolation: module %0d %s: other modules' packets equal %0d, truncated subsets %0d, violations %0d",
        x, pick(v == 1, "corrupted", "quarantined"), iso_equal, iso_subset, iso_bad);
    if (iso_equal == 0 || iso_subset == 0)
      fail("isolation: no whole or no truncated packet compared");
  end
  pkt_mode = REC_NONE;
endtask

// ================================================================ commit on a RESYNC crossing
// RESYNC on the SWAP crossing, then on the COMMIT step's crossing and the SWAP crossing.
// Module-state backdoor at the start.
task automatic test_ctx_commit_resync();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int m;
  int k;
  int j;
  int x;
  set_traffic(TR_MIX, 0.4, 0.0);
  for (int i = 0; i < NUM_MODULES; i++) if (i % 2 == 0) tr_mode[i] = TR_SAT;
  set_state('0, '0);
  orbit_setup(30);
  for (int n = 0; n < 2; n++) begin
    m = lcg_range(rng, 0, NUM_MODULES - 1);
    make_image(32'h3200 + n, -1, img);
    stage_open(m);
    stage_fill(img, 0);
    x = commit_xing_for(2);
    j = next_boundary(x + 3);
    fc_sched[j] = FC_RESYNC;
    if (n == 1) fc_sched[x] = FC_RESYNC;
    commit_at(m, x, k, j);
    commit_finish(m, k, j, CTX_RESULT_COMMITTED, $sformatf("ctx_commit_resync %0d", n));
  end
endtask

// ================================================================ upsets in staging
// Single and double flips of a staging word (context backdoor) during CHECKING and while ARMED:
// single ones are corrected and the commit swaps; a double fails the check with CHECK_UNCORR
// or aborts the armed commit with ABORT_UNCORR. Module-state backdoor at the start; staging
// filled by backdoor.
task automatic test_ctx_upset_staging();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int k;
  int j;
  int x;
  int w;
  int sw_m;
  int sw_before;
  logic [CODEWORD_BITS-1:0] mask;
  string names[4] = '{
      "single in CHECKING",
      "double in CHECKING",
      "single in ARMED",
      "double in ARMED"
  };
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(40);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  make_image(32'h3300, -1, img);
  for (int c = 0; c < 4; c++) begin
    stage_open(m);
    stage_fill(img, 0);
    reg_write(REG_ERR_CODE, 0, 0);
    x = commit_xing_for((c < 2) ? 1 : 6);
    sw_before = trl_model_last_swap(sw_m);
    commit_at(m, x, k, j);
    // CHECKING reads the staging rows presented (k+1, 2) .. (k+2, 1); ARMED from step k + 2
    if (c < 2) run_to(k + 1, 1);
    else run_to(k + 4, lcg_range(rng, 1, 9));
    w = lcg_range(rng, 0, CTX_IMAGE_WORDS - 1);
    mask = CODEWORD_BITS'(1) << lcg_range(rng, 0, DATA_BITS - 1);
    if (c % 2 == 1) mask |= CODEWORD_BITS'(1) << lcg_range(rng, DATA_BITS, CODEWORD_BITS - 1);
    bank_flip(STAGING_BANK, w, mask);
    if (c % 2 == 0) begin
      commit_finish(m, k, j, CTX_RESULT_COMMITTED, $sformatf("ctx_upset_staging %s", names[c]));
    end else begin
      run_xings(4);
      poll_state(CS_LOADING, 4, v);
      $display(
          "FIGURE ctx_upset_staging %s: word %0d, COMMIT at step %0d, LOADING with RESULT %02h in crossing %0d",
          names[c], w, k, result_of(v), xing);
      if (result_of(v) != ((c == 1) ? ERR_CHECK_UNCORR : ERR_ABORT_UNCORR))
        fail($sformatf("%s: RESULT %02h", names[c], result_of(v)));
      if (trl_model_last_swap(sw_m) != sw_before)
        fail($sformatf("%s: the model swapped", names[c]));
      reg_read(REG_ERR_CODE, v, 0);
      if (v != {REG_CTX_CMD, 8'h00, 8'((c == 1) ? ERR_CHECK_UNCORR : ERR_ABORT_UNCORR)})
        fail($sformatf("%s: ERR_CODE %08h", names[c], v));
      // the staging write of the word makes it correctable again: the commit goes through
      reg_write(REG_STAGE_WIN + 4 * w, img[w], 0);
      commit_at(m, commit_xing_for(1), k, j);
      commit_finish(m, k, j, CTX_RESULT_COMMITTED, $sformatf(
                    "ctx_upset_staging %s, rewritten", names[c]));
    end
  end
endtask

// ================================================================ saturation, one quarantined
// All modules saturated, module x quarantined by QUARANTINE; commits of new images to another
// module and to x (its SWAP releases it). Module-state backdoor at the start.
task automatic test_ctx_sat_quar();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  logic [NUM_MODULES-1:0] q;
  int x;
  int y;
  int k;
  int j;
  set_traffic(TR_SAT, 0.0, 0.0);
  set_state('0, '0);
  orbit_setup(30);
  x = lcg_range(rng, 0, NUM_MODULES - 1);
  y = (x + 1) % NUM_MODULES;
  ctx_cmd(CTX_OP_QUARANTINE, x, 0);
  run_xings(40);
  make_image(32'h3400, -1, img);
  stage_open(y);
  stage_fill(img, 0);
  commit_at(y, commit_xing_for(1), k, j);
  commit_finish(y, k, j, CTX_RESULT_COMMITTED, "ctx_sat_quar commit to an active module");
  read_quar(q);
  if (q != (NUM_MODULES'(1) << x))
    fail($sformatf("MOD_STATE %b, only module %0d quarantined", q, x));
  make_image(32'h3401, -1, img);
  stage_open(x);
  stage_fill(img, 0);
  commit_at(x, commit_xing_for(1), k, j);
  commit_finish(x, k, j, CTX_RESULT_COMMITTED, "ctx_sat_quar commit to the quarantined module");
  read_quar(q);
  if (q != '0) fail($sformatf("MOD_STATE %b after the SWAP to quarantined module %0d", q, x));
  run_xings(40);
endtask

// ================================================================ BCR on the last crossing
// ORBIT_LEN 24, commit armed; a BCR (BCR_VALUE 0) on the crossing with BC = 23 makes it the
// boundary: one SWAP there, none on the next crossing. Module-state backdoor at the start.
task automatic test_ctx_bcr_armed();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int m;
  int k;
  int j;
  int x;
  int e;
  string seq;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(24);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  make_image(32'h3500, -1, img);
  stage_open(m);
  stage_fill(img, 0);
  x = commit_xing_for(2);
  e = next_boundary(x + 3) - 1;  // BC 23, ARMED by then
  fc_sched[e] = FC_BCR;
  commit_at(m, x, k, j);
  commit_finish(m, k, e, CTX_RESULT_COMMITTED, "ctx_bcr_armed");
  run_xings(LATENCY_XINGS + 2);
  seq = "";
  for (int t = e - 2; t <= e + 3; t++)
    seq = {seq, $sformatf(" %0d", bc_seen.exists(t) ? bc_seen[t] : -1)};
  $display("FIGURE ctx_bcr_armed: BCR at aligned %0d, BC%s, SWAP at %0d", e, seq, e);
  if (!bc_seen.exists(e) || bc_seen[e] != 0 || bc_seen[e+1] != 1)
    fail("BCR on the last crossing of the orbit: BC not 0 then 1");
endtask

// ================================================================ clear racing a scrub
// A flip (single, some double) into the row being cleared, at every cycle offset of the clear's
// row writes: the clear's zero is never overwritten by a write-back. Staging (CLEAR N in
// LOADING) and a quarantined module's bank; banks refilled by context backdoor.
task automatic test_ctx_clear_scrub();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int unsigned zero[CTX_IMAGE_WORDS];
  int b;
  int k;
  int r;
  int o;
  int n_busy;
  int n_double;
  int fw;
  reg_op op;
  logic [CODEWORD_BITS-1:0] mask;
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) zero[w] = 0;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  b = lcg_range(rng, 0, NUM_MODULES - 1);
  ctx_cmd(CTX_OP_QUARANTINE, b, 0);
  stage_open((b + 1) % NUM_MODULES);
  n_double = 0;
  for (int side = 0; side < 2; side++) begin
    for (int n = 0; n < ((side == 0) ? 20 : 40); n++) begin
      make_image(32'h3600 + 64 * side + n, -1, img);
      run_xings(LATENCY_XINGS);
      bank_load(side == 0 ? STAGING_BANK : b, img);
      run_xings(2);
      ctx_cmd_at(xing + 1, 3, CTX_OP_CLEAR, side == 0 ? STAGING_BANK : b, 0, op);
      k = step_of(op);
      o = n;  // cycles after the step
      r = (n * 3 + side) % CTX_ROWS;
      run_to(k + 1 + o / CYCLES_PER_XING, o % CYCLES_PER_XING + 1);
      mask = CODEWORD_BITS'(1) << lcg_range(rng, 0, CODEWORD_BITS - 1);
      if (lcg_range(rng, 0, 4) == 0) begin
        mask |= CODEWORD_BITS'(1) << lcg_range(rng, 0, CODEWORD_BITS - 1);
        n_double += int'($countones(mask) == 2);
      end
      fw = CTX_WORDS * r + lcg_range(rng, 0, CTX_WORDS - 1);
      bank_flip(side == 0 ? STAGING_BANK : b, fw, mask);
      poll_clear_done(k, 10, v, n_busy);
      // a double flip landing after the row's zero stays (uncorrectable, read as stored): the
      // model's read decides that word
      for (int w = CTX_WORDS * r; w < CTX_WORDS * (r + 1); w++) begin
        read_window(side == 0 ? STAGING_BANK : b, w, v);
        if (v != 0 && !(w == fw && $countones(mask) == 2))
          fail($sformatf(
               "bank %0d word %0d reads %08h after CLEAR with a flip in row %0d",
               side == 0 ? STAGING_BANK : b,
               w,
               v,
               r
               ));
      end
    end
  end
  ctx_cmd_at(-1, 0, CTX_OP_CLEAR, b, 0, op);
  poll_clear_done(step_of(op), 10, v, n_busy);
  check_bank_reads(b, zero, "ctx_clear_scrub module bank");
  $display(
      "FIGURE ctx_clear_scrub: 20 staging and 40 module-bank clears, one flip each in the row being cleared at offsets 0..39 cycles after the step (%0d double)",
      n_double);
endtask

// ================================================================ review finding 3
// CLEAR of a module bank at every crossing offset after its QUARANTINE (offset 1 phase 0 still
// refused), and CLEAR of staging at every crossing offset after the SWAP (refused until IDLE):
// frames against the model. Bank reload and release by backdoor; staging filled by backdoor.
task automatic test_ctx_clear_offset();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int y;
  int k;
  int j;
  int n_busy;
  int n_refused;
  int n_accepted;
  int q_step;
  reg_op op;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(20);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  n_refused = 0;
  n_accepted = 0;
  for (int d = 0; d <= 8; d++) begin
    ctx_cmd_at(xing + 1, 4, CTX_OP_QUARANTINE, m, 0, op);
    q_step = step_of(op);
    // d = 0: phase 0 of the step's crossing, before the QUARANTINE applies
    ctx_cmd_at(q_step + ((d == 0) ? 1 : d), (d == 0) ? 0 : 3, CTX_OP_CLEAR, m, -1, op);
    if (op.rsp_ok) begin
      n_accepted++;
      poll_clear_done(step_of(op), 10, v, n_busy);
    end else n_refused++;
    $display("FIGURE ctx_clear_offset: CLEAR %0d requested (%0d, %0d), QUARANTINE step %0d: %s", m,
             op.req_xing, op.req_phase, q_step, pick(op.rsp_ok, "accepted", "refused"));
    reload_bank(m);
    release_module(m);
    run_xings(10);
  end
  for (int d = 0; d <= 16; d++) begin
    y = (m + 1 + d) % NUM_MODULES;
    make_image(32'h3700 + d, -1, img);
    stage_open(y);
    stage_fill(img, 0);
    commit_at(y, commit_xing_for(1), k, j);
    ctx_cmd_at(j + 1 + d, 3, CTX_OP_CLEAR, STAGING_BANK, -1, op);
    if (op.rsp_ok) n_accepted++;
    else n_refused++;
    $display("FIGURE ctx_clear_offset: CLEAR of staging %0d crossings after the SWAP to %0d: %s",
             d, y, pick(op.rsp_ok, "accepted", "refused"));
    poll_state(CS_IDLE, 18, v);
    if (op.rsp_ok) poll_clear_done(step_of(op), 10, v, n_busy);
  end
  $display("FIGURE ctx_clear_offset: %0d CLEARs accepted, %0d refused", n_accepted, n_refused);
endtask

// CLEAR of a module bank requested on every phase 0..9 at crossing offsets after its QUARANTINE
// (requested on phase 4 and on phase 9): in IDLE, and in SWAP .. RETURN of a commit to another
// module (the RETURN steps' phase 0 among them). Each answer against the model; a request the
// settle rule holds lands later and is counted.
task automatic test_ctx_clear_phase();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int y;
  int k;
  int j;
  int f;
  int n_busy;
  int n_accepted;
  int n_refused;
  int n_held;
  reg_op op;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(20);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  y = (m + 1) % NUM_MODULES;
  n_accepted = 0;
  n_refused = 0;
  n_held = 0;
  for (int c = 0; c < 40; c++) begin
    ctx_cmd_at(xing + 1, (c < 20) ? 4 : 9, CTX_OP_QUARANTINE, m, 0, op);
    f = step_of(op);
    ctx_cmd_at(f + 1 + (c / 10) % 2, c % 10, CTX_OP_CLEAR, m, -1, op);
    if (op.req_xing != f + 1 + (c / 10) % 2 || op.req_phase != c % 10) n_held++;
    if (op.rsp_ok) begin
      n_accepted++;
      poll_clear_done(step_of(op), 10, v, n_busy);
    end else n_refused++;
    reload_bank(m);
    release_module(m);
    run_xings(2);
  end
  // d crossings after the SWAP to y, QUARANTINE m on (j + d - 1, 4), CLEAR m on (j + d, p)
  for (int d = 1; d <= 9; d++) begin
    for (int p = 0; p < CYCLES_PER_XING; p++) begin
      make_image(32'h3a00 + 16 * d + p, -1, img);
      stage_open(y);
      stage_fill(img, 0);
      commit_at(y, commit_xing_for(1), k, j);
      ctx_cmd_at(j + d - 1, 4, CTX_OP_QUARANTINE, m, 0, op);
      ctx_cmd_at(j + d, p, CTX_OP_CLEAR, m, -1, op);
      if (op.req_xing != j + d || op.req_phase != p) n_held++;
      if (op.rsp_ok) n_accepted++;
      else n_refused++;
      if (trace_reg)
        $display("CLEAR %0d requested (%0d, %0d), SWAP at %0d: %s", m, op.req_xing, op.req_phase,
                 j, pick(op.rsp_ok, "accepted", "refused"));
      commit_finish(y, k, j, CTX_RESULT_COMMITTED, "ctx_clear_phase");
    end
  end
  $display("FIGURE ctx_clear_phase: %0d CLEARs accepted, %0d refused, %0d held by the settle rule",
           n_accepted, n_refused, n_held);
endtask

// Backdoor staging loads against a pending scrub write-back (Test access): in LOADING a
// single-bit flip into staging row r, whose read at the end of (x, r) sees it, then a new image
// loaded 1..4 cycles later; the write-back of that read writes the old word over the loaded one
// when the load lands before it. Staging word and CORR_CNT against the model; the word then
// rewritten over the bus and the image committed.
task automatic test_ctx_load_scrub();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned old_img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int r;
  int w;
  int x;
  int k;
  int j;
  int lag;
  int n_old;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(20);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  n_old = 0;
  for (int c = 0; c < 12; c++) begin
    lag = c % 4 + 1;
    stage_open(m);
    make_image(32'h3b00 + c, -1, old_img);
    bank_load(STAGING_BANK, old_img);
    run_xings(2);
    r = lcg_range(rng, 0, CTX_ROWS - 1);
    w = CTX_WORDS * r + lcg_range(rng, 0, CTX_WORDS - 1);
    x = xing + 1;
    run_to(x, r + 1);
    bank_flip(STAGING_BANK, w, CODEWORD_BITS'(1) << lcg_range(rng, 0, CODEWORD_BITS - 1));
    repeat (lag - 1) tick();
    make_image(32'h3c00 + c, -1, img);
    bank_load(STAGING_BANK, img);
    run_xings(2);
    read_window(STAGING_BANK, w, v);
    if (v != img[w]) n_old++;
    $display("FIGURE ctx_load_scrub: flip into word %0d (row %0d) at (%0d, %0d), load %0d cycles later: %s word",
             w, r, x, r, lag, pick(v == img[w], "loaded", "old"));
    reg_read(REG_CORR_CNT + 4 * STAGING_BANK, v, 0);
    reg_write(REG_STAGE_WIN + 4 * w, img[w], 0);
    reg_write(REG_STAGE_CRC, trl_model_image_crc(img), 0);
    commit_at(m, commit_xing_for(1), k, j);
    commit_finish(m, k, j, CTX_RESULT_COMMITTED, "ctx_load_scrub");
  end
  $display("FIGURE ctx_load_scrub: %0d of 12 loads overwritten by the pending write-back", n_old);
endtask

// ================================================================ review finding 4
// Reset from a random state: every bank word and the commit, clear and module state copies
// randomised by backdoor at the reset. After the post-reset clear: every counter 0, ERR_STATUS
// 0, alarm_o low through 50 quiet crossings, CTX_STATUS 0, MOD_STATE all quarantined, banks 0.
// Called by bring_up while the reset is held: random codewords (uncorrectable ones included) in
// every bank, random bits in the target and module-state copies.
task automatic do_ctx_garbage();
  /*verilator no_inline_task*/
  for (int b = 0; b < NUM_BANKS; b++) begin
    for (int i = 0; i < CTX_IMAGE_WORDS; i++) begin
      bd_image[i] = CODEWORD_BITS'({lcg_next(rng), lcg_next(rng)});
    end
    bd_bank = b;
    bd_flip = 0;
    bd_req_id++;
    tick();
  end
`ifndef TB_TOP_NETLIST
  // Each write sets one drawn bit to the inverse of another, read bit drawn first: the in-line
  // TB_FLIP this replaces evaluated its bit argument, a draw, twice; the seeds keep their garbage.
  for (int i = 0; i < 3; i++) begin
    for (int n = 0; n < 4; n++) begin
      for (int r = 0; r < 3; r++) begin
        int src_bit;
        int dst_bit;
        src_bit = lcg_range(rng, 0, (r == 0) ? MODULE_IDX_BITS : NUM_MODULES - 1);
        dst_bit = lcg_range(rng, 0, (r == 0) ? MODULE_IDX_BITS : NUM_MODULES - 1);
        dut_write(DW_GARBAGE, r, i, dst_bit, src_bit);
      end
    end
  end
`endif
endtask

task automatic test_ctx_reset();
  /*verilator no_inline_task*/
  int unsigned v;
  int n_alarm;
  int unsigned zero[CTX_IMAGE_WORDS];
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) zero[w] = 0;
  for (int round = 0; round < 3; round++) begin
    set_traffic(TR_MIX, 0.4, 0.0);
    set_fc_rates(0.0, 0.0, 0.0, 0.0);
    ctx_start(-1, 0, 1);
    n_alarm = 0;
    for (int i = 0; i < 50 * CYCLES_PER_XING; i++) begin
      if (alarm !== 1'b0) n_alarm++;
      tick();
    end
    for (int b = 0; b <= NUM_MODULES; b++) begin
      reg_read(REG_CORR_CNT + 4 * b, v, 0);
      if (v != 0) fail($sformatf("CORR_CNT[%0d] %0d after reset", b, v));
      reg_read(REG_UNCORR_CNT + 4 * b, v, 0);
      if (v != 0) fail($sformatf("UNCORR_CNT[%0d] %0d after reset", b, v));
    end
    for (int m = 0; m < NUM_MODULES; m++) begin
      reg_read(REG_FRAME_ERR_CNT + 4 * m, v, 0);
      if (v != 0) fail($sformatf("FRAME_ERR_CNT[%0d] %0d after reset", m, v));
    end
    reg_read(REG_WDOG_TRIP_CNT, v, 0);
    if (v != 0) fail($sformatf("WDOG_TRIP_CNT %0d after reset", v));
    reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
    if (v != 0) fail($sformatf("VOTER_MISMATCH_CNT %0d after reset", v));
    reg_read(REG_ERR_STATUS, v, 0);
    if (v != 0) fail($sformatf("ERR_STATUS %02h after reset", v));
    reg_read(REG_CTX_STATUS, v, 0);
    if (v != 0) fail($sformatf("CTX_STATUS %08h after reset", v));
    reg_read(REG_MOD_STATE, v, 0);
    if (v != 32'(ALL_MODULES)) fail($sformatf("MOD_STATE %08h after reset", v));
    $display(
        "FIGURE ctx_reset: round %0d, random banks and state at reset: alarm_o high in %0d of %0d cycles, counters read 0",
        round, n_alarm, 50 * CYCLES_PER_XING);
    if (n_alarm != 0) fail("alarm_o high after a reset from a random state");
  end
  // the backdoor contents are gone: the banks read zero before any load
  ctx_start(-2, 0, 1);
  run_xings(2);
  check_bank_reads(0, zero, "ctx_reset bank 0 after reset");
  check_bank_reads(STAGING_BANK, zero, "ctx_reset staging after reset");
  ctx_load_contexts(-1);
endtask

// ================================================================ review finding 5
// A double-bit upset quarantines module m automatically; STAGE, fill and COMMIT m without a
// CLEAR: m is released at the SWAP and stays released (its old-select frames are poisoned but
// do not quarantine it again). Context backdoor for the flip; module state at the start.
task automatic test_ctx_requar();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  logic [NUM_MODULES-1:0] q;
  int m;
  int k;
  int j;
  int w;
  int n_q_after;
  int n_after;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(30);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  qtrack_module = m;
  run_to(xing + 2, lcg_range(rng, 1, 9));
  w = lcg_range(rng, 0, CTX_IMAGE_WORDS - 1);
  bank_flip(m, w, CODEWORD_BITS'(3) << lcg_range(rng, 0, DATA_BITS - 2));
  run_xings(4);
  read_quar(q);
  if (!q[m]) fail($sformatf("MOD_STATE %b: no automatic quarantine of module %0d", q, m));
  make_image(32'h3800, -1, img);
  stage_open(m);
  stage_fill(img, 1);
  commit_at(m, commit_xing_for(1), k, j);
  commit_finish(m, k, j, CTX_RESULT_COMMITTED, "ctx_requar commit after automatic quarantine");
  run_xings(30);
  read_quar(q);
  n_q_after = 0;
  n_after   = 0;
  for (int t = j; t < xing - LATENCY_XINGS - 1; t++) begin
    if (!q_seen.exists(t)) continue;
    n_after++;
    n_q_after += int'(q_seen[t]);
  end
  $display(
      "FIGURE ctx_requar: module %0d quarantined by a double-bit upset, SWAP at %0d: frame %0d Q %0d, %0d of %0d frames after the SWAP with Q, MOD_STATE %b",
      m, j, j - 1, q_seen.exists(j - 1) ? int'(q_seen[j-1]) : -1, n_q_after, n_after, q);
  if (q[m] || n_q_after != 0 || n_after == 0)
    fail($sformatf("module %0d did not resume at the SWAP", m));
  qtrack_module = -1;
endtask

// ================================================================ review finding 6
// QUARANTINE of the target in CHECKING and in ARMED aborts the commit with ABORT_QUAR (RESULT,
// ERR_STATUS.COMMIT, ERR_CODE at 0x0080); no SWAP. Then the commit to the quarantined module
// goes through. Module-state backdoor at the start; staging filled by backdoor.
task automatic test_ctx_abort_quar();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int k;
  int j;
  int sw_m;
  int sw_before;
  reg_op op;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(40);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  make_image(32'h3900, -1, img);
  stage_open(m);
  stage_fill(img, 0);
  for (int c = 0; c < 2; c++) begin
    reg_write(REG_ERR_CODE, 0, 0);
    reg_write(REG_ERR_STATUS, 32'hFF, 0);
    sw_before = trl_model_last_swap(sw_m);
    commit_at(m, commit_xing_for(6), k, j);
    // CHECKING: (k+1, 1) .. (k+3, 0); ARMED from (k+3, 1) to the boundary
    ctx_cmd_at((c == 0) ? k + 1 : k + 4, 4, CTX_OP_QUARANTINE, m, 0, op);
    run_xings(3);
    poll_state(CS_LOADING, 2, v);
    $display(
        "FIGURE ctx_abort_quar: QUARANTINE in %s (requested (%0d, %0d), COMMIT step %0d): RESULT %02h",
        pick(c == 0, "CHECKING", "ARMED"), op.req_xing, op.req_phase, k, result_of(v));
    if (result_of(v) != ERR_ABORT_QUAR)
      fail($sformatf("RESULT %02h, expected ABORT_QUAR", result_of(v)));
    reg_read(REG_ERR_CODE, v, 0);
    if (v != {REG_CTX_CMD, 8'h00, 8'(ERR_ABORT_QUAR)}) fail($sformatf("ERR_CODE %08h", v));
    reg_read(REG_ERR_STATUS, v, 0);
    if (!v[ERRS_COMMIT]) fail($sformatf("ERR_STATUS %02h without COMMIT", v));
    run_to(j + 2, 0);
    if (trl_model_last_swap(sw_m) != sw_before) fail("the model swapped after ABORT_QUAR");
  end
  commit_at(m, commit_xing_for(1), k, j);
  commit_finish(m, k, j, CTX_RESULT_COMMITTED, "ctx_abort_quar commit to the quarantined module");
endtask

// ================================================================ review finding 8
// A stage paused for 300 crossings commits; ARMED held beyond ORBIT_LEN + 16 crossings by BCRs
// (BCR_VALUE 7) trips the commit watchdog: LOADING, RESULT WATCHDOG, ERR_CODE 0x20 at 0x02D4,
// WDOG_LAST 1, one count; then the commit goes through. Module-state backdoor at the start;
// staging filled by backdoor.
task automatic test_ctx_wdog();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int k;
  int j;
  int x;
  int armed_from;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(20);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  make_image(32'h3A00, -1, img);
  stage_open(m);
  stage_fill(img, 0);
  run_xings(300);
  ctx_status(v);
  if (st_of(v) != CS_LOADING) fail($sformatf("CTX_STATUS %08h after a pause in LOADING", v));
  reg_read(REG_WDOG_TRIP_CNT, v, 0);
  if (v != 0) fail($sformatf("WDOG_TRIP_CNT %0d after a pause in LOADING", v));
  commit_at(m, commit_xing_for(1), k, j);
  commit_finish(m, k, j, CTX_RESULT_COMMITTED, "ctx_wdog commit after 300 crossings in LOADING");
  // ARMED beyond the bound
  reg_write(REG_BCR_VALUE, 7, 0);
  reg_write(REG_ERR_CODE, 0, 0);
  stage_open(m);
  stage_fill(img, 0);
  x = commit_xing_for(3);
  for (int t = x + 2; t < x + 2 + orb_len + 30; t++) fc_sched[t] = FC_BCR;  // BC never 0
  commit_at(m, x, k, j);
  armed_from = k + 2;
  run_to(armed_from + orb_len + 16 + 2, 2);
  poll_state(CS_LOADING, 3, v);
  $display(
      "FIGURE ctx_wdog: ARMED from step %0d held by BCRs, LOADING with RESULT %02h seen in crossing %0d (bound %0d crossings)",
      armed_from, result_of(v), xing, orb_len + 16);
  if (result_of(v) != ERR_WATCHDOG) fail($sformatf("RESULT %02h, expected WATCHDOG", result_of(v)));
  reg_read(REG_WDOG_LAST, v, 0);
  if (v != WDOG_COMMIT) fail($sformatf("WDOG_LAST %0d", v));
  reg_read(REG_WDOG_TRIP_CNT, v, 0);
  if (v != 1) fail($sformatf("WDOG_TRIP_CNT %0d", v));
  reg_read(REG_ERR_CODE, v, 0);
  if (v != {REG_WDOG_LAST, 8'h00, 8'(ERR_WATCHDOG)}) fail($sformatf("ERR_CODE %08h", v));
  reg_read(REG_ERR_STATUS, v, 0);
  if (!v[ERRS_WDOG]) fail($sformatf("ERR_STATUS %02h without WDOG", v));
  run_xings(32);
  reg_write(REG_BCR_VALUE, 0, 0);
  orbit_setup(20);
  commit_at(m, commit_xing_for(1), k, j);
  commit_finish(m, k, j, CTX_RESULT_COMMITTED, "ctx_wdog commit after the watchdog");
endtask

// Forced stuck state: two copies of u_commit.u_state written to CHECKING in LOADING (Test
// access), before any check ran; the model is told the cycle (trl_model_commit_force). CHECKING
// bound 4 crossings: LOADING, RESULT WATCHDOG, WDOG_LAST 1, one count, ERR_CODE 0x20 at 0x02D4,
// against the specification and the model. The write is one voter-mismatch cycle (Test access):
// VOTER_MISMATCH_CNT 1 and ERR_STATUS.VOTER, against both too. A commit goes through afterwards.
task automatic test_ctx_wdog_force();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int m;
  int k;
  int j;
  int f;
  int seen_loading;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(20);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  make_image(32'h3B00, -1, img);
  stage_open(m);
  stage_fill(img, 0);
  reg_write(REG_ERR_CODE, 0, 0);
  run_to(xing + 1, 5);
  f = xing;
  dut_write(DW_COMMIT_STATE, 0, 0, 0, 0, 0, CS_CHECKING);  // copies 0 and 1
  trl_model_commit_force(f, 4, CS_CHECKING);  // lands in (f, 4)
  seen_loading = -1;
  for (int n = 0; n < 8 && seen_loading < 0; n++) begin
    run_to(xing + 1, 2);
    ctx_status(v);
    if (st_of(v) == CS_LOADING) seen_loading = xing;
    else if (st_of(v) != CS_CHECKING)
      fail($sformatf("forced CHECKING: CTX_STATUS %08h in crossing %0d", v, xing));
  end
  run_xings(2);
  ctx_status(v);
  $display(
      "FIGURE ctx_wdog_force: CHECKING forced in crossing %0d, LOADING seen in crossing %0d, RESULT %02h",
      f, seen_loading, result_of(v));
  if (seen_loading < 0 || seen_loading > f + 4 + 1)
    fail("forced CHECKING not returned to LOADING within 4 crossings");
  if (st_of(v) != CS_LOADING || result_of(v) != ERR_WATCHDOG)
    fail($sformatf("CTX_STATUS %08h, expected LOADING with RESULT WATCHDOG", v));
  reg_read(REG_WDOG_LAST, v, 0);
  if (v != WDOG_COMMIT) fail($sformatf("WDOG_LAST %0d", v));
  reg_read(REG_WDOG_TRIP_CNT, v, 0);
  if (v != 1) fail($sformatf("WDOG_TRIP_CNT %0d", v));
  reg_read(REG_ERR_CODE, v, 0);
  if (v != {REG_WDOG_LAST, 8'h00, 8'(ERR_WATCHDOG)}) fail($sformatf("ERR_CODE %08h", v));
  reg_read(REG_ERR_STATUS, v, 0);
  if (!v[ERRS_WDOG] || !v[ERRS_VOTER]) fail($sformatf("ERR_STATUS %02h without WDOG and VOTER", v));
  reg_read(REG_VOTER_MISMATCH_CNT, v, 0);
  if (v != 1) fail($sformatf("VOTER_MISMATCH_CNT %0d after writing two copies once", v));
  commit_at(m, commit_xing_for(1), k, j);
  commit_finish(m, k, j, CTX_RESULT_COMMITTED, "ctx_wdog_force commit after the trip");
endtask

// ================================================================ second review, case 4
// Staging keeps no image: after a commit, STAGE 5 (mod N) then COMMIT without writing fails with
// CHECK_CRC and staging reads zero; so does a COMMIT with the old image's CRC written.
// Module-state backdoor at the start.
task automatic test_ctx_stage_keep();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned zero[CTX_IMAGE_WORDS];
  int unsigned v;
  int m0;
  int m;
  int k;
  int j;
  for (int w = 0; w < CTX_IMAGE_WORDS; w++) zero[w] = 0;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(30);
  m  = 5 % NUM_MODULES;
  m0 = (m + 1) % NUM_MODULES;
  make_image(32'h3C00, -1, img);
  stage_open(m0);
  stage_fill(img, 1);
  commit_at(m0, commit_xing_for(1), k, j);
  commit_finish(m0, k, j, CTX_RESULT_COMMITTED, "ctx_stage_keep first commit");
  for (int c = 0; c < 2; c++) begin
    stage_open(m);
    check_bank_reads(STAGING_BANK, zero, "ctx_stage_keep staging after STAGE");
    if (c == 1) reg_write(REG_STAGE_CRC, trl_model_image_crc(img), 0);
    ctx_cmd(CTX_OP_COMMIT, m, 0);
    run_xings(3);
    poll_state(CS_LOADING, 2, v);
    $display("FIGURE ctx_stage_keep: STAGE %0d then COMMIT %0d %s: RESULT %02h", m, m, pick(
             c == 0, "without writing", "with the old image's CRC"), result_of(v));
    if (result_of(v) != ERR_CHECK_CRC)
      fail($sformatf("RESULT %02h, expected CHECK_CRC", result_of(v)));
  end
  ctx_cmd(CTX_OP_ABORT, 0, 0);
endtask

// ================================================================ second review, case 5
// ABORT accepted while ARMED at cycle positions of crossings j - 1 and j (j the boundary, whose
// step ends (j + 1, 0)) prevents the SWAP; ALIGN_DELAY[m] is refused
// with ALIGN_ACTIVE in CHECKING and ARMED and accepted in LOADING. Module m quarantined by
// QUARANTINE; module-state backdoor at the start; staging filled by backdoor.
task automatic test_ctx_abort_armed();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  // (j + 1, 0), the cycle that ends with step j, is left open: the command may be checked
  // against the state after the step (SWAP)
  int pos_x[6] = '{-1, -1, 0, 0, 0, 0};
  int pos_p[6] = '{3, 9, 0, 5, 8, 9};
  logic [NUM_MODULES-1:0] q;
  int m;
  int k;
  int j;
  int sw_m;
  int sw_before;
  reg_op op;
  reg_op al;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  orbit_setup(24);
  m = lcg_range(rng, 0, NUM_MODULES - 1);
  ctx_cmd(CTX_OP_QUARANTINE, m, 0);
  make_image(32'h3D00, -1, img);
  stage_open(m);
  stage_fill(img, 0);
  run_xings(LATENCY_XINGS);
  set_align(m, 3);
  for (int c = 0; c < 6; c++) begin
    sw_before = trl_model_last_swap(sw_m);
    commit_at(m, commit_xing_for(2), k, j);
    al = reg_at(k + 1, 4, 1, REG_ALIGN_DELAY + 4 * m, 5, ERR_ALIGN_ACTIVE);
    reg_wait_done(al);
    al = reg_at(k + 4, 4, 1, REG_ALIGN_DELAY + 4 * m, 6, ERR_ALIGN_ACTIVE);
    reg_wait_done(al);
    ctx_cmd_at(j + pos_x[c], pos_p[c], CTX_OP_ABORT, 0, 0, op);
    run_to(j + 2, 2);
    poll_state(CS_LOADING, 2, v);
    read_quar(q);
    $display(
        "FIGURE ctx_abort_armed: ABORT requested (%0d, %0d), boundary %0d, planned (%0d, %0d): RESULT %02h, module %0d quarantined %0d",
        op.req_xing, op.req_phase, j, j + pos_x[c], pos_p[c], result_of(v), m, q[m]);
    if (op.req_xing != j + pos_x[c] || op.req_phase != pos_p[c])
      fail("ABORT not requested on the planned cycle");
    if (result_of(v) != ERR_ABORT_CMD)
      fail($sformatf("RESULT %02h, expected ABORT_CMD", result_of(v)));
    if (!q[m]) fail("the module was released: SWAP after ABORT");
    if (trl_model_last_swap(sw_m) != sw_before) fail("the model swapped after ABORT");
  end
  set_align(m, 4);
  ctx_cmd(CTX_OP_ABORT, 0, 0);
endtask

// ================================================================ cover: random operations
// Random commands (STAGE, COMMIT, ABORT, QUARANTINE, CLEAR, some refused), staging filled by
// backdoor, random fast commands with LINK_RESET (TRAIN_LEN 0..4), flips into banks, module
// releases by backdoor while IDLE: the cross of the COVER line, everything against the model.
task automatic test_cover_ctx();
  /*verilator no_inline_task*/
  int unsigned img[CTX_IMAGE_WORDS];
  int unsigned v;
  int pick;
  int tgt;
  int n_cmds;
  set_traffic(TR_MIX, 0.4, 0.0);
  set_state('0, '0);
  reg_write(REG_TRAIN_LEN, 3, 0);
  orbit_setup(16);
  set_fc_rates(0.05, 0.08, 0.02, 0.01);
  fc_p_link_reset = 0.25;
  reg_write(REG_CTRL, 1, 0);
  tgt = 0;
  n_cmds = 0;
  for (int i = 0; i < run_len; i++) begin
    if (reg_q.size() == 0 && reg_cur == null && lcg_range(rng, 0, 3) == 0) begin
      ctx_status(v);
      pick = lcg_range(rng, 0, 99);
      if (st_of(v) == CS_IDLE && pick < 30) begin
        tgt = lcg_range(rng, 0, NUM_MODULES - 1);
        ctx_cmd(CTX_OP_STAGE, tgt, -1);
      end else if (st_of(
              v
          ) == CS_LOADING && !v[CTXS_CLEAR_BUSY] && !v[CTXS_CRC_WRITTEN] && pick < 60) begin
        make_image(32'h4000 + i, -1, img);
        stage_fill(img, 0);
      end else if (st_of(v) == CS_LOADING && v[CTXS_CRC_WRITTEN] && pick < 70) begin
        ctx_cmd(CTX_OP_COMMIT, int'((v >> CTXS_TARGET_LSB) & 15), -1);
      end else if (pick < 74) begin
        ctx_cmd(CTX_OP_ABORT, 0, -1);
      end else if (pick < 80) begin
        ctx_cmd(CTX_OP_QUARANTINE, lcg_range(rng, 0, NUM_MODULES - 1), -1);
      end else if (pick < 88) begin
        ctx_cmd(CTX_OP_CLEAR, lcg_range(rng, 0, NUM_MODULES), -1);
      end else if (pick < 90) begin
        ctx_cmd(lcg_range(rng, 0, 15), lcg_range(rng, 0, 15), -1);
      end else if (pick < 93) begin
        run_to(xing, lcg_range(rng, 1, 9));
        bank_flip(lcg_range(rng, 0, NUM_BANKS - 1), lcg_range(rng, 0, CTX_IMAGE_WORDS - 1),
                  CODEWORD_BITS'(1) << lcg_range(rng, 0, CODEWORD_BITS - 1));
      end else if (pick < 96 && st_of(v) == CS_IDLE) begin
        // reload a quarantined module's bank by backdoor and release it
        pick = lcg_range(rng, 0, NUM_MODULES - 1);
        reg_read(REG_MOD_STATE, v, 0);
        if (v[pick]) begin
          reload_bank(pick);
          ctx_status(v);
          if (st_of(v) == CS_IDLE) release_module(pick);
        end
      end
      n_cmds++;
    end
    run_xings(1);
  end
  set_fc_rates(0.0, 0.0, 0.0, 0.0);
  $display("FIGURE cover_ctx: %0d operations over %0d crossings", n_cmds, run_len);
endtask

// ================================================================ reserved context reads
// Reads of reserved addresses in the context range answer READ_RESERVED with data 0 and record it
// in ERR_CODE (Registers): window words 180 and 255 of an own bank and of staging, bank N, the
// word after STAGE_CRC. Each against the specification's code and the model.
task automatic test_ctx_read_reserved();
  /*verilator no_inline_task*/
  int addrs[$];
  int unsigned v;
  addrs = {
      REG_CTX_WIN + 4 * CTX_IMAGE_WORDS,
      REG_CTX_WIN + 1024 * (NUM_MODULES - 1) + 4 * 255,
      REG_CTX_WIN + 1024 * NUM_MODULES,
      REG_STAGE_WIN + 4 * CTX_IMAGE_WORDS,
      REG_STAGE_CRC + 4
  };
  foreach (addrs[i]) begin
    reg_write(REG_ERR_CODE, 0, 0);
    run_xings(1);
    reg_read(addrs[i], v, ERR_READ_RESERVED);
    if (v != 0) fail($sformatf("reserved read %04h returned %08h", addrs[i], v));
    run_xings(1);
    reg_read(REG_ERR_CODE, v, 0);
    if (v != {16'(addrs[i]), 8'h00, ERR_READ_RESERVED})
      fail($sformatf("ERR_CODE %08h after a reserved read of %04h", v, addrs[i]));
  end
  reg_write(REG_ERR_STATUS, 32'h1 << ERRS_REG, 0);
  $display("FIGURE ctx_read_reserved: %0d reserved context reads refused with READ_RESERVED",
           addrs.size());
endtask

// ================================================================ dispatch
function automatic bit ctx_test_known(input string name);
  case (name)
    "ctx_ops", "ctx_swap_same", "ctx_swap_new", "ctx_upset_single", "ctx_upset_double",
        "ctx_isolation", "ctx_commit_resync", "ctx_upset_staging", "ctx_sat_quar",
        "ctx_bcr_armed", "ctx_clear_scrub", "ctx_clear_offset", "ctx_clear_phase",
        "ctx_load_scrub", "ctx_reset", "ctx_requar",
        "ctx_abort_quar", "ctx_wdog", "ctx_wdog_force", "ctx_stage_keep", "ctx_abort_armed",
        "ctx_read_reserved", "cover_ctx":
    return 1;
    default: return 0;
  endcase
endfunction

task automatic run_ctx_test(input string name);
  /*verilator no_inline_task*/
  mod_state_by_model = 1;
  // replay tests start (and restart) themselves
  if (name != "ctx_swap_same" && name != "ctx_upset_single" && name != "ctx_isolation" &&
      name != "ctx_reset") begin
    set_traffic(TR_MIX, 0.4, 0.0);
    set_fc_rates(0.0, 0.0, 0.0, 0.0);
    ctx_start(-1);
  end
  case (name)
    "ctx_ops": test_ctx_ops();
    "ctx_swap_same": test_ctx_swap_same();
    "ctx_swap_new": test_ctx_swap_new();
    "ctx_upset_single": test_ctx_upset_single();
    "ctx_upset_double": test_ctx_upset_double();
    "ctx_isolation": test_ctx_isolation();
    "ctx_commit_resync": test_ctx_commit_resync();
    "ctx_upset_staging": test_ctx_upset_staging();
    "ctx_sat_quar": test_ctx_sat_quar();
    "ctx_bcr_armed": test_ctx_bcr_armed();
    "ctx_clear_scrub": test_ctx_clear_scrub();
    "ctx_clear_offset": test_ctx_clear_offset();
    "ctx_clear_phase": test_ctx_clear_phase();
    "ctx_load_scrub": test_ctx_load_scrub();
    "ctx_reset": test_ctx_reset();
    "ctx_requar": test_ctx_requar();
    "ctx_abort_quar": test_ctx_abort_quar();
    "ctx_wdog": test_ctx_wdog();
    "ctx_wdog_force": test_ctx_wdog_force();
    "ctx_stage_keep": test_ctx_stage_keep();
    "ctx_abort_armed": test_ctx_abort_armed();
    "ctx_read_reserved": test_ctx_read_reserved();
    "cover_ctx": test_cover_ctx();
    default: ;
  endcase
  finish_test();
endtask
/* verilator lint_on WIDTHEXPAND */
