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
| `rtl/` | RTL, one module per file; `trl_large.f`, `trl_small.f` (file lists), `trl_lint.vlt` (lint waivers with reasons) |
| `dv/model/` | transaction-level C reference model over DPI-C, and its self-test |
| `dv/tb/` | top-level testbench, tests, test list, runner |
| `dv/sva/` | bound SVA checkers (top ports, unit hand-overs, context store) |
| `dv/tests/known_fail.txt` | failing tests kept in the suite, with reasons |
| `dv/unit/` | trl_pack unit bench against the model, trl_i2c target bench with a Fast-mode Plus controller model |
| `doc/` | `interface.rst` (specification of ports and registers), `design_review.rst`, `testplan.rst` |
| `syn/` | stock OpenROAD flow config and SDC for ASAP7, `make synth` |
| `sw/trl_regs.h` | register map for control software |

## Use

```
make ci                 # what CI runs (.ci/run): lint, test and elab, about 20 minutes on 8 cores
make lint test elab     # the same, one after the other
make synth              # outside CI: synthesis and slow-corner timing (SYN_BUILD=large|small)
```

Tools: Verilator 5.052, slang 11, Yosys with read_slang, gcc, and for `make synth` the
OpenROAD flow scripts in `$FLOW_HOME` with the ASAP7 platform.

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
  round and a rotating start, truncation of the smallest latents, header-only packets for
  quarantined or poisoned frames, frame assembly, striping, training word.
- trl_fc: phase lock, five codes at Hamming distance 4, invalid and off-phase strobes counted,
  BC with ORBIT_LEN and BCR_VALUE, RESYNC, TEST, LINK_RESET with TRAIN_LEN; training and phase
  watchdogs.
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

Figures from one `make ci` run on a clean clone (`.ci/run`, about 20 minutes on 8 cores):
lint and elab clean on both builds, `model-test` 276 of 276, `unit_pack` 9 of 9, `unit_i2c` 3 of
3, top-level list `dv/tb/tests.txt` 137 runs: 135 passed, the two `upset_wide` runs known
failures.

| target (requirements' figure) | measured | measured by |
|---|---|---|
| latency: every packet six crossings after its input | 6 crossings for ALIGN_DELAY 0..15, every load, commit and scrub; `lane_sof_o` every 10 cycles (bound checker) | `make test` (`large/latency`, `large/align_delay`, ctx tests, checker `trl_top_checker`) |
| fairness: packet within its guarantee never truncated (module 0 full, others 40 %) | 0 truncated | `make test` (`large/fairness`) |
| fairness: spread of bits above the guarantee between modules truncated in every crossing, 4,096 crossings, at most 100 | 6 (all saturated), 12 (all saturated, one quarantined), 6 (modules 0 and 1 full, rest 40 %), 6 (module 0 full, rest 40 %) | `make test` (`large/fairness`) |
| fairness, deviation from each module's fair share of the partial round, spread at most 100 | 12 (review case of a module in every partial round), 6 on the four loads above | `make test` (`large/fairness_share`); `unit_pack` |
| accuracy: at least 99.5 % of latents within 1 LSB of the double path | 100 % (172,512 of 172,512) | `make test` (`large/accuracy`) |
| every lane frame equals the model's | all frames of every run | `make test` (scoreboard, `unit_pack`) |
| single-bit context upsets, one per 1,000 crossings, change no output bit | 0 frames differ (5 flips in 6,000 crossings large, 7 in 8,000 small), C flag on exactly the model's packets with REPORT_CORRECTED set | `make test` (`large/ctx_upset_single`, `small/ctx_upset_single`) |
| a double-bit upset quarantines only its module within two crossings of detection | 0 or 1 crossing from the flip to the first quarantined frame, 24 flips over the 12 modules, no other module's state changed | `make test` (`large/ctx_upset_double`) |
| a module's packets depend only on its own inputs and context | 0 violations, another module corrupted and quarantined | `make test` (`large/ctx_isolation`, `small/ctx_isolation`) |
| commit of an identical image leaves the output bit-identical | 0 of 220 frames differ, SWAP on the crossing the model gives | `make test` (`ctx_swap_same`) |
| an upset in one copy of triplicated state, or in the reset tree, changes no output bit | frames unchanged; 120 synchronizer and 60 voter upsets per run with configuration and module state unchanged | `make test` (`upset`, `reset_upset`) |
| counters saturate | FC_PHASE_ERR_CNT, FRAME_ERR_CNT, FC_CODE_ERR_CNT, VOTER_MISMATCH_CNT held at 65,535 | `make test` (`saturate_cnt`) |
| I2C Fast-mode Plus timing | ACK and data valid 65..110 ns after SCL falls (limit 450), 50 ns spikes rejected | `make unit_i2c` |

The context rules of the accuracy test keep most latents below about 20 (doc/testplan.rst);
the upper range is reached by `worstcase` and the saturation traffic.

## Synthesis

`make synth SYN_BUILD=small` (stock OpenROAD flow, ASAP7, hierarchical Yosys synthesis with
`-noabc`, ring RAMs on the platform's 1R1W `fakeregfile_128x64`, one 400 MHz clock, 500 ps delays
on every port, slow corner WC), run once on the small build (4 modules):

| figure | small build |
|---|---|
| cells | 747,099 (trl_mac 403,157; context banks 187,585; trl_in 55,580; register file 48,278; trl_ctx 29,093; trl_fmt 11,132; trl_pack 8,587; rest under 4,000) |
| area | 100,493 um2, 31.6 % sequential |
| worst setup slack at WC, after synthesis (ideal clock, no placement, reset paths not timed) | +904.6 ps; total negative slack 0 |
| worst path | trl_in decode stage: phase -> beat select -> code decode -> pedestal subtract, 1,526 ps |

The full-size build (12 modules) has not been synthesized: scaled from the small build it is about
two million cells, past one run of the flow on this machine; `make synth` (large) is untested.
Placement, routing, hold and the fast corner (`make pnr`) are not set up.

## Known issues

Features not yet built:
- Top-level tests still configure the block through the register-bus backdoor; no top-level
  test drives the I2C pins yet (the target is tested by `unit_i2c` only), and review findings
  2, 7 and 11 are covered there only.
- Formal proofs, coverage (the context cover cross reaches 102 of 504 bins, many of them
  unreachable, not yet sorted), mutation runs and the post-layout flow (`make pnr`) are not set
  up.

Failing tests (in the suite, listed in `dv/tests/known_fail.txt`):
- `upset_wide`: VOTER_MISMATCH_CNT ends 1 to 2 below the number of single-copy flips over
  about 1,100 flips of every listed register; frames are unchanged. Not yet settled whether the
  flips are overwritten by a load in the same cycle (a test expectation) or a counting gap.

Missed or unmeasured targets:
- CI (`make ci`) takes about 20 minutes on 8 cores against the ten-minute aim: the two
  Verilator builds of the bench take most of it, and the context and fairness runs added
  about 60 runs.
- Synthesis and timing at 400 MHz of the full-size build: not run (see "Synthesis"). The small
  build's figures below predate this session's changes (triplicated reset, keep attributes, the
  commit FSM, scrub, deficit packer and I2C target) and were measured on a netlist in which
  synthesis had merged the triplicated copies; they are out of date.

Weaknesses found:
- The packer's deficit state is 18 bits per module in the large build; its saturation bound is
  measured (1.46 S in an adversarial search), not proved.
- Single-copy pipeline flops (trl_in, trl_fmt valid bits, trl_health event registers, the
  packer's win and share registers, the I2C shift register and read snapshot): an upset spoils
  one frame, one count, one deficit update or one I2C word; the single-copy datapath reset voter
  can reset the datapath for a cycle.
- A forced phase outside 0..9 restarts the crossing: hand-overs in flight break until reset.
- `timing.locked` includes the locking strobe combinationally: a path from `fc_strobe_i` to
  every unit.
- The longest new control path (request decode, write check, accept, SWAP block, commit next
  state) is not timed.
- The model resolves counters and status at crossing resolution; tests read them a crossing
  after an event or clear, and mask the bits the specification leaves open (each run prints how
  many reads were compared on part of their bits).
- RTL assertions are switched on only once reset has been applied.
- The netlist upset-injection run of the second review's case S1 is not built.
- `trl_regfile.sv` is at about 600 lines of logic, the split limit.
- `duplicates --change` lists 71 pairs, nearly all of the same shape (triplicated register
  instances, test tables); not reworked.
