# Trelleborg-AE

Radiation-tolerant on-detector autoencoder for a calorimeter trigger path. Every bunch crossing it
encodes each of 12 sensor modules (4 in the small build) from 48 trigger cells into up to 12
six-bit latents, zero-suppresses them and packs them fairly onto 4 (2) output lanes, exactly six
crossings after the input. One 400 MHz clock, ten cycles per crossing; SystemVerilog, ASAP7
reference flow.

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
| `rtl/` | RTL, one module per file; `trl_large.f`, `trl_small.f` (file lists), `trl_lint.vlt` (lint waivers with reasons); no assertion code |
| `dv/model/` | transaction-level C reference model over DPI-C, and its self-test |
| `dv/tb/` | top-level testbench, tests, test list (`tests.txt`, in CI; `tests_long.txt`, outside it), runner |
| `dv/sva/` | bound SVA checkers: every unit's own assertions (`trl_<unit>_sva`), top ports, unit hand-overs, context store, I2C target, formal properties as concurrent SVA |
| `dv/tests/known_fail.txt` | failing tests kept in the suite, with reasons |
| `dv/unit/` | trl_pack unit bench against the model, trl_i2c target bench (the Fast-mode Plus controller of `dv/tb` is shared) |
| `dv/formal/` | SymbiYosys harnesses and proofs (commit FSM, context check, context store views and progress, packer stages), `make formal` |
| `dv/cov/` | `make coverage`: instrumented unit benches, merge, per-unit sum of verilator_coverage's report (`cov_units.py`), exclusions and listed misses with reasons |
| `dv/mutants/` | `make mutants`: 30 drawn one-line faults (deliberate test bugs, applied to scratch copies) and their tests |
| `dv/gls/` | netlist tests: Icarus bench for a routed block (X-start, upsets), `trl_fc` netlist wrapper for the top bench |
| `doc/` | `interface.rst` (specification of ports and registers), `design_review.rst`, `testplan.rst` |
| `syn/` | stock OpenROAD flow config and SDC for ASAP7, `make synth`, `make pnr`, the report table script, the TMR check |
| `sw/trl_regs.h` | register map for control software |

## Use

```
make ci                 # what CI runs (.ci/run): lint, elab, model-test, formal, bench builds,
                        # test list and unit benches (instrumented), coverage report, mutants
make lint test elab     # without formal, coverage and mutants, one after the other
make formal             # SymbiYosys proofs (in CI)
make formal-ctx-long    # outside CI: the context store's two long proofs
make coverage           # the test list (its runs are the coverage runs), unit coverage runs, report (in CI)
make mutants            # the mutation table run on a scratch copy (in CI)
make test-long          # outside CI: the large build's runs through the I2C pins (tests_long.txt)
make synth              # outside CI: synthesis and the TMR check (SYN_BUILD=large|small, SYN_UNITS=...)
make pnr                # outside CI: synthesis to routing per block (PNR_BLOCKS=BUILD.MODULE ...)
make gls                # outside CI, after make pnr: netlist X-start, upset and top-bench smoke runs
make gls-top-xstart gls-top-upset gls-top-port  # outside CI, after make synth SYN_BUILD=small:
                        # the whole small top's netlist (gls-top-port not yet run: Known issues)
```

Tools: Verilator 5.052, slang 11, Yosys with read_slang, SymbiYosys with its solvers, eqy, gcc,
ccache (installed by `.ci/run`), Icarus Verilog 13 for `make gls`, and for `make synth` and
`make pnr` the OpenROAD flow scripts in `$FLOW_HOME` with the ASAP7 platform.

Registers: ID reads 0x54524C31 ("TRL1"); BUILD reads 0x0280040C in the large build (N 12, L 4,
C 640) and 0x01400204 in the small one (N 4, L 2, C 320).

## Features (built and tested)

- Both builds from one package parameter: 12 modules / 4 lanes / 640 bits per crossing, and
  4 modules / 2 lanes / 320 bits.
- trl_in: per-module 16-slot input ring in the 1R1W RAM wrapper, ALIGN_DELAY 0..15, missing
  beats stored as zero and counted, float-code decode, per-cell pedestal and 10-bit gain,
  SHIFT_IN, round half up, saturation, TEST substitution, frame metadata stamp.
- trl_mac: 144 lanes per module (lanes 77..79 of layer 2 have no MAC in the schedule, so 141
  carry logic), never shared; layer 1 on 64 lanes over 9 taps, layer 2 on 80 lanes over 10
  rows with two neuron segments per lane, per-neuron reduction, bias, ReLU, unsigned rounding
  and shift, saturation.
- trl_fmt and trl_pack: zero suppression, ranks with the fixed tie-break, guarantee, remainder
  water-fill with a triplicated deficit per module against its fair share of each partial
  round (20 bits large, 7 small, range 3.4 times the proved bound (N - 1) S / 2) and a rotating
  start that RESYNC restarts without touching the deficits, truncation of the smallest
  latents, header-only packets for quarantined or poisoned frames, frame assembly, striping, training word.
- trl_fc: triplicated input register on the fast-command ports, phase lock, five codes at
  Hamming distance 4, invalid and off-phase strobes counted, BC with ORBIT_LEN and BCR_VALUE,
  RESYNC, TEST, LINK_RESET with TRAIN_LEN; training and phase watchdogs. Phase restart (a
  phase forced outside 0..9 drops the lock, the next strobe relocks every unit, every frame from
  crossing 6 of the new lock follows the kept state; Timing, Phase restart), no reset needed.
- trl_ctx: 13 (5) SECDED banks as register arrays, every bank decoded every cycle (the scrub
  read), corrected words written back, two views per module with the staging select gated by
  the triplicated commit target; triplicated commit FSM (STAGE, COMMIT, CHECKING with CRC-32 and
  range check in one pass, ARMED, SWAP at the orbit boundary, COPY, RETURN, ABORT), staging
  zeroed at STAGE and at RETURN, CLEAR of staging and of quarantined modules, manual and
  automatic quarantine, release at SWAP, watchdogs, CTX_CMD / CTX_STATUS / STAGE_CRC and the
  context windows; post-reset clear.
- trl_i2c: Fast-mode Plus target (synchronizer, 60 ns spike filter, SDA delayed behind SCL,
  START / repeated START / STOP, 16-bit pointer with auto-increment, 32-bit little-endian words,
  NACK on refusal, partial-word codes, watchdog) on the triplicated register file: the whole
  configuration map, writes applied at the crossing boundary, refusals with sticky error code
  and address.
- trl_health: frame-error, fast-command, training-drop, voter-mismatch, corrected and
  uncorrectable per bank and watchdog counters, WDOG_LAST, sticky error status, `alarm_o`, all
  masked until the post-reset clear.
- Reset: three synchronizers and a 2-of-3 voter per triplicated copy, so one upset resets no
  control state; keep attributes hold the three copies through synthesis (checked by
  `syn/check_tmr.py` in `make synth`).

## Measured results

Figures of this landing's clean-clone CI run (`.ci/run`, empty HOME, commit 839622a; the later
commits change documents, `syn/` and the netlist-only parts of the bench, which CI does not
build): **passed**; lint and elab clean on both builds, `model-test` 317 of 317, `make formal`
13 of 13, unit benches 12 of 12 (trl_pack N = 12, 4, 3 and trl_i2c, three seeds each,
instrumented), top level **178 of 178 runs passed** (`dv/tb/tests.txt`), every frame of every
run against the model, no known failure; coverage report as below; `make mutants` 28 killed,
1 equivalent, 1 waived, 0 survived.

| target (requirements' figure) | measured | measured by |
|---|---|---|
| latency: every packet six crossings after its input | 298 impulses, 6..6 crossings; every other run's frames against the model's fixed latency; `lane_sof_o` every 10 cycles (bound checker) | `make test` (`large/latency`, `align_delay`, ctx tests, `trl_top_checker`) |
| fairness: packet within its guarantee never truncated (module 0 full, others 40 %) | 0 truncated | `make test` (`large/fairness`) |
| fairness: spread of bits above the guarantee between modules truncated in every crossing of 4,096 saturated crossings, at most 100 | 6 (module 0 full, rest 40 %), 6 (all saturated), 12 (all saturated, module 5 quarantined), 6 (modules 0 and 1 full, rest 40 %) | `make test` (`large/fairness`) |
| the same with RESYNC (the deficit-rule review) | large, all full: RESYNC every 255: 6; every 237: 12; every 3: 6; module 0 quarantined, RESYNC every 7: 12; small, all full, RESYNC every 227: 12 (the L > G reading gives the same figures on these loads) | `make test` (`large/fairness_resync`, `small/fairness_resync`) |
| fairness, deviation from each module's fair share of the partial round, spread at most 100 | 12 (review case), 6 on the four loads | `make test` (`large/fairness_share`); `unit_pack` |
| deficit bound (N - 1) S / 2 | the review's pattern reaches 2.096 S (large) and 1.000 S (small), RTL equal to the model at every change; proved at N = 3 | `make test` (`deficit_pattern`); `make formal` (pack_deficit) |
| accuracy: at least 99.5 % of latents within 1 LSB of the double path | 100 % (172,512 of 172,512), seeds 1 and 2 | `make test` (`large/accuracy`) |
| single-bit context upsets, one per 1,000 crossings, change no output bit | REPORT_CORRECTED clear: 5 flips in 6,000 crossings, 0 of 5,988 frames differ; set: C on the model's 6 packets | `make test` (`large/ctx_upset_single`, small seeds 1..3) |
| a double-bit upset quarantines only its module within two crossings of detection | 12 flips, one per module: 0 or 1 crossing to the first quarantined frame, only its module's MOD_STATE bit set | `make test` (`large/ctx_upset_double`) |
| a module's packets depend only on its own inputs and context | module 10 corrupted: 4,039 packets of the others equal, 0 violations; quarantined: 4,049, 0 | `make test` (`large/ctx_isolation`, `small/ctx_isolation`) |
| an upset in one copy of triplicated state, in the reset tree, or in the clear FSM changes no output bit and counts | frames unchanged; every flip counted in VOTER_MISMATCH_CNT (`clear_upset`: every bit of the clear FSM's registers in three engine states) | `make test` (`upset`, `reset_upset`, `upset_wide`, `regs_upset`, `clear_upset`) |
| operator calls through the pins: ctx_stage (720-byte image, STAGE_CRC), ctx_commit at-orbit, ctx_quarantine, ctx_clear with every word read back as zero | small build: SWAP at the model's crossing, RESULT COMMITTED; CLEAR_DONE, every word read 0; 220,238 and 209,410 frames, 0 mismatches (799 and 761 bytes on the pins) | `make test` (`small/i2c_ops`, `small/i2c_ops_clear`) |
| a write to a reserved address or a locked context is refused with NACK and a sticky code; I2C events (partial words, time-out) in ERR_CODE and ERR_STATUS | against the model, through the pins; refused context-window reads answered with their code (small build) | `make test` (`i2c_regs`, `i2c_partial`, `i2c_wdog`, `ctx_read_refused`, `ctx_read_reserved`); `unit_i2c` |
| SWAP unreachable without a passing check; the packer's guarantee and no lost or duplicated packet (3 modules) | proved unbounded, every frame (Formal) | `make formal` |
| no reset needed after a transient: a phase forced outside 0..9 | 6 restarts a run under traffic (one in ARMED, one in a staging clear): every lane frame from crossing 6 of each new lock and every register read equal to the model; also every restart on phase 1 and on phase 9 | `make test` (`small/phase_restart`, `large/phase_restart`) |

## Formal

`make formal` (in CI) runs SymbiYosys on the formal build (3 modules, `TRL_BUILD_FORMAL3`); each
property is also bound as concurrent SVA in the simulation benches. Times are from this landing's
clean-clone CI run (one job, beside the bench builds; 13 of 13 in 319 s), except the long ones.

| proof | property | engine, depth | result, time |
|---|---|---|---|
| pack_deficit | for every set of j modules the deficits sum to at most j (N - j) S / 2, so every deficit within (N - 1) S / 2; sum 0 | k-induction, unbounded | PASS, 18 s |
| pack_alloc | allocation of every frame: overload, wants, grants, lengths within C, guarantee kept | k-induction, unbounded | PASS, 10 s |
| pack_build | packet building of every frame: every packet once, in module order, its top-ranked latents, packets within their guarantee whole | k-induction, unbounded | PASS, 65 s |
| pack_lane | lane striping of every frame, every lane word and `lane_sof_o`, frame zero-filled to C | k-induction, unbounded | PASS, 20 s |
| pack_rank_lemma | the rank order the packet stage relies on | bmc, bitwuzla | PASS, 61 s |
| commit_free, commit_free_copy | SWAP only from ARMED, ARMED only after CHECKING passed; also with one state copy free | abc pdr, unbounded | PASS, 12 s, 21 s |
| commit_cover_free | SWAP reachable | cover, bitwuzla | PASS, 14 s |
| ctx_check | the real check against a plain reference (rows 0..9 in order, uncorrectable, range rules word by word, CRC-32 against STAGE_CRC) | abc pdr, unbounded | PASS, 10 s |
| ctx_check_row | the check's CRC row update equals a bitwise CRC-32 on every unit vector | bmc, depth 6 (every update, the register and row free) | PASS, 23 s |
| ctx_view | a view of module m shows staging only with its select and the target naming m | abc pdr, unbounded | PASS, 35 s |
| commit_progress_free | every applied command takes effect at its step | abc pdr, unbounded | PASS, 24 s |
| commit_progress_seq_free | SWAP at step j: COPY j + 3, RETURN j + 5, IDLE from j + 9 | abc pdr, unbounded | PASS, 6 s |
| commit_progress_bound_free (`make formal-ctx-long`) | IDLE before step j + 16 | abc pdr, unbounded | PASS, 806 s (shared machine) |
| commit_progress_clear_free (`make formal-ctx-long`) | CLEAR N done at (s + 2, 0), a module CLEAR by (s + 5, 0) | abc pdr, unbounded | PASS, 438 s (shared machine) |

The packer proofs were rerun after this landing's trl_pack change (no frame in the locking
crossing), whose pack_lane induction needed two harness lemmas (Known issues). SWAP after
a passing check composes ctx_check with commit_free by assume-guarantee (doc/testplan.rst, Context
store proofs). Each proof was seen to fail on a planted fault in a scratch copy of `rtl/`
(doc/testplan.rst lists them).

## Coverage

`make coverage` (in CI; the test list's runs are its runs) merges the coverage files of the
178 runs of both builds and the unit benches' runs with verilator_coverage and sums its
design-unit report per unit (`dv/cov/cov_units.py`); verilator_coverage's own points (`line`:
blocks, `branch`: arms). Exclusions, each with its reason: `dv/cov/cov_waivers.vlt` (constant
functions evaluated at elaboration only, among them trl_ctx_check's CRC and range-mask tables; the
deficit clamps the Packer section's bound keeps out of reach). A unit, the total or the cover bins
below goal pass only as a listed miss (`miss` lines of `dv/cov/waivers.txt`), printed as one.
Clean-clone CI run of 839622a:

| unit | lines | branches |
|---|---|---|
| trl_fc | 18/18, 100.0 % | 8/8, 100.0 % |
| trl_in | 15/15, 100.0 % | 30/30, 100.0 % |
| trl_mac | 40/40, 100.0 % | 48/48, 100.0 % |
| trl_fmt | 16/16, 100.0 % | 14/14, 100.0 % |
| trl_pack | 138/138, 100.0 % | 111/118, 94.1 % |
| trl_ctx | 161/166, 97.0 % | 151/158, 95.6 % |
| trl_i2c with the register file | 134/141, 95.0 % | 160/168, 95.2 % |
| trl_health | 14/14, 100.0 % | 22/22, 100.0 % |
| shared: trl_top, reset tree, TMR register | 207/224, 92.4 % | 20/22, 90.9 % |
| **total** | **743/772, 96.2 %** | **564/588, 95.9 %** |

Cover bins (the context cross, now 336 bins: commit state x the target quarantined or not x fc
class x clear busy x training, since which bank an active target reads is fixed by the commit
state and checked by `a_view_bank`; the register cross, 360 bins; the bound checkers' cover
properties): **864 hit, 0 excluded, 16 neither hit nor excluded** (a listed miss: 5 cross bins
that can occur and are not yet hit, 11 I2C checker covers), 0 hit although excluded. The
`cover_walk` runs (10 seeds) walk the commit FSM through every state under every fast-command
class. The uncovered lines and arms are written to `build/cov/holes.txt` (104 in that run; the
12 of trl_ctx: the re-checks of a command when it is applied, read as out of reach since a command
is checked when requested and only one is pending (Commands; not proved), the step counter's
saturation, past every watchdog bound, and the `return` arms of `state_class`, which Verilator
counts as unrun although every arm runs).

## Mutants

`make mutants` (in CI, after the coverage report): the 30 rows of `dv/mutants/mutants.tsv`,
one-line RTL faults (deliberate test bugs) drawn once with shuf across the units, half in control
logic. Every row runs on one scratch copy of the small top bench, every fault behind its own
`+MUTANT` select, built without coverage at -O0. Each row's test first runs on that copy with no
fault selected; then the proofs and the rows of every unit whose unmutated runs passed, with
`+MAX_ERRORS=1` (a killed run ends at its first error). The target prints each row's verdict and the
counts per unit, and fails on a survivor neither proved equivalent (eqy, `dv/mutants/eqy/`) nor
waived (at most two), on a row without a verdict and on a unit whose unmutated run failed.

This landing's clean-clone CI run (`make mutants` inside `make ci`, commit 839622a, 8 jobs):
**28 killed, 1 equivalent (M19, eqy), 1 waived (M08: seg_lo of lanes 77..79 has no reader),
0 survived, 0 without a verdict**; 222 s wall, 576 s CPU (schema build 294 s, runs and the
proof 282 s, as the runner prints them). The table's result column is of the complete run of
commit 051e10e (`make mutants MUT_JOBS=2`, 690 s wall, 884 s CPU on the loaded machine), with the
same verdicts.

| unit | rows | verdicts |
|---|---|---|
| trl_in | 4 | 4 killed |
| trl_mac | 4 | 3 killed, M08 waived |
| trl_fmt | 2 | 2 killed |
| trl_pack | 4 | 4 killed |
| trl_fc | 4 | 4 killed |
| trl_ctx | 4 | 3 killed, M19 equivalent |
| trl_i2c | 4 | 4 killed |
| trl_health | 4 | 4 killed |

Units whose share is still to come: none.

Against the earlier 2,130 s: the trl_pack and trl_i2c unit-bench copies are gone, as M11..M14,
M23 and M25 moved to tests of the small top bench that kill them (random_wide, smoke,
i2c_config with one access), and M22 from secded (72 s unmutated) to ctx_upset_staging (8 s); M19's
proof joins the bits of each net into one partition (62 partitions, 43 s CPU, from 1,531 and
235 s). The trl_i2c unit bench then cost 1,090 s to build because every task of the bench and of
the shared I2C controller was inlined into one process (29 MB of C++ from 0.7 MB of source). Its
tasks and the controller's are no longer inlined: the instrumented build
(`build/cov/unit_i2c/Vtb_i2c` of `make cov-unit-build`, TB_JOBS=2, load 21) takes 67 s of CPU
against 1,488 s for commit 95236bf on the same machine, largest C++ file 0.65 MB against 9.9 MB;
the three seeds print the same lines.

## CI time

Aim: `make ci` in half an hour; hard limit 120 minutes on a CI machine that may have 2 cores.
Measured: this landing's clean-clone `.ci/run` (empty HOME, commit 839622a, this 8-core machine,
one place-and-route job on 4 cores beside it throughout), **2,269 s (37.8 minutes), 8,094 s of
CPU** (user + sys of `/usr/bin/time -v`; the previous landing's run: 3,221 s to the coverage
report and 14,352 s of CPU with the mutants):

| part | wall on 8 cores |
|---|---|
| checks (lint, elab, model-test, instrumented unit-bench builds, formal 319 s) beside the two bench builds | 1,128 s (small bench 568 s: Verilator 57 s, C++ 502 s; large bench 559 s: Verilator 90 s, C++ 457 s) |
| test list, 178 runs (simulator CPU 4,709 s; longest `small/i2c_ops` 556 s of CPU, 817 s wall), the unit benches' instrumented runs beside it | 905 s |
| merge and coverage report | 14 s |
| `make mutants` | 222 s (576 s of CPU) |

What changed since the previous landing: the context-store checker decodes its bank rows once a
cycle, the frame checker walks a frame on its done cycle only, the I2C controller's and the
unit I2C bench's tasks are no longer inlined (the instrumented unit bench from 1,488 s to 67 s of
CPU), the unit runs go beside the list, and the mutants share one schema build. On 2 cores: at
least 4,047 s (67 minutes) from the CPU time, more where a build's largest file or the longest
run is alone; estimated, not measured (`taskset -c 0,1` was not run), inside the 120-minute
limit. The half-hour aim is missed (Known issues).

## Synthesis

`make synth` (outside CI) runs the stock OpenROAD flow's synthesis on ASAP7 from `syn/config.mk` and
`syn/constraints.sdc`, then the flow's post-synthesis timing report (`synth-report`):
hierarchical Yosys synthesis (slang front end), ring RAMs on the platform's 1R1W
`fakeregfile_128x64`. `syn/check_tmr.py` fails unless every triplicated bit keeps three flops
(and the whole top three reset synchronizers and four voters); `syn/pnr_report.py --synth` prints
cells and area per run and fails on a missing report section. No timing exception: before
placement the reset nets are unbuffered, so the post-synthesis worst paths are the reset tree's;
`make pnr` buffers them (Place and route).

**Whole large top, full size** (`make synth SYN_UNITS=trl_top ABC_AREA=1`, RTL of commit 80a0b72,
run alone in the background from the session's start; ABC_AREA selects the flow's own area
mapping script, as its speed script had not finished the twelve trl_mac_l2 after 2 h 41 min in
the earlier attempt): **2,839,589 cells, 357,252.6 um2, 27.6 % sequential**; Yosys 2 h 25 min
wall, 6.1 GB peak. `syn/check_tmr.py` on that netlist: **PASS, 796 triplicated registers, 15,096
bits, 45,288 copy flops, 3 reset synchronizers, 4 reset voters** (2 min).

| unit (large) | area um2, with submodules |
|---|---|
| trl_mac: 12 x (trl_mac_l1 6,040 + trl_mac_l2 8,650) | about 176,300 |
| trl_ctx (13 banks, scrubbers, commit FSM, check) | about 101,000 |
| trl_in: 12 x trl_in_module 2,820 | about 33,800 |
| register file (trl_regfile) | about 30,100 |
| trl_pack | about 6,620 |
| trl_fmt | about 5,260 |
| trl_health | about 2,310 |
| trl_i2c_target | 353 |
| **trl_top** | **357,252.6** |

(Areas as Yosys's hierarchy report rounds them, three significant figures.) Post-synthesis timing
of that netlist (the flow's `synth-report`, ideal clocks, WC): WNS -2,702.6 ps, TNS
-112,238,456 ps, all of it on the unbuffered reset tree: the worst path runs from
`g_rst[0].u_sync` through its voter's output NAND2 (fan-out 1,760, 6.5 ns slew) to the scrubber
flags of bank 0. The flow's report does not separate the data paths, and the run's OpenROAD step
was stopped after 31 minutes and 13 GB (its report sections after `report_checks` not written),
so no data-path WNS of the full-size top exists; the unit and small-top figures below are the
data-path figures.

- `make synth` (SYN_BUILD=large, the default) runs **unit by unit**: each unit of `trl_top` as its
  own top from the same config and SDC (read_slang flattens the interface ports).
- `make synth SYN_BUILD=small` runs the whole small top (4 modules), every path between units
  included.

Small build, whole top (`make synth SYN_BUILD=small`, RTL of commit 4d355bf: two landings
old, before the register-file split, the I2C watchdog change and this landing's RTL changes):

| unit | cells | area um2 |
|---|---|---|
| trl_mac | 396,381 | 49,993.5 |
| trl_ctx | 255,783 | 37,579.7 |
| trl_i2c (register file, target) | 69,125 | 10,477.8 |
| trl_in | 55,328 | 7,758.0 |
| trl_fmt | 11,190 | 1,479.2 |
| trl_pack | 9,549 | 1,225.4 |
| trl_health | 6,226 | 892.0 |
| trl_fc, glue, reset tree | 3,122 | 491.7 |
| **trl_top** | **806,704** | **109,897.5 (32.8 % sequential)** |

- WNS at WC after synthesis, reset tree set aside: **+307.0 ps**, TNS 0. The ten worst endpoints
  (+307.0 ps) are the scrubber's uncorrectable flags of bank 2: trl_fc phase register, phase
  decode, the context store's step, the commit FSM's clear start, a bank's write-port choice.
  `u_ctx/u_quarantine` +312.4 ps (the long control path through the register file's write check
  and accept, the SWAP block and the quarantine next state); from `fc_strobe_i` +401.1 ps; every
  endpoint of trl_mac, trl_in, trl_pack, trl_fmt, trl_i2c and trl_fc above +594 ps.
- 331 triplicated registers (17,508 copy flops) kept by check_tmr. Yosys 1 h 10 min wall on a
  loaded machine, 2.1 GB peak.

Large build, unit by unit (`make synth`, the previous landing's RTL: before this landing's
fast-command input register, 20-bit deficits and phase restart):

| unit | cells | area um2 | WNS at WC | TNS |
|---|---|---|---|---|
| trl_ctx | 653,453 | 95,720.0 | +268.0 ps | 0 |
| trl_i2c | 182,769 | 28,003.6 | +745.6 ps | 0 |
| trl_in | 167,801 | 23,445.4 | +548.7 ps | 0 |
| trl_pack | 44,840 | 6,082.4 | +1,302.9 ps | 0 |
| trl_fmt | 32,405 | 4,259.4 | +1,140.6 ps | 0 |
| trl_health | 13,763 | 1,939.5 | +1,031.5 ps | 0 |
| trl_fc | 1,008 | 139.7 | +1,131.8 ps | 0 |
| trl_mac | not run (below) | | | |

trl_mac large did not finish: the first run was killed by the kernel's OOM killer after 22 minutes
(3.7 GB, the machine's memory shared with other builds); the second was still in synthesis when
the previous landing was made. Its lanes do not depend on N, so they are the RTL of the small top's four
trl_mac modules, where no endpoint is below +594 ps; expected size about 1.19 M cells.

The trl_ctx worst path is the small top's, from the `timing.xing_start` port; in the small top
that signal arrives about 160 ps after the 500 ps budget, so the whole large top would leave
roughly +110 ps there (an estimate: the full-size top's timing above does not separate its data paths). No setup path fails, so
no RTL was changed for timing.

## Place and route

`make pnr` (outside CI) runs the stock OpenROAD flow from synthesis to the final report on ASAP7 for
each block of `PNR_BLOCKS` (`BUILD.MODULE`, one after the other, `NUM_CORES` 3), from the same
`syn/config.mk` and `syn/constraints.sdc` as `make synth`: one 400 MHz clock (2,500 ps, 50 ps
uncertainty), 500 ps input and output delays on every port, no timing exception (the reset nets
are buffered by the flow like any other); 40 % core utilization, placement density 0.60; ring RAMs
as `fakeregfile_128x64` macros (halo 2 um); corners WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V,
25 C); hold repaired at clock-tree synthesis to a 10 ps margin (HOLD_SLACK_MARGIN: a repair
margin, since that repair works on placement parasitics and trl_pack_lane routed 1.2 ps, then
0.1 ps, short at BC without it); no repair between global and detailed routing
(SKIP_INCREMENTAL_REPAIR, after DRT-9419 on a far-missed clock). `syn/corners.tcl` then reads the extracted parasitics for setup WNS, TNS and
hold WNS per corner, and `syn/pnr_report.py` writes the table below; it fails on a missing report
or section, an unparsed line, a negative slack, a DRC violation or a net the detailed router did
not take.

Blocks: the whole top (807 k cells small) and every unit over about 40,000 cells (trl_mac,
trl_ctx, trl_i2c, trl_in, and trl_pack and trl_fmt large) are past this machine's time and shared
memory, so those are taken as their submodules; blocks over 5,000 cells run one at a time under a
machine-wide lock. Power is the flow's `report_power` at its default activity (no activity file:
OpenSTA's default input activity propagated through the logic, clock tree included); energy per
module and crossing is the total at WC times 25 ns over the modules the block serves.

| block (build) | cells | area um2 | util | WNS WC ps | TNS WC ps | WNS BC ps | TNS BC ps | hold WNS ps | DRC | routed | power WC mW | power BC mW | pJ per module and crossing, WC (modules) | commit | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| trl_fc (small) | 1,315 | 171.1 | 43.5 % | +1107.2 | 0.0 | +1293.3 | 0.0 | +18.2 | 0 | yes | 0.146 | 0.230 | 0.91 (4) | 3472a6e | `make pnr PNR_BLOCKS=small.trl_fc` |
| trl_i2c_target (small) | 2,553 | 326.0 | 42.6 % | +1485.4 | 0.0 | +1745.3 | 0.0 | +6.4 | 0 | yes | 0.253 | 0.398 | 1.58 (4) | 3472a6e | `make pnr PNR_BLOCKS=small.trl_i2c_target` |
| trl_ctx_clear (small) | 626 | 75.2 | 42.6 % | +1035.6 | 0.0 | +1264.6 | 0.0 | +8.5 | 0 | yes | 0.060 | 0.094 | 0.37 (4) | 3472a6e | `make pnr PNR_BLOCKS=small.trl_ctx_clear` |
| trl_pack_lane (small) | 3,634 | 358.4 | 43.5 % | +1306.7 | 0.0 | +1672.2 | 0.0 | +12.2 | 0 | yes | 0.479 | 0.756 | 2.99 (4) | 1b446e5 | `make pnr PNR_BLOCKS=small.trl_pack_lane` |
| trl_health (small) | 6,470 | 910.6 | 41.2 % | +882.3 | 0.0 | +1189.7 | 0.0 | +33.3 | 0 | yes | 0.790 | 1.250 | 4.94 (4) | 3472a6e | `make pnr PNR_BLOCKS=small.trl_health` |

Per block: trl_fc whole (it is its own unit); trl_i2c_target is the I2C target of trl_i2c (the
register file, the rest of that unit, is not run); trl_ctx_clear is the clear engine of trl_ctx;
trl_pack_lane is one lane of trl_pack; trl_health whole. Every row is of this landing's RTL (unchanged in those units by the later
commits) with the margin (the run with margin 0 on the same RTL: hold -0.1 ps at BC, on `send_valid_q` through one
gate into the `lane_sof_o` and `lane_data_o` output flops of the same clock leaf, where the clock
tree's repair had seen +1.35 ps and added no buffer). Each row: `make pnr PNR_BLOCKS=...` as
named, then `python3 syn/pnr_report.py build/pnr BLOCKS` for the table.

Not run: see Known issues.

Netlist tests (`make gls`, outside CI, after `make pnr`): `dv/gls/tb_netlist.sv` in Icarus 13 on a
routed block (`GLS_BLOCK=BUILD.MODULE`, default `small.trl_fc`) with the platform's RVT cell models,
every flop unknown at the start, the other inputs random with a few bits changing per cycle.
`gls-xstart`: after eight reset cycles every output is known in every cycle and every copy flop
of the triplicated registers is known. `gls-upset`: each copy flop in turn is forced to its
inverse for one cycle on one of two instances; the outputs must equal the other instance's in
every cycle and the mismatch output must rise within the 23 cycles after each flip (a block
without one, trl_health, is judged on its outputs only, and says so; a block with no triplicated
state fails the run, saying so). `GLS_PNR` names the results tree of `make pnr` if it is not this
one's. `gls-port`: the small top bench (Verilator) with
`trl_fc` as its routed netlist inside the RTL top, `smoke` seed 1, every lane frame against the
model; trl_fc is seen only through its ports (the bench's trl_fc backdoors and its bound checker
are compiled out by TB_FC_NETLIST, and that build refuses every other test).

| run | block | result | figures |
|---|---|---|---|
| `make gls-xstart` | trl_fc (small), this landing's netlist (3472a6e) | pass | 183 copy flops known after reset, outputs known for 4,255 cycles (changed in 4,252), seed 1 |
| `make gls-upset` | trl_fc (small), this landing's netlist (3472a6e) | pass | 183 flips, one at a time: outputs unchanged, a mismatch after each, seed 1 |
| `make gls-xstart GLS_BLOCK=small.trl_i2c_target` | trl_i2c_target (small), this landing's netlist (3472a6e) | pass | 270 copy flops known, `i2c_sda_oe_o` and every other output known for 6,256 cycles, seed 1 |
| `make gls-upset GLS_BLOCK=small.trl_i2c_target` | trl_i2c_target (small), this landing's netlist (3472a6e) | pass, weak | 270 flips, outputs unchanged; random pins never address the target, so its outputs changed in 6 cycles only |
| `make gls-xstart GLS_BLOCK=small.trl_ctx_clear` | trl_ctx_clear (small), this landing's netlist (3472a6e) | pass | 81 copy flops known, outputs known for 1,909 cycles (changed in 346), seed 1 |
| `make gls-upset GLS_BLOCK=small.trl_ctx_clear` | trl_ctx_clear (small), this landing's netlist (3472a6e) | pass | 81 flips (every copy of the clear engine's registers): outputs unchanged, a mismatch after each, seed 1 |
| `make gls-xstart GLS_BLOCK=small.trl_health` | trl_health (small), this landing's netlist (3472a6e) | pass | 1,008 copy flops known, outputs known for 25,230 cycles (changed in 9,044), seed 1; 164 s, 54 MB |
| `make gls-upset GLS_BLOCK=small.trl_health` | trl_health (small), this landing's netlist (3472a6e) | pass, weak | 1,008 flips, one at a time: the two instances' outputs equal in 23,207 cycles (changed in 8,330); no mismatch output, so no flip's report is checked, and the random `health.rd_addr` seldom reads a counter; 228 s, 54 MB |
| `make gls-xstart GLS_BLOCK=small.trl_pack_lane` | trl_pack_lane (small), netlist of 1b446e5 | pass | no triplicated state; outputs known for 2,046 cycles (changed in 315), seed 1; 7 s, 30 MB |
| `make gls-upset GLS_BLOCK=small.trl_pack_lane` | trl_pack_lane (small) | fails by design | no copy flop to flip (the run says so) |
| `make gls-port` | trl_fc (small), this landing's netlist (3472a6e), in the small top | pass | `smoke` seed 1: 231 lane frames against the model, 0 mismatches (contexts and module state by backdoor into the RTL trl_ctx); bench build 783 s wall (Verilator, -j 2), run 0.6 s |

Whole small top (`GLS_TOP_NETLIST=` the `1_2_yosys.v` of `make synth SYN_BUILD=small`): one instance
in Icarus, fast-command lock on IDLE strobes, idle I2C, random module inputs. `gls-top-xstart`: as
`gls-xstart`, and its outputs are recorded; `gls-top-upset`: 24 copy flops of CTRL, ORBIT_LEN,
BCR_VALUE, TRAIN_LEN and the commit FSM's state and command (evenly spaced over their bits and
copies) flipped one at a time, 23 cycles apart, the outputs against that record (same seed, same
stimulus); the top has no mismatch port, so no flip's report is checked. `gls-top-port`: the small
top bench (Verilator) on the netlist, `smoke` seed 1 with module 0 staged and committed through the
I2C pins (a sparse image: one layer-1 tap, one layer-2 weight, a bias and SHIFT_L2; 53 bytes), every
lane frame against the model; each write reaches the model on the cycle the pins place it (130
cycles after the SCL rise of the word's last bit, every write held to phases 3..6), its ACK against
the model's answer; no register read.

| run | netlist | result | figures |
|---|---|---|---|
| `make gls-top-xstart` | small top, `make synth SYN_BUILD=small` of 5dcd56a (RTL as 3472a6e): 813,157 cells, check_tmr PASS (332 registers, 17,538 copy flops) | pass | 17,538 copy flops known after reset, `lane_data_o`, `lane_sof_o`, `i2c_sda_oe_o` and `alarm_o` known for 598 cycles (changed in 164), seed 1; iverilog 144 s, 8.6 GB; vvp 508 s, 3.0 GB |
| `make gls-top-upset` | the same | pass, weak | 24 flips, one at a time: outputs equal the X-start run's for 575 cycles (changed in 158); vvp 387 s, 3.0 GB. On a scratch copy with the forces never released it passes too: in 575 idle cycles (no BCR, LINK_RESET, orbit wrap, command or corrected frame) those registers do not reach the outputs |
| `make gls-top-port` | the same | not run | Verilator build stopped after 14 minutes in verilator_bin at 8.1 GB (the machine's memory) |
| `make gls-top-port GLS_TOP_PORT_SRC='-f rtl/trl_small.f' GLS_TOP_PORT_DIR=...` | none: the same bench on the RTL | pass | 15,185 frames, 0 mismatches, 261 with latents (module 0 from its SWAP at aligned crossing 14,914), 8 writes placed; build 226 s, run 12 s |

Each check was seen to fail on a scratch copy of the bench: with the copies' resets never applied
`gls-xstart` fails (copy flops and outputs unknown), with a forced flop never released `gls-upset`
fails (outputs differ once two copies of a bit are forced; on trl_health from flip 105 on; with one
instance against a recorded run, on trl_fc from flip 19 on). The whole-top smoke with its context
load fails on a scratch copy of the RTL whose neuron rounding is dropped (trl_mac_requant: aligned
crossing 14,928, latent 0 expected 2, seen 1), which the quarantined-only smoke could not see; on a
scratch copy with the register bus probed, the bus request came on the placed cycle for 6 of the 8
writes and one cycle later for 2 (phases 4 to 5 and 3 to 4, the same answer). `gls-port` was not run against a
planted netlist fault (one more bench build).

## Known issues

Release 1.0 is not made: its gate is not met (layout of every block, the netlist tests of the
whole top, the data-path timing of the full-size top, the CI time aim).

Features not yet built or not yet run:
- `make pnr`: routed and clean on this landing's RTL with the 10 ps hold margin: small trl_fc,
  trl_i2c_target, trl_ctx_clear, trl_pack_lane and trl_health. Not run for want
  of a free heavy-run slot beside the full-size synthesis: small trl_ctx_commit, trl_pack and
  trl_fmt (queued; trl_ctx_commit was stopped in its flow at the landing). Not attempted: the whole top, trl_mac (trl_mac_l1, trl_mac_l2), trl_in
  (trl_in_module), a reduced trl_ctx, the register file, the large trl_pack and trl_fmt.
- The full-size top (Synthesis): synthesized and its triplication checked, but its data paths'
  slack is not separated from the unbuffered reset tree in the flow's post-synthesis report, and
  that report's OpenROAD step (13 GB) was stopped before its last sections; the area mapping
  script was used (the speed script's run did not finish). Its RTL (80a0b72) is before this
  landing's trl_fc and trl_pack changes (strobe phase, no frame in the locking crossing).
- Netlist tests of routed blocks: X-start and upsets pass on this landing's trl_fc,
  trl_i2c_target, trl_ctx_clear and trl_health netlists, and `gls-port` on its trl_fc; trl_health's
  upset run has no mismatch output to check (its own mismatches go to VOTER_MISMATCH_CNT) and its
  random register-read address seldom reaches a counter, so a flip's effect on the counters is
  seldom seen; trl_pack_lane has no triplicated state (X-start only).
- Netlist tests of the whole top (small, 813,157 cells): `make gls-top-xstart` and `gls-top-upset`
  pass (Place and route); `gls-top-port` was not run on the netlist: its Verilator build was
  stopped after 14 minutes in verilator_bin at 8.1 GB to leave memory for the upset run, and needs
  a slot of its own (the same bench on the RTL passes). Its smoke loads one module through the pins
  with writes only (the read request's cycle is not placed from the pins), so no register read or
  operator call with a read runs on the netlist. The upset run flips 24 copy flops, not every one
  of the 17,538, compares with a recorded run, not a second instance, and cannot fail on those
  registers: its stimulus never uses them (with the forces never released it still passes), so it
  shows only that one flip leaves the outputs alone, not that the voter masked it (iverilog 8.6 GB, vvp
  3.0 GB and 390 to 510 s for its 575 to 598 cycles). The platform's own
  `fakeregfile_128x64.v` has pins unlike its Liberty and LEF views and ORs writes into memory;
  the netlist tests use `dv/gls/fakeregfile_128x64.v`, whose read timing follows the RTL wrapper.
- The large build's runs through the I2C pins (`make test-long`: i2c_ops, i2c_ops_clear,
  i2c_regs) have not been run to the end. This landing's attempt (nice 19, two at a time on the
  loaded machine): i2c_regs reached crossing 140,484 and i2c_ops_clear 133,573 with no error
  (about 640 cycles per CPU second) when they were stopped; i2c_ops did not start. The large
  build's other tests use the register-bus backdoor.
- Phase restart: `phase_restart` (6 restarts a run, one in ARMED, one in a staging clear; also
  every restart on phase 1 or on phase 9 with `+RESTART_PHASE`) passes on both builds; restarts
  in CHECKING, SWAP..RETURN, a module clear's wait, or with missing beats in the cut crossing are
  not run.
- Formal: the commit FSM with the real check in the loop (commit_check) does not close, so SWAP
  after a passing check stands on assume-guarantee (ctx_check with commit_free); the check's CRC
  update is proved on unit vectors and is linear by construction, not proved so by the tool;
  ctx_check_row_pairs (undecided, step 5) and ctx_check_ref (open at PDR frames 15 and 19) run by
  name only; the packer's first-frame checks (pack_guarantee_free and the rest) were not rerun
  after the packer's stage proofs replaced them. pack_lane's induction rests on two harness
  lemmas (the timing event is valid from crossing 1 of a lock; a frame needs a non-zero crossing
  count).
- Each unit's share of the 30 mutants is the draw's (4 rows, trl_fmt 2), not its size: by RTL lines
  (neither blank nor comment) the 30 would give trl_ctx 11.5, trl_i2c 6.8, trl_pack 3.5, trl_mac
  3.2, trl_in 1.7, trl_fc 1.4, trl_health 1.1, trl_fmt 0.7; the lines are drawn once and not
  redrawn.
- Coverage: 16 cover bins neither hit nor excluded (5 cross bins that can occur and are not yet
  hit, 11 I2C checker cover properties the benches' pin traffic does not reach), a listed miss in
  `dv/cov/waivers.txt` after two attempts (488 open before this landing); every unit is at 90 %
  or more of lines and branches.

Failing tests (in the suite, listed in `dv/tests/known_fail.txt`): none. Found by new tests this
landing and fixed where the specification put the fault: `large/ctx_read_refused` (model: ERR_CODE
and ERR_STATUS.REG clears act at once), `ctx_cov_poison` (model: POISON_SWAPPED recorded when
seen), `cover_walk` (model: row 8's parameter word is in both views), `phase_restart` small
(trl_fc: a strobe judged by the phase shown on the next cycle, which a force on phase 1 changed)
and large (trl_pack: a descriptor handed over on a phase forced on phase 9 was sent in crossing 1
of the new lock and moved D and s).

Missed or unmeasured targets:
- CI time: 37.8 minutes on 8 cores (aim: half an hour), the second attempt (54 minutes before);
  on 2 cores at least 67 minutes from the CPU time, estimated, not measured (CI time).
- `make pnr`, the full-size timing and the netlist tests: above.

Weaknesses found:
- The fast-command inputs are registered, so the units see the lock one cycle later: a context
  write requested on the locking cycle is refused like one before the lock (Fast commands).
- A two-copy upset of the phase to another value inside 0..9 is not detected and leaves the block
  off the sender's phase until reset; forcing two copies of a register also raises a voter
  mismatch, which the Watchdogs and Test access text does not say.
- Single-copy pipeline flops (trl_in, trl_fmt valid bits, trl_health event registers, the
  packer's win and share registers, the I2C shift register and read snapshot, which carry a
  parity bit per byte): an upset spoils one frame, one count, one deficit update or one I2C word
  (NACKed); the single-copy datapath reset voter can reset the datapath for a cycle.
- VOTER_MISMATCH_CNT counts cycles in which a report reaches trl_health: upsets in two units a
  few cycles apart count once (Registers).
- The model resolves counters and status at crossing resolution; tests read them a crossing after
  an event or clear and mask the bits the specification leaves open (each run prints how many
  reads were compared on part of their bits).
- The specification leaves open: which TRAIN_LEN bounds the training watchdog when TRAIN_LEN is
  written inside a window (the model takes the window's start), whether the trip crossing's frame
  trains (the design trains it), whether a training frame in flight at a phase force counts in
  TRAIN_DROP_CNT, and how a clear's rows, the CHECKING pass or the COPY continue across a phase
  restart; the model leaves these reads open.
- `a_copy_equal` (context checker) compares raw codewords, so a single-bit upset in the target's
  bank or staging between COPY and RETURN fires it although the specification allows it; the tests
  keep their flips out of that window.
- On a build before this landing's model fixes, a module CLEAR requested on phase 0 just after a
  QUARANTINE was refused by the design and accepted by the model (cover_walk seed 1 crossing 373,
  seed 2 crossing 627); the context checker did not fire and the cause is not found; the walk now
  requests its commands on phases 2..6.
- A backdoor staging load one cycle after a flip into staging races the scrub write-back, which
  Test access does not rule on; one run read staging's CORR_CNT 0x9a against the model's 0xa0 with
  such flips (not analysed); the walk does not flip staging while LOADING.
- The units' assertions (bound checkers) are switched on only once reset has been applied; in
  simulation the context store's sequence and ownership properties pause after a backdoor write
  of the target or selects until IDLE, and the hand-over checkers pause across a phase restart
  until their first hand-over of the new lock.
- Bench speed: a write into DUT state from inside a test task (upsets, forces, the register-bus
  force loop) makes Verilator re-evaluate the logic it feeds on every time step, about half of the
  simulation CPU in the profiles of small i2c_ops and large fairness; routing those writes through
  one block halved those runs but lost a module-state write in `small/upset` seed 2, so it is not
  in. The packer's formal stage properties, also bound in simulation, compute the expected packets
  every cycle (about 6 % of small i2c_ops). The object cache lives in the build tree, so a clean
  clone gets no hits. A run's log is buffered until it ends.
- Formal rests on written arguments in three places: the packer's whole-packet and chain checks
  follow from its one-slot check over every choice of module and slot; the descriptor rules at
  the packer's port are assumed (trl_fmt's side is checked in simulation); the deficit bound of
  the large and small builds is the Packer section's proof, checked exhaustively at N = 3 only.
  The carpool reference in that section was read in summary only.
- The coverage sums count a parameterised copy of a module as its own design unit; the unit
  benches' hit counts of always_comb lines depend on how Verilator schedules the bench (the
  points hit do not).
- `duplicates` lists pairs of the same shape (triplicated register instances, port lists, test
  tables, model self-test cases), the formal harnesses' reset and lock sequence, and a block
  shared by the trl_ctx and trl_mac checkers; not reworked.
