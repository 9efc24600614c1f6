// Cover of control-register combinations per frame: REPORT_CORRECTED x corrected frame x module
// states x ORBIT_LEN x TEST x commit state, from the bench's accepted writes and the model.
// Called every monitored cycle from the monitor (before check_frame); printed at the end.

localparam int CREG_RC = 2;  // CTRL.REPORT_CORRECTED
localparam int CREG_CORR = 2;  // some module's frame read a corrected word (model)
localparam int CREG_MODS = 3;  // all quarantined, some, none
localparam int CREG_ORBIT = 2;  // ORBIT_LEN <= 512 (BC fits the header's 9 bits), above
localparam int CREG_TEST = 3;  // no TEST, TEST with TEST_PATTERN all zero, TEST with a pattern
localparam int CREG_COMMIT = 5;  // IDLE, LOADING, CHECKING, ARMED, SWAP..RETURN
localparam int CREG_BINS = CREG_RC * CREG_CORR * CREG_MODS * CREG_ORBIT * CREG_TEST * CREG_COMMIT;
localparam int CREG_ORBIT_SHORT = 512;
localparam int CREG_ORBIT_RESET = 3564;

typedef struct {
  int          from_xing;
  int          addr;
  int unsigned data;
} creg_write_t;

int           creg_hits         [CREG_BINS];
int           creg_samples = 0;
// The same cross as a cover group: bins by name in the coverage data (make coverage).
covergroup cg_regs_t with function sample (bit report_corrected, bit corrected, int modules,
                                          bit orbit_long, int test, int commit);
  rc: coverpoint report_corrected {bins rc_off = {0}; bins rc_on = {1};}
  corr: coverpoint corrected {bins corr_none = {0}; bins corr_some = {1};}
  mods: coverpoint modules {bins quar_all = {0}; bins quar_some = {1}; bins quar_none = {2};}
  orbit: coverpoint orbit_long {bins orbit_short = {0}; bins orbit_long = {1};}
  tst: coverpoint test {bins test_off = {0}; bins test_zero = {1}; bins test_pattern = {2};}
  cmt: coverpoint commit {
    bins c_idle = {0}; bins c_loading = {1}; bins c_checking = {2}; bins c_armed = {3};
    bins c_swap_return = {4};
  }
  regs: cross rc, corr, mods, orbit, tst, cmt;
endgroup
cg_regs_t     cg_regs = new;
creg_write_t  creg_pending      [$];  // accepted writes not yet in force for the sampled frame
reg_op        creg_seen_bd = null;  // last op seen on each register path
reg_op        creg_seen_i2c = null;
int unsigned  creg_ctrl = 0;
int unsigned  creg_orbit_len = CREG_ORBIT_RESET;
int unsigned  creg_pattern      [TEST_PATTERN_REGS];
bit           creg_was_locked = 0;

function automatic void creg_reset_values();
  creg_pending.delete();
  creg_seen_bd = null;
  creg_seen_i2c = null;
  creg_ctrl = 0;
  creg_orbit_len = CREG_ORBIT_RESET;
  foreach (creg_pattern[k]) creg_pattern[k] = 0;
endfunction

function automatic void creg_apply(input creg_write_t w);
  if (w.addr == int'(REG_CTRL)) creg_ctrl = w.data;
  else if (w.addr == int'(REG_ORBIT_LEN)) creg_orbit_len = w.data & 32'hFFF;
  else if (w.addr >= int'(REG_TEST_PATTERN) && w.addr < int'(REG_TEST_PATTERN) + 4 * TEST_PATTERN_REGS)
    creg_pattern[(w.addr-int'(REG_TEST_PATTERN))/4] = w.data;
endfunction

function automatic void creg_sample(input int t);
  int info[4];
  int n_quar;
  int corr;
  int mods;
  int test;
  int cs;
  int cls;
  int idx;
  bit pattern;
  while (creg_pending.size() > 0 && creg_pending[0].from_xing <= t)
    creg_apply(creg_pending.pop_front());
  n_quar = 0;
  corr = 0;
  for (int m = 0; m < NUM_MODULES; m++) begin
    trl_model_frame_info(t, m, info);
    n_quar += (info[0] != 0) ? 1 : 0;
    if (info[2] != 0) corr = 1;
  end
  mods = (n_quar == NUM_MODULES) ? 0 : (n_quar > 0) ? 1 : 2;
  pattern = 0;
  foreach (creg_pattern[k]) if ((creg_pattern[k] & 32'h07FF_FFFF) != 0) pattern = 1;  // 27 code bits
  test = (fc_class_at.exists(t) && fc_class_at[t] == fc_class(int'(FC_TEST))) ? (pattern ? 2 : 1) : 0;
  cs = int'(trl_model_ctx_status_at(t) & 7);
  cls = (cs <= 3) ? cs : 4;
  idx = (((((int'(creg_ctrl[0]) * CREG_CORR + corr) * CREG_MODS + mods) * CREG_ORBIT +
          int'(creg_orbit_len > CREG_ORBIT_SHORT)) * CREG_TEST + test) * CREG_COMMIT) + cls;
  creg_hits[idx]++;
  creg_samples++;
  cg_regs.sample(creg_ctrl[0], corr != 0, mods, creg_orbit_len > CREG_ORBIT_SHORT, test, cls);
endfunction

// An op's request went to the model (model_request): note an accepted write with the aligned
// crossing it is in force from (writes before the lock: from crossing 0).
function automatic void creg_note(input reg_op op);
  if (!op.write || op.model_err != 0) return;
  creg_pending.push_back('{
      from_xing: !locked ? 0 : (op.req_phase == CYCLES_PER_XING - 1) ? op.req_xing + 1 : op.req_xing,
      addr: op.addr,
      data: op.data
  });
endfunction

function automatic void cover_regs_cycle();
  if (creg_was_locked && !locked && !phase_unlocked) creg_reset_values();  // a reset: reset values
  creg_was_locked = locked;
  // Both paths hold their op (reg_cur backdoor, mon_cur I2C) for at least one cycle after the
  // request, so polling every cycle sees each.
  if (reg_cur != null && reg_cur != creg_seen_bd) begin
    creg_seen_bd = reg_cur;
    creg_note(reg_cur);
  end
  if (mon_cur != null && mon_cur != creg_seen_i2c) begin
    creg_seen_i2c = mon_cur;
    creg_note(mon_cur);
  end
  if (locked && phase == CYCLES_PER_XING - 1 && xing >= int'(LATENCY_XINGS))
    creg_sample(xing - LATENCY_XINGS);
endfunction

function automatic void cover_regs_print();
  string hit_list;
  int hit;
  hit = 0;
  hit_list = "";
  for (int i = 0; i < CREG_BINS; i++) begin
    if (creg_hits[i] == 0) continue;
    hit++;
    hit_list = {hit_list, $sformatf(" %0d:%0d", i, creg_hits[i])};
  end
  $display("COVER regs cross %0d/%0d (report corrected x corrected x module states x orbit x test x commit, %0d crossings)",
           hit, CREG_BINS, creg_samples);
  $display("COVBINS regs dims %0d,%0d,%0d,%0d,%0d,%0d samples %0d hits%s", CREG_RC, CREG_CORR,
           CREG_MODS, CREG_ORBIT, CREG_TEST, CREG_COMMIT, creg_samples, hit_list);
endfunction

final cover_regs_print();
