# Trelleborg-AE

Radiation-tolerant on-detector autoencoder for a calorimeter trigger path: every bunch crossing it
encodes 12 sensor modules (4 in the small build) of 48 trigger cells into up to 12 six-bit latents
each, zero-suppresses them and packs them fairly onto 4 (2) output lanes, exactly six crossings
after the input. One 400 MHz clock, ten cycles per crossing; SystemVerilog, ASAP7 reference flow.

```
 in_valid_i[N] in_data_i[N][54]         fc_strobe_i fc_code_i[8]       i2c_scl_i i2c_sda_i
      |                                        |                          |   i2c_sda_oe_o
      v                                        v                          v
  +--------+  act map   +---------+ latents +---------+ pkt desc +----------+  lane_data_o[L][16]
  | trl_in |----------->| trl_mac |-------->| trl_fmt |--------->| trl_pack |--> lane_sof_o
  +--------+            +---------+         +---------+          +----------+
      ^ cfg               ^ ctx stream (2 views per module)          ^ timing
      |                   |                                          |
  +---------+ ctx access +---------+  events  +------------+         |
  | trl_i2c |----------->| trl_ctx |--------->| trl_health |--> alarm_o
  | regfile |            +---------+          +------------+         |
  +---------+                                                        |
      ^ timing: phase, crossing slot, BC and fast-command event, from trl_fc to every unit
```

## Layout

| path | contents |
|---|---|
| `rtl/` | RTL, one module per file; file lists `trl_large.f`, `trl_small.f`; lint waivers `trl_lint.vlt` |
| `dv/model/`, `dv/tb/`, `dv/unit/` | C reference model over DPI-C and its self-test; top-level bench, tests, runner, test lists (`tests.txt` in CI, `tests_long.txt`); trl_pack and trl_i2c unit benches |
| `dv/sva/` | bound SVA checkers: units, top ports, hand-overs, context store, I2C, formal properties |
| `dv/formal/`, `dv/cov/`, `dv/mutants/`, `dv/gls/` | `make formal`, `make coverage`, `make mutants`, netlist tests |
| `dv/tests/known_fail.txt` | failing tests kept in the suite, with reasons |
| `doc/` | interface specification, top-level testplan, design review, [Sign-off figures](doc/signoff.rst) |
| `syn/` | OpenROAD flow config and SDC for ASAP7, report table script, TMR check, net load count (`make -C syn loads`) |
| `sw/trl_regs.h` | register map for control software |

## Use

```
make ci                 # what CI runs (.ci/run): lint, elab, model-test, formal, bench builds,
                        # test list and unit benches (instrumented), coverage report, mutants
make lint test elab     # without formal, coverage and mutants, one after the other
make formal             # SymbiYosys proofs (in CI); make formal-ctx-long: the two long ones
make coverage           # the test list (its runs are the coverage runs), unit coverage runs, report (in CI)
make mutants            # the mutation table run on a scratch copy (in CI)
make test-long          # outside CI: the large build's runs through the I2C pins (tests_long.txt)
make synth              # outside CI: synthesis and the TMR check (SYN_BUILD=large|small, SYN_UNITS=...)
make pnr                # outside CI: synthesis to routing per block (PNR_BLOCKS=BUILD.MODULE ...)
make gls                # outside CI, after make pnr: netlist X-start, upset and top-bench smoke runs
make gls-top-xstart gls-top-upset gls-top-port  # outside CI, after make synth SYN_BUILD=small:
                        # the whole small top's netlist (gls-top-port not yet run on it)
make -C syn synth-datapath SYN_BUILD=large|small  # outside CI, after the whole top's synthesis:
                        # its data-path timing, the unbuffered reset nets set aside
make -C syn loads LOAD_UNIT=trl_pack LOAD_NETS='ph*'  # outside CI: loads on named nets of one
                        # small-build unit (Yosys alone, generic cells)
```

Tools: Verilator 5.052, slang 11, Yosys with read_slang, SymbiYosys with its solvers, eqy, gcc,
ccache (installed by `.ci/run`), Icarus Verilog 13 for `make gls`, and for `make synth` and
`make pnr` the OpenROAD flow scripts in `$FLOW_HOME` with the ASAP7 platform.

Registers: ID reads 0x54524C31 ("TRL1"); BUILD reads 0x0280040C in the large build (N 12, L 4,
C 640) and 0x01400204 in the small one (N 4, L 2, C 320).

## Features (built and tested)

- Both builds from one package parameter: 12 modules / 4 lanes / 640 bits per crossing; 4 / 2 / 320.
- trl_in: 16-slot input ring per module (ALIGN_DELAY 0..15), missing beats zeroed and counted,
  float-code decode, per-cell pedestal and 10-bit gain, saturation, TEST substitution.
- trl_mac: 144 lanes per module (lanes 77..79 of layer 2 have no MAC, so 141 carry logic), never
  shared; layer 1 on 64 lanes over 9 taps, layer 2 on 80 lanes over 10 rows; bias, ReLU, rounding.
- trl_fmt, trl_pack: zero suppression, ranking, guarantee, fair water-fill with a triplicated
  deficit per module (20 bits large, 7 small, range 3.4 times the proved bound (N - 1) S / 2),
  truncation, header-only packets for quarantined or poisoned frames, striping, training word.
- trl_fc: triplicated input register, phase lock, five codes at Hamming distance 4, BC, RESYNC,
  TEST, LINK_RESET, watchdogs; a triplicated shadow of the phase counter: a phase outside 0..9,
  a jump (counter and shadow disagree) or four off-phase strobes with codes of the table in a row
  on one phase restart the block, which relocks with no reset; the cut work (clear, COPY, check
  pass) is redone in crossing 0 of the new lock.
- trl_ctx: 13 (5) SECDED banks scrubbed every cycle; triplicated commit FSM (CRC-32 and range
  check before SWAP at the orbit boundary, ABORT), CLEAR, quarantine, watchdogs.
- trl_i2c: Fast-mode Plus target (60 ns spike filter, lines taken out of reset with no edge,
  START and STOP only after 48 cycles of SCL high, so a zero-hold SDA change on a ringing SCL fall
  is data; 16-bit auto-increment pointer, 32-bit words, NACK on refusal) on the triplicated
  register file; writes applied at the crossing boundary.
- trl_health: error, upset and watchdog counters, sticky status, `alarm_o`.
- Reset: three synchronizers and a 2-of-3 voter per triplicated copy, so one upset resets no
  control state; the three copies kept through synthesis (checked by `syn/check_tmr.py`).

## Measured results

Per-requirement figures, detail and notes: [Sign-off figures](doc/signoff.rst).

| figure | measured | make target, commit |
|---|---|---|
| tests | this landing (0f25d5f, clean clone): top level 250 of 250 runs passed (185 small, 65 large), every frame against the model (3,179 s of simulator CPU); `model-test` 410 of 410; unit benches 33 of 33 (trl_pack 9, trl_i2c 24: eight parts, three seeds); lint and elab clean on both builds; known failures: none; `make test-long` (large build through the I2C pins) 3 of 3 (4,596 s of simulator CPU) | `make ci`, 0f25d5f; `make test-long`, ecff84b |
| accuracy | 100 % of latents within 1 LSB of the double path (172,512 of 172,512 in each of seeds 1 and 2; target 99.5 %), on the SIGNED context rule of the test plan's generator rules, threshold 0, with the accuracy test's calibration (Test plan, Tests: accuracy) | `make test` (`large/accuracy`), 0f25d5f |
| coverage | lines 822/858, 95.8 %; branches 579/596, 97.1 %; every unit 90 % or more (trl_ctx 97.0 / 95.5 %, trl_i2c with the register file 96.1 / 96.0 %, shared logic 91.1 % of lines); cover bins 902 hit, 5 excluded (with reasons), 0 listed misses, 0 neither | `make coverage`, 0f25d5f |
| formal | 17 of 17 PASS, 273 s in CI; the two long proofs PASS, 72 s and 220 s, on the RTL of 225003e, not rerun | `make formal`, 0f25d5f; `make formal-ctx-long`, RTL of 225003e |
| mutants | 43 rows (30 of the first draw, 13 of the second, over the RTL changed to 7f61267): 41 killed, 1 equivalent, 1 waived, 0 survived, 0 without a verdict, in the clean-clone CI (8 jobs, report and mutants 118 s); three drawn lines not rows (Known issues) | `make mutants` in `.ci/run`, 0f25d5f |
| CI time | this landing (0f25d5f): 1,055 s (17.6 minutes) on 8 cores, 5,554 s of CPU (checks and bench builds 443 s, list and unit runs to 933 s, report and mutants to 1,051 s); aim half an hour: met on 8 cores | `.ci/run` on a clean clone, 0f25d5f |
| synthesis | full-size large top: 2,839,589 cells, 357,252.6 um2, TMR check PASS (796 registers), data-path WNS -1,187.0 ps at WC (a miss, not placed); small top: 811,790 cells, 110,841.1 um2, TMR check PASS (363 registers), data-path WNS +307.1 ps at WC | `make synth SYN_UNITS=trl_top ABC_AREA=1` and `make -C syn synth-datapath`, 80a0b72; `make synth SYN_BUILD=small` and `synth-datapath`, 938d569 |
| layout | 15 small blocks routed clean (trl_fc, trl_i2c_target (its line-conditioning mend: 2,762 cells, setup WNS +1462.2 ps at WC and +1731.4 ps at BC, hold +18.8 ps, 0 DRC, e886210), trl_ctx_clear, trl_ctx_commit, trl_ctx_scrub, trl_ctx_scrub_staging, trl_ctx_acc, trl_pack_lane, trl_pack, trl_fmt, trl_health, trl_regfile_cal, trl_regfile_read, trl_in_module, trl_mac_l1 at 44,259 cells): every net routed, 0 DRC, setup WNS +541.1 ps or more at WC, hold WNS +1.7 ps or more (trl_regfile_read's second attempt: 13,116 cells, +1228.0 / +1673.5 ps, hold +19.3 ps); trl_mac_l2 and trl_regarray not routed | `make pnr`, e886210 (trl_i2c_target), 3472a6e, 5dcd56a, c3c550b, eddc6cd, 5e6860c, 865e29a (trl_ctx_acc), e4ca495 (trl_in_module), f42bdfd (trl_regfile_read) (trl_pack_lane 1b446e5) |
| netlist tests | whole small top through its ports (lock, BCR, LINK_RESET, ORBIT_LEN over I2C): on the netlist of 938d569 (812 k cells) X-start **fails** (`alarm_o` unknown on cycles 17 to 24 after reset: the packer's triplicated allocation registers load unknown descriptor values, Known issues), upsets not run; on that of 5dcd56a (813 k cells, the I2C target before its present line conditioning) X-start pass (17,538 copy flops and every output known, 5,398 cycles), 24 one-copy upsets pass, the two-copy control (ORBIT_LEN) changes outputs in 8 cycles; X-start and one-cycle upsets pass on routed trl_fc, trl_i2c_target, trl_ctx_clear, trl_health, trl_ctx_commit, trl_pack, trl_fmt, trl_ctx_acc (trl_health and trl_pack weak; trl_i2c_target of e886210 under I2C transfers to its address: 300 copy flops, 300 upsets, outputs changed in 821 of 53,585 cycles); routed trl_in_module: X-start **fails** (`act_o` unknown from cycle 800 under random phase-control inputs, cause not confirmed); `gls-port` 231 frames, 0 mismatches; `gls-top-port` not run on the netlist | `make gls-top-xstart`, netlist of 938d569, bench ecff84b; `make gls-top-xstart`, `gls-top-upset`, netlist of 5dcd56a; `make gls`, e886210 (trl_i2c_target, bench 1a4ff3e), 3472a6e, 5dcd56a, 865e29a (trl_ctx_acc), e4ca495 (trl_in_module); bench 200c17b (a0ee9a9 for trl_health's upsets, 7f61267 for trl_ctx_acc and trl_in_module) |

## Known issues

Release 1.0 is not made: its gate is not met (layout of every block, the full-size top's data-path
timing, the whole-top netlist smoke).

Not yet built or not yet run:
- `make pnr`: fifteen small blocks routed clean (Sign-off figures, Place and route), most of
  them of the RTL before later changes in their units (trl_fc, trl_in_module, trl_mac_l1,
  trl_ctx_clear, trl_ctx_commit, trl_ctx_acc, trl_pack, trl_pack_lane and the register file
  changed since their runs); trl_in_module and trl_regfile_read clean on their second attempts;
  trl_regarray's second attempt (zero hold margin) stopped in detailed routing for memory and
  resumed from its global route, not finished at this landing (8,908 violations after the
  detailed router's first pass; Sign-off figures, Place and route); trl_mac_l2 (57 k cells) not
  attempted. Logic in no row: trl_ctx's
  own 35,395 cells (the SECDED decoders, write ports, view multiplexers), the register file's own
  logic and its other 28 fields (9,538 cells), trl_top's joins and reset tree; the whole top and
  the large trl_pack and trl_fmt are not rows.
- Full-size top (RTL 80a0b72): data-path WNS -1,187.0 ps at WC after synthesis (`make -C syn
  synth-datapath`), on the phase decode's unbuffered fan-out from trl_fc into every trl_in module;
  not placed, so the figure after buffering is not known. The RTL answer is built (per-instance
  copies of the phase control in trl_in, trl_mac, trl_ctx and trl_pack, below) and the full-size
  top is not synthesized again (about three hours alone on the machine; the last two landings'
  machine time went to layout rows: this one's to trl_regfile_read and trl_regarray), so the
  figure is of the RTL without it. One attempt at the full-size timing so far. Area script only (the speed
  script did not finish).
- Phase control: every trl_in module, trl_mac_l1 and trl_mac_l2 instance, context bank (read
  row) and packer lane registers its own copy, decoded from the next phase, and so do each
  module's map capture (`act.valid`), each module's deficit and the start s (D and s update
  enable), and trl_ctx's commit FSM, clear engine and access unit (step); all copies carry keep
  (loads by `make -C syn loads` on the small build in the Sign-off figures, Synthesis); not
  measured at full size. The update enable and the steps keep one AND per copy with this cycle's
  phase in 0..9 (a forced value is not known a cycle early). Still shared: trl_ctx's stamp and
  open decodes (one unit each, 5 and 6 loads) and, on the first locked cycle, the lock and phase
  bit 0 into every bank's read row: each is 1 on that cycle, which a registered copy cannot see a
  cycle early; the register file's phase-9 write-commit decode into every field's enable (620
  fields in the large build; a per-group copy leaves the same current-cycle gate on the path:
  Design review, Release review F6); trl_pack's `ph[1]` and `ph[8]` (624 and 358 loads).
- Netlist tests: `gls-top-port` (the small top bench on the 813 k-cell netlist) not run: its
  Verilator build was stopped at 14 minutes and 8.1 GB for memory (the same bench passes on the
  RTL); it places I2C writes only, so no register read runs on a netlist. `gls-top-upset` uses
  ORBIT_LEN, BCR_VALUE and TRAIN_LEN (BCR, LINK_RESET, ORBIT_LEN written over I2C) but not CTRL or
  the commit FSM (no corrected frame, no CTX_CMD write: one I2C word is 4,450 cycles, and Icarus
  takes 0.47 s a cycle on the whole top), so their 12 flips show only that one copy leaves the
  outputs alone; its negative control is one register (ORBIT_LEN); trl_health's upset run has no
  mismatch output and seldom reads a counter; the routed trl_ctx_clear, trl_ctx_commit and
  trl_health are of the RTL before later fixes (trl_ctx_commit, trl_ctx_clear, trl_in, trl_fc,
  trl_health, register file).
- `gls-top-xstart` fails on the whole small top's netlist of 938d569 (Sign-off figures, Netlist
  tests): the triplicated `u_spare`, `u_wanting`, `u_share` and `u_win` of trl_pack_alloc load
  from the packet descriptors, which have no reset, so from X all three copies hold X on cycles
  9 to 49 after reset, the packer's voter mismatch is unknown, ERR_STATUS.VOTER is unknown for the
  rest of the run and `alarm_o` on cycles 17 to 24 (then 1, from ERR_STATUS.FRAME). In silicon the
  copies load the same value; the fix (those registers loaded only from descriptors that are
  valid, or the descriptors' payload reset) is not built, so `gls-top-upset`, whose record is the
  X-start run's, is not run on this netlist.
- The platform's `fakeregfile_128x64.v` has pins unlike its Liberty and LEF views and ORs writes
  into memory, so the netlist tests use `dv/gls/fakeregfile_128x64.v`.
- Phase restart: not run on the check pass's last row, with upsets in the unlocked cycles (the
  model does not follow scrub write-backs there cycle by cycle), or on a COPY with the copy checks
  on (they pause for a COPY cut by a restart).
- Formal: ctx_check_ref closes (the check, no cut, against the reference's own bitwise CRC-32,
  cut passes included, with ctx_check_step's lemma on the register's load value; the reference's
  next CRC value is cut free, one value into both registers). commit_check closes with the
  check's CRC register cut free; the uncut form is still open as one run (16 minutes), and its
  statement is commit_check's, since a cut only adds behaviours and the commit rules read the
  check's code, not the CRC value. ctx_check_row_pairs is undecided (bounded; ctx_check_crc and
  ctx_check_step prove the row update for every value instead); first-frame checks not rerun;
  pack_lane rests on two harness lemmas (Sign-off figures, Formal).
- Mutants: a unit's share of the first draw's 30 is the draw's (4 rows, trl_fmt 2), not its size;
  the second draw's 13 (over the lines changed from 4d355bf to 7f61267) is by changed lines
  (Sign-off figures, Mutants). Three of its 16 lines are not rows: M31 (trl_fc's TEST decode from
  any strobe) and M38, M41 (two reset values in trl_in_module) pass every test run on them and no
  proof settles them; argued without effect at the ports, not proved. The 43 rows are not run on
  a clean clone (4 jobs on the loaded machine).
- `cover_walk` requests its commands on phases 2..6 only; phase-0 requests are run by directed
  tests (`ctx_clear_phase`, `ctx_clear_offset`, `ctx_abort_armed`); a walk on every phase passed
  seeds 1..10 on a scratch copy and is not in the list.

Failing tests (`dv/tests/known_fail.txt`): none.

Missed or unmeasured targets:
- CI time on 2 cores: not measured; at least 46 minutes from this landing's CPU time (5,554 s,
  half that of the run of ec0f9b6 on the same list but one test: the machine, not the list),
  inside the 120-minute limit, not inside the half-hour aim; the I2C tests through the pins take
  most of the list's CPU (`small/i2c_ops` 281 s, `small/i2c_reset_edge` 183 s).
- `make pnr`, the full-size timing and the netlist tests: above.

Weaknesses found:
- I2C line conditioning (Design review, I2C line-conditioning review): the target's own SDA
  changes come about 63 ns after SCL crosses its threshold, so its data hold at the pins is
  short of 0 (about -57 ns with Fast-mode Plus falls, -235 ns with 300 ns falls: L4; not
  changed); a 5 to 50 ns SDA glitch just after a data change at the minimum tSU;DAT can make a
  START or STOP (L5; not changed); the internal SDA hold is about 130 ns, not the standard's
  300 ns (L6). The rule that a second SDA edge in the window makes the first take effect at once
  is made with SCL held high only: by the unit bench's part `double_edge` and by the top-level
  test `i2c_double_edge` (there only the pairs at the end of a write 1..3 bytes into a word and in
  a read's ACK and NACK slots); at the pins and in the model that the first acts at the second
  edge rather than on its own 48th cycle shows only in the report's cycle (allowed 64 cycles), so
  it is checked by the bound assertion `a_cond_on_second_edge` on the target's internals alone.
- The I2C checker accepts either outcome where the target's filters, a cycle off its own, may
  decide otherwise (a line changing within 2 samples of its first level out of reset, an SCL
  fall within 2 cycles of the 48-cycle window's end); where that may leave a transfer to the
  target's own address started or not, it checks no SDA drive, request or report of that
  transfer until the next START or STOP (the unit bench's parts `reset_start` and `cond_edge`
  check those transfers' outcomes themselves; the top-level `i2c_reset_edge` only counts the
  own address's ACKs). It still fails a target a cycle off where an SDA edge within 2 cycles of
  an SCL edge decides a condition outside Fast-mode Plus timing: a second SDA edge at the SCL
  fall that ends the first's window (run on a scratch bench with the target's SDA input a cycle
  late; the checker before this mend fails it too) and, by reasoning, not run, an SDA change 5
  to 10 ns before an SCL rise.
- At the end of the START/STOP window the target is a cycle ahead of the checker's reading of
  Slow control: with the SCL fall 52 cycles after the SDA edge at the pins (the 48th cycle of
  the window in the filtered view) it takes a START or STOP, the checker's own decoder a data
  change (`unit_i2c` part `cond_edge`); inside the 2-cycle band either is accepted, at every
  window, so a window 1 or 2 cycles long or short, or SDA seen 6 cycles behind SCL, passes the
  checker (fault probe, Sign-off figures); the target's bound assertions `a_cond_after_hold` and
  `a_cond_on_last` fail it.
- `i2c_reset_edge` writes and reads a word through the pins after every own-address case and
  every fourth of the others (CPU); a fault the target makes in the other cases shows only to the
  bound checkers and the backdoor reads before the next case's reset. Its edges sit a quarter
  cycle after a clock edge, `cond_edge`'s half a cycle, `reset_start`'s at a drawn phase.
- `unit_i2c` part `reset_foreign` counts SCL edges lost over a reset and cannot tell the rise
  still in the filter from the fall that ends a short held phase, so its lower bound on the lost
  fall is weak. The unit bench's PASS line counts its own checks only: a run with the simulator's
  error limit raised passes over a failed assertion (the make targets stop at the first).
- An ABORT or QUARANTINE of the target requested on an orbit-boundary step's own cycle: the
  design checks it before the FSM's transition (no SWAP), so `ctx_abort_step`'s branch for the
  other reading the specification allows (SWAP, the ABORT refused, the QUARANTINE a plain one)
  and the ctx checker's rules for it ran only on a scratch copy of trl_ctx_commit that takes it
  (small, seeds 1 and 2: pass), not in the list.
- The fast-command inputs are registered, so the units see the lock a cycle later: a context
  write on the locking cycle is refused like one before the lock (Interface specification, Fast
  commands).
- Phase restart (Design review, Phase-jump review): the sender is specified to strobe every
  crossing; one that strobes only for commands leaves the block unlocked after a restart until
  its next strobe (J3) and has no guard against noise strobes with codes of the table in step
  with the crossing (J2, not run); a noise strobe carrying a code of the table still ends an
  off-phase run; a cut CTX_CMD applies at step 0 of the new lock (J6, `relock_cmd`); a cut
  STAGE_WIN write waits for step 0 likewise and a second one in crossing 0 is refused
  (`relock_stage`). A clear cut by a restart
  rewrites row 0 on every unlocked cycle (the units cannot see the cycle (0, 0) the
  specification names): a two-bit flip put into that row while unlocked is overwritten, not
  counted (not run). A 4-of-6 vote of counter and shadow, which
  would correct a two-copy upset without a restart, is not built.
- Phase jumps and restarts: a check pass cut on its last row's cycle is complete, as specified.
  One cut before its last row takes rows 1..9 again at (0, 3)..(1, 1) and row 0 as last
  presented before (0, 3), as specified: the stream shows free rows on (0, 1) and (0, 2) (as for
  the cut clear above), so row 0 is read on the locking cycle only when that free row is 0. An
  upset that makes row 0 uncorrectable after that presentation (up to 9 cycles, or since its read
  before the forced value when no row 0 is presented in the span) is not seen by the pass: ARMED
  at step 1 and ABORT_UNCORR at step 2, not CHECK_UNCORR at step 1 (not run). A transient on
  trl_fc's voted lock net drops the lock with no phase trip counted, and one on the relock select
  restarts with no off-phase run behind it. `relock_scrub`'s model call is exact in counts, not
  in cycles, over the unlocked span (one flip per bank and row in each span).
- Single-copy pipeline flops (trl_in with its decode select and pattern load, trl_mac's per-lane
  phase and map-capture copies, trl_pack_lane's word copies, trl_fmt valid bits, trl_health events
  and its two mismatch-report delay flops, the packer's allocation flops of phases 1 to 3 and its
  grants, the I2C shift register, held bytes and read snapshot, trl_in's cut-arrival flop and each
  module's read, decode and load copies of the phase control, trl_ctx's decode register data and
  corrected flags): an upset spoils one frame, count, deficit update or I2C word (NACKed); the
  single-copy datapath reset voter can reset the datapath for a cycle. In the COPY an upset of the
  decode register leaves a correctable error, except on a word corrected in that cycle
  (re-encoded: a valid wrong codeword, two events). The uncorrectable flags are triplicated, but a
  SET in a SECDED decoder loads all three copies: the module is quarantined (or the commit aborted
  or poisoned) as for an uncorrectable word. The packer's registers that steer the D update from
  phase 4 on (P, p, the order, the winners and the share) are triplicated: one upset there changes
  no deficit. One in x or S(l) (phases 1 to 3) can still leave p >= |P| for a crossing, when every
  module of P wins and none earns a share, and the deficits' sum off zero for good (seen in a
  one-bit upset simulation outside the test list, where `a_deficit_zero_sum` fires). Not built: a
  share of S when p >= |P|, which would keep the sum at 0.
- trl_tmr_reg has one voter per register: each copy reloads from the same voted net through its
  own enable multiplexer, which synthesis may merge into one cell per bit (the three flops stay
  apart, `syn/check_tmr.py` checks flops only). A transient on that net or cell at a clock edge
  loads all three copies: a lasting change from one event. Three voters, one per copy, are not
  built; no netlist was checked for the merged multiplexer.
- The model counts a flip made while unlocked only when its row is read and written back in the
  rest of the forced crossing; the specification counts a flip into any row. `relock_copy_flip`
  puts its flip inside that span.
- Bench: the clear FSM state and the CAL cells each have two writers in the bench (one write
  block, the flip blocks); `ru_flip` holds one flip's parameters, so two flips requested in one
  time step lose one (no test does).
- A backdoor load within 3 cycles after a flip into the same row loses its word to the pending
  scrub write-back (Test access rules so); tests that then commit rewrite the word.
- The model resolves counters and status per crossing: tests read them a crossing after an event
  or clear and mask the bits the specification leaves open (CTX_STATUS, STAGE_CRC and watchdog
  reads in the restart and watchdog tests).
- The I2C checker loads the pointer at the 8th bit of the pointer's low byte, while a byte
  counts only from its ACK slot (Slow control): a cut in that bit would give the checker a wrong
  pointer for a later read; no test cuts a pointer byte.
- Bound checkers are on only once reset is applied; the context store's sequence and ownership
  properties pause after a backdoor write until IDLE, the hand-over checkers across a phase restart.
- Bench speed: DUT writes from test tasks now go through one block that never waits (small
  i2c_ops 577 s to 410 s of CPU, 18 other small runs 129 s to 101 s, the same logs and coverage
  points); two non-blocking writers of different triggers lose writes in Verilator, which the
  block's request and made counts do not see, and the clear FSM state and the CAL cells still have
  two; on the fix 146 of the list's 160 small runs pass (8 of the other 14 passed on the first
  commit), the rest, the large build and `make coverage` not run, so CI on 2 cores is still not
  measured; the packer's formal stage properties still run every cycle; no
  object-cache hits on a clean clone; a run's log is buffered until it ends (Sign-off figures, CI
  time).
- Coverage: a listed miss (`miss` in `dv/cov/waivers.txt`) passes whatever its figure (none is
  listed now); the sums count a parameterised copy of a module as its own design unit; unit-bench
  hit counts of always_comb lines depend on Verilator's scheduling (the points hit do not).
- Icarus 13 gives `$isunknown(a & b)` = 1 for known values of 34 to 40 bits; the netlist bench
  works around it, other benches could meet it.
- Verilator 5.052 passed an assertion with a sequence antecedent (`a ##1 b |=> c`) vacuously on a
  planted fault; the one such property (trl_ctx_check's result latency) is written with `$past`.
- Formal rests on written arguments in three places, and the Packer section's carpool reference
  was read in summary only (Sign-off figures, Formal).
- The closing comment of `dv/cov/waivers.txt` (a hand merge of 839622a's coverage: 875 hit) and
  the `result` column of `dv/mutants/mutants.tsv` (lines of earlier `make mutants` runs) are
  records of earlier runs that no target reads; this landing's figures are in Sign-off figures.
- `duplicates` lists same-shape pairs (triplicated registers, port lists, test tables, model
  self-tests), the formal harnesses' reset and lock, a block shared by the trl_ctx and trl_mac
  checkers; not reworked.
