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
| `dv/sva/` | bound SVA checkers (top ports and unit hand-overs) |
| `dv/unit/` | trl_pack unit bench against the model |
| `doc/` | `interface.rst` (specification of ports and registers), `design_review.rst`, `testplan.rst` |
| `syn/` | stock OpenROAD flow config and SDC for ASAP7, `make synth` |
| `sw/trl_regs.h` | register map for control software |

## Use

```
make ci                 # what CI runs (.ci/run): lint, test and elab, about 10 minutes on 8 cores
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
  water-fill with the triplicated level bits and rotating start, truncation of the smallest
  latents, header-only packets for quarantined or poisoned frames, frame assembly, striping,
  training word.
- trl_fc: phase lock, five codes at Hamming distance 4, invalid and off-phase strobes counted,
  BC with ORBIT_LEN and BCR_VALUE, RESYNC, TEST, LINK_RESET with TRAIN_LEN.
- trl_ctx (datapath side): 13 (5) SECDED banks as register arrays, every bank decoded every
  cycle, two views per module with the staging select gated by the triplicated commit target,
  corrected and uncorrectable flags into the frame, post-reset clear, triplicated module state.
- Register file: the whole configuration map, triplicated and self-correcting, writes applied
  at the crossing boundary, refusals with sticky error code and address.
- trl_health: frame-error, fast-command, training-drop and voter-mismatch counters, sticky
  error status, `alarm_o`, all masked until the post-reset clear.

## Measured results

| target (requirements' figure) | measured | measured by |
|---|---|---|
| latency: every packet six crossings after its input | 6 crossings for ALIGN_DELAY 0..15 and every load; `lane_sof_o` every 10 cycles (bound checker) | `make test` (`large/latency`, `large/align_delay`, checker `trl_top_checker`) |
| fairness: packet within its guarantee never truncated (module 0 full, others 40 %) | 0 truncated | `make test` (`large/fairness`) |
| fairness: spread of bits above the guarantee, 4,096 crossings, at most 100 | 6 (all saturated), 12 (all saturated, one quarantined), 12 (modules 0 and 1 full, rest 40 %), 12 (module 0 full, rest 40 %) | `make test` (`large/fairness`) |
| accuracy: at least 99.5 % of latents within 1 LSB of the double path | 100 % (172,512 of 172,512) | `make test` (`large/accuracy`) |
| every lane frame equals the model's | all frames of every run (76 top-level runs, 9 packer unit runs) | `make test` (scoreboard, `unit_pack`) |
| no path between contexts: staging is read only by the module the commit target names, and only with its select set | every frame equal to the model while the target moves over the modules | `make test` (`small/staging`, `large/staging`) |
| an upset in one copy of triplicated state changes no output bit | frames unchanged over about 750 upsets per run; VOTER_MISMATCH_CNT equal to the upsets injected | `make test` (`small/upset`, `large/upset`) |
| counters saturate | FC_PHASE_ERR_CNT, FRAME_ERR_CNT, FC_CODE_ERR_CNT, VOTER_MISMATCH_CNT held at 65,535 | `make test` (`saturate_cnt`) |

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

Features not yet built (specified in doc/interface.rst, marked there):
- Commit FSM (STAGE, COMMIT, CHECKING with CRC-32 and range check, ARMED, SWAP, COPY, RETURN,
  ABORT), scrub write-back, CLEAR, manual and automatic quarantine, release at SWAP; CTX_CMD,
  CTX_STATUS, STAGE_CRC and the context windows answer as reserved addresses. Tests set module
  state and banks by the documented test access instead.
- Corrected and uncorrectable event counters, watchdogs, WDOG registers, ERR_STATUS bits 4..7.
- The I2C bus engine: `i2c_sda_oe_o` is held 0 and SCL/SDA are not read; tests drive the
  register bus by the documented test access.
- Formal proofs, coverage, mutation runs and the post-layout flow (`make pnr`) are not set up.

Missed or unmeasured targets:
- Synthesis and timing at 400 MHz of the full-size build: not run (see "Synthesis"); the small
  build meets 400 MHz after synthesis only.
- Single-bit upsets in context words changing no output bit, and the two-crossing auto-quarantine
  on a double-bit upset: not measured (need scrub write-back and quarantine).

Weaknesses found:
- The upset test reaches only the triplicated registers named in the specification's test access
  (module state, commit target); the register file, fast-command, packer and counter copies are
  upset only in the units' own throwaway runs, not in `make test`.
- In the fairness scenario "module 0 full, others at 40 %", the test's context rule overloads every
  module in every crossing, so the guarantee clause is exercised there only trivially; the
  bound checker (a packet within G never truncated) and `unit_pack` cover it on mixed loads.
- The model does not predict VOTER_MISMATCH_CNT or ERR_STATUS.VOTER; the upset tests check them
  against the number of upsets injected.
- Until a writer other than the zero clear exists, synthesis folds the context banks away, so
  area and timing of trl_ctx are not meaningful yet.
- `timing.locked` includes the locking strobe combinationally (so beat 0 of crossing 0 is
  written): a path from `fc_strobe_i` to every unit.
- Pipeline valid flops of trl_in, trl_fmt and trl_health's event registers are single copies: an
  upset spoils one frame or one count.
- The reference model resolves counters and status at crossing resolution; tests read them a
  crossing after an event or clear (the specification leaves the same crossing open).
- RTL assertions are switched on only once reset has been applied (random initial state before
  it trips them).
