================
Sign-off figures
================

The measured figures of the release 1.0 closure, each with the make target and, where recorded,
the commit that gave it; the headline figures and the one list of known issues are in the README
(Measured results, Known issues).

Tests and targets
=================

Figures of this landing's clean-clone CI run (``.ci/run``, empty HOME, commit 0f25d5f): lint and
elab clean on both builds, ``model-test`` 410 of 410, ``make formal`` 17 of 17 in 273 s, unit
benches 33 of 33 (trl_pack N = 12, 4, 3 and trl_i2c ``all``, ``cut``, ``ring``,
``reset_foreign``, ``reset_start``, ``start_spike``, ``double_edge``, ``cond_edge``, three seeds
each, instrumented), top level **250 of 250 runs passed** (``dv/tb/tests.txt``, 185 small, 65
large, 3,179 s of simulator CPU),
every frame of every run against the model, no known failure; ``make mutants`` 41 killed, 1
equivalent, 1 waived, 0 survived; coverage lines 822/858, branches 579/596, cover bins 902 hit, 5
excluded, 0 neither hit nor excluded.

.. csv-table::
   :header-rows: 1
   :delim: |

   target (requirements' figure) | measured | measured by
   latency: every packet six crossings after its input | 298 impulses, 6..6 crossings; every other run's frames against the model's fixed latency; ``lane_sof_o`` every 10 cycles (bound checker) | ``make test`` (``large/latency``, ``align_delay``, ctx tests, ``trl_top_checker``)
   fairness: packet within its guarantee never truncated (module 0 full, others 40 %) | 0 truncated | ``make test`` (``large/fairness``)
   fairness: spread of bits above the guarantee between modules truncated in every crossing of 4,096 saturated crossings, at most 100 | 6 (module 0 full, rest 40 %), 6 (all saturated), 12 (all saturated, module 5 quarantined), 6 (modules 0 and 1 full, rest 40 %) | ``make test`` (``large/fairness``)
   the same with RESYNC (the deficit-rule review) | large, all full: RESYNC every 255: 6; every 237: 12; every 3: 6; module 0 quarantined, RESYNC every 7: 12; small, all full, RESYNC every 227: 12 (the L > G reading gives the same figures on these loads) | ``make test`` (``large/fairness_resync``, ``small/fairness_resync``)
   fairness, deviation from each module's fair share of the partial round, spread at most 100 | 12 (review case), 6 on the four loads | ``make test`` (``large/fairness_share``); ``unit_pack``
   deficit bound (N - 1) S / 2 | the review's pattern reaches 2.096 S (large) and 1.000 S (small), RTL equal to the model at every change; proved at N = 3 | ``make test`` (``deficit_pattern``); ``make formal`` (pack_deficit)
   accuracy: at least 99.5 % of latents within 1 LSB of the double path | 100 % (172,512 of 172,512), seeds 1 and 2; context rule SIGNED, threshold 0, with the accuracy test's calibration (Test plan, Tests: accuracy) | ``make test`` (``large/accuracy``)
   single-bit context upsets, one per 1,000 crossings, change no output bit | REPORT_CORRECTED clear: 5 flips in 6,000 crossings, 0 of 5,988 frames differ; set: C on the model's 6 packets | ``make test`` (``large/ctx_upset_single``, small seeds 1..3)
   a double-bit upset quarantines only its module within two crossings of detection | 12 flips, one per module: 0 or 1 crossing to the first quarantined frame, only its module's MOD_STATE bit set | ``make test`` (``large/ctx_upset_double``)
   a module's packets depend only on its own inputs and context | module 10 corrupted: 4,039 packets of the others equal, 0 violations; quarantined: 4,049, 0 | ``make test`` (``large/ctx_isolation``, ``small/ctx_isolation``)
   an upset in one copy of triplicated state, in the reset tree, or in the clear FSM changes no output bit and counts | frames unchanged; every flip counted in VOTER_MISMATCH_CNT (``clear_upset``: every bit of the clear FSM's registers in three engine states) | ``make test`` (``upset``, ``reset_upset``, ``upset_wide``, ``regs_upset``, ``clear_upset``)
   operator calls through the pins: ctx_stage (720-byte image, STAGE_CRC), ctx_commit at-orbit, ctx_quarantine, ctx_clear with every word read back as zero | small build: SWAP at the model's crossing, RESULT COMMITTED; CLEAR_DONE, every word read 0; 220,238 and 209,410 frames, 0 mismatches (799 and 761 bytes on the pins) | ``make test`` (``small/i2c_ops``, ``small/i2c_ops_clear``)
   a write to a reserved address or a locked context is refused with NACK and a sticky code; I2C events (partial words, time-out) in ERR_CODE and ERR_STATUS | against the model, through the pins; refused context-window reads answered with their code (small build) | ``make test`` (``i2c_regs``, ``i2c_partial``, ``i2c_wdog``, ``ctx_read_refused``, ``ctx_read_reserved``); ``unit_i2c``
   SWAP unreachable without a passing check; the packer's guarantee and no lost or duplicated packet (3 modules) | proved unbounded, every frame (Formal) | ``make formal``
   no reset needed after a transient: a phase forced outside 0..9 or a jump of the phase counter or its shadow | ``relock_upset``, ``relock_jump``: jumps of either register under traffic and inside a check pass, a COPY, a clear and RETURN's zeroing, every cleared or copied word read back; ``phase_restart``: 6 restarts a run under traffic (one in ARMED, one in a staging clear), also every restart on phase 1 and on phase 9; ``restart_ctx``: 12 a run, two each in CHECKING, SWAP, COPY, RETURN, a module clear's wait and its rows, every bank word of the target, staging or cleared bank read back; ``restart_miss``: the same with missing beats in each cut crossing; ``train_restart``: one on each phase inside a training window; every lane frame from crossing 6 of each new lock and every register read equal to the model | ``make test`` (``relock_upset``, ``relock_jump``, ``phase_restart``, ``restart_ctx``, ``restart_miss`` on both builds, ``small/train_restart``)

``make test-long`` (outside CI; the large build's runs through the I2C pins), commit ecff84b, nice
5 beside the other work: **3 of 3 passed**, 4,596 s of simulator CPU (37 min 38 s with the large
bench's build): ``i2c_ops`` (1,658 s of CPU), ``i2c_ops_clear`` (1,572 s), ``i2c_regs`` (1,367 s);
every frame against the model. On the RTL of c8ba35b: 3 of 3, 4,813 s.

Found by this landing's new tests and fixed where the specification put the fault:
``relock_jump`` (trl_ctx_clear: a clear cut by a restart ran on through the unlocked cycles and
read done in crossing 0 of the new lock; it now writes nothing on the forced edge, row 0 while
unlocked and rows 1..9 in crossing 0), ``relock_unlocked`` (the top checker's own lock took any
strobe), ``relock_check`` and ``large/restart_ctx`` seed 101 (trl_ctx_commit: a check pass cut on
its last row's cycle gave its result at step 0 of the new lock; its step count now restarts
there). The restart tests (``phase_restart``, ``restart_ctx``, ``restart_miss``) follow the new
orbit-boundary rule: a commit ARMED across a restart swaps only after a BCR, so they relock on a
BCR. The phase-jump rule (Design review, Phase-jump review) is tested by ``relock_upset`` (jumps of
counter and shadow under traffic, one on phase 0), ``relock_jump``, ``relock_noise``,
``relock_lock``, ``relock_unlocked``, ``relock_armed``, ``relock_check`` and ``relock_scrub``.

Found by the earlier landing's new tests and fixed where the specification put the fault:
``voter_cycles`` (trl_health: VOTER_MISMATCH_CNT counted the cycle a unit's report arrived, 2 to 5
cycles after the upset by unit; the reports now arrive aligned, 4 cycles after it, so it counts
the cycles in which copies differ), ``restart_ctx`` (trl_ctx_clear: a module clear's wait counted
phase-1 stamps, not steps, and started a step early after a restart), ``restart_miss`` (trl_in: a
missing beat of an arrival cut by a restart was judged only with its last beat, so never counted),
``ctx_clear_phase`` (trl_ctx_commit: a module CLEAR on phase 0 of a RETURN step that starts no
staging zeroing was refused as clear busy, the cause of an earlier walk's disagreement; model:
RETURN ended only with the clear engine free), ``ctx_load_scrub`` (model: a backdoor bank load
took effect at phase 0 of the newest crossing, not on its cycle; Test access now rules that a
scrub write-back under way writes its old word over a load). The specification now settles the
training reads (TRAIN_LEN in force at the window's start, the frames of a window held by a fault,
TRAIN_DROP_CNT at a restart: ``train_len``, ``train_restart``, ``train_wdog``) and the phase
restart's cut work (``restart_ctx``). The copy checks compare what the specification requires:
``a_copy_write`` each copy row at the write port, ``a_copy_equal`` decoded data at RETURN (a
planted copy fault, one bit wrong in a word of each row or a row not copied, still fires them).
New directed tests hit the last open cover bins (``ctx_cov_bcr_clear``, ``ctx_cov_corr_test``,
``i2c_cover``, ``i2c_wdog_high``, the unit I2C bench's ``broken`` part).

Found by the landing before and fixed: ``large/ctx_read_refused`` (model: ERR_CODE
and ERR_STATUS.REG clears act at once), ``ctx_cov_poison`` (model: POISON_SWAPPED recorded when
seen), ``cover_walk`` (model: row 8's parameter word is in both views), ``phase_restart`` small
(trl_fc: a strobe judged by the phase shown on the next cycle) and large (trl_pack: a descriptor
handed over on a phase forced on phase 9 was sent in crossing 1 of the new lock).

Formal
======

``make formal`` (in CI) runs SymbiYosys on the formal build (3 modules, ``TRL_BUILD_FORMAL3``); each
property is also bound as concurrent SVA in the simulation benches. Times are from an earlier
clean-clone CI run (one job, beside the bench builds; 13 of 13 in 319 s; 389 s in the run of
c8ba35b), except the long ones and the two rows added since (commit_check, ctx_check_crc:
single runs of ``make formal FORMAL_JOBS=1 FORMAL_PROOFS=...`` on the shared machine, load about
20; 46 s and 19 s of CPU, so about 65 s more on one core). The whole list, ``make formal
FORMAL_JOBS=2`` on the shared machine (load about 25), on 964f810 (with the netlist evaluator in
ctx_check_crc's place): 15 of 15 PASS, 422 s wall, 519 s of CPU. On 1603ac0 (ctx_check_step and
ctx_check_ref added; their times in the table are from this run), ``make formal`` at two jobs, load
about 24, beside a bench build: 17 of 17 PASS in 514 s wall, the tasks' times adding to 1,017 s,
of which ctx_check_step 53 s and ctx_check_ref 30 s (so about 85 s more at one job, as in CI).
On 2ab041c (the cut check pass merged: the check's rewind to the state after row 0 in ctx_check and
ctx_check_ref), ``make formal FORMAL_JOBS=2`` on the shared machine (load about 30, beside a bench
build): 17 of 17 PASS, 1,282 s wall, the tasks' times adding to 2,547 s; commit_check 531 s,
pack_build 813 s, pack_rank_lemma 392 s, pack_lane 164 s, ctx_view 90 s; the ctx_check,
ctx_check_crc, ctx_check_step and ctx_check_ref rows give this run's times.

.. csv-table::
   :header-rows: 1
   :delim: |

   proof | property | engine, depth | result, time
   pack_deficit | for every set of j modules the deficits sum to at most j (N - j) S / 2, so every deficit within (N - 1) S / 2; sum 0 | k-induction, unbounded | PASS, 18 s
   pack_alloc | allocation of every frame: overload, wants, grants, lengths within C, guarantee kept | k-induction, unbounded | PASS, 10 s
   pack_build | packet building of every frame: every packet once, in module order, its top-ranked latents, packets within their guarantee whole | k-induction, unbounded | PASS, 65 s
   pack_lane | lane striping of every frame, every lane word and ``lane_sof_o``, frame zero-filled to C | k-induction, unbounded | PASS, 20 s
   pack_rank_lemma | the rank order the packet stage relies on | bmc, bitwuzla | PASS, 61 s
   commit_free, commit_free_copy | SWAP only from ARMED, ARMED only after CHECKING passed; also with one state copy free | abc pdr, unbounded | PASS, 12 s, 21 s
   commit_check | the same with the real trl_ctx_check in the loop: ARMED only on its done with code 0, CRC_WRITTEN and no uncorrectable staging word in the pass; its CRC register cut free (the rules read the code, not the CRC value) | abc scorr; pdr, unbounded | PASS, 72 s
   commit_cover_free | SWAP reachable | cover, bitwuzla | PASS, 14 s
   ctx_check | the real check against a plain reference (rows 0..9 in order, uncorrectable, range rules word by word, CRC-32 against STAGE_CRC; a pass cut by a fall of open before its last row keeps row 0, takes it again when presented and rows 1..9 from the third open cycle) | abc pdr, unbounded | PASS, 54 s
   ctx_check_row | the check's CRC row update equals a bitwise CRC-32 on every unit vector | bmc, depth 6 (every update, the register and row free) | PASS, 23 s
   ctx_check_crc | the same update (crc_d, take on, start 0, open held and row 1 presented so that no restart or rewind applies, the row's partial-sum register transparent) equals a bitwise CRC-32 of the row for every register and row value | Yosys ``miter -equiv``; ABC random simulation, then ``collapse`` (global BDDs) and ``iprove`` on the miter, exact | PASS, 45 s
   ctx_check_step | the value the CRC register loads on a row update (``crc_fed``) is the bitwise CRC-32 of the register and the row taken the cycle before, for every value, one cycle after any state (so on every cycle from cycle 1) | ABC: two frames unrolled from a free state (``frames -F 2``, ``comb``), the second frame's assertion collapsed to global BDDs (constant 0), then pdr; unbounded | PASS, 54 s
   ctx_check_ref | the real check, no cut, against the plain reference with its own bitwise CRC-32, cut passes included: done and code as the reference (result_ok), the check's CRC register equal to the reference's on every cycle after reset (crc_match_ok), and its row-0 copy equal to the reference's state after row 0 whenever a rewind can load it (crc0_match_ok); the load value on a row update is ctx_check_step's, update_ok, crc_hold_ok, contract_ok and the register-compared result are ctx_check's lemmas (below); the reference's next CRC value cut free | abc scorr; pdr, unbounded | PASS, 34 s
   ctx_view | a view of module m shows staging only with its select and the target naming m | abc pdr, unbounded | PASS, 35 s
   commit_progress_free | every applied command takes effect at its step | abc pdr, unbounded | PASS, 24 s
   commit_progress_seq_free | SWAP at step j: COPY j + 3, RETURN j + 5, IDLE from j + 9 | abc pdr, unbounded | PASS, 6 s
   commit_progress_bound_free (``make formal-ctx-long``) | IDLE before step j + 16 | abc pdr, unbounded | PASS, 806 s (shared machine)
   commit_progress_clear_free (``make formal-ctx-long``) | CLEAR N done at (s + 2, 0), a module CLEAR by (s + 5, 0) | abc pdr, unbounded | PASS, 438 s (shared machine)

The packer proofs were rerun after this landing's trl_pack change (no frame in the locking
crossing), whose pack_lane induction needed two harness lemmas (below). Each proof was seen to
fail on a planted fault in a scratch copy of ``rtl/`` (the Top-level testplan lists them); for the
two new rows: the check's uncorrectable input tied to 0 at its instance in trl_ctx_commit, and its
CRC_WRITTEN input tied to 1, each fail commit_check (armed_ok, steps 55 and 45, 38 s and 32 s);
the polynomial 0xEDB88321 in trl_ctx_check fails ctx_check_crc (the miter output asserted by
ABC's random simulation, 9 s). The same polynomial leaves ctx_check_step UNKNOWN after 227 s (the
second frame's assertion is no constant: its BDDs pass the node limit, so no proof; ``sat`` on that
cone finds a failing assignment in 0.02 s), which fails ``make formal``; ctx_check_ref passes it,
as its load value is ctx_check_step's. For the cut pass: no rewind to the state after row 0, or rows
1..9 taken from the first open cycle, each fail ctx_check (update_ok, steps 6 and 7, 21 s and
35 s); the row-0 copy loaded from the CRC register instead of the load value fails ctx_check_ref
(crc0_match_ok, step 6, 65 s).

SWAP after a passing check: commit_check proves it with the real check, whose code
ctx_check ties to the plain reference (rows 0..9 in order, UNCORR, CRC against STAGE_CRC on the
check's CRC register, RANGE) with every check input free but the row (0..9, as the commit
harness presents it from the phase and ctx_view proves of trl_ctx), so in the commit harness too; the
register's row update is the bitwise CRC-32 on every value (ctx_check_crc; ctx_check_row on
the unit vectors by SMT as a second check), and ctx_check proves it updated only on a taken row
and INIT at start. No free stand-in is left in that chain (commit_free and the progress tasks keep
theirs). commit_cover_check (by name) reaches SWAP with the real check and the CRC cut at step 65
(smtbmc bitwuzla, 100 s).

ctx_check_ref closes the check end to end, against the reference's own bitwise CRC-32:

.. csv-table::
   :header-rows: 1
   :delim: |

   fact | proved by | used by
   on a row update the CRC register loads the bitwise CRC-32 of the register and the row taken the cycle before | ctx_check_step (every value, one cycle after any state) | ctx_check_ref: the load value on a row update is the reference's next value, equal to the check's own while crc_match_ok holds, free otherwise
   the check's CRC register equals the reference's on every cycle after reset (crc_match_ok) | ctx_check_ref (asserted) | ctx_check_ref: the substitution above, cycle by cycle
   the check's row-0 copy equals the reference's state after row 0 while a rewind can load it (crc0_match_ok: pass open, row 0 taken and its update landed) | ctx_check_ref (asserted) | ctx_check_ref: crc_match_ok across a rewind
   update_ok, crc_hold_ok, contract_ok, result_ok against the check's register | ctx_check (load value free, so for every load value) | ctx_check_ref (assumed)
   done and code as the reference with its own CRC (result_ok) | ctx_check_ref | the chain above

The substitution is sound by induction on the cycle: up to the first cycle where crc_match_ok fails,
every trace of the real check is one of the harness, and the proof shows there is no such cycle.
Off a row update the load value is free. A restart or rewind loads INIT or the row-0 copy, not the
load value; the row-0 copy itself is loaded from the load value on row 0's update, so it is the
reference's state after row 0 by the same substitution (crc0_match_ok). The reference's next value
is cut free in the script (one free value per cycle into the reference's register, its row-0 state
and the check's load value): that adds behaviours only, so the proof covers the bitwise CRC-32. With
the bitwise function in the cone, scorr; pdr was still open when stopped after 9 minutes (the rewind in, the harness otherwise as now).

commit_check_full stays open as one run, but its statement is commit_check's: a cut net is a free
input, so the cut model contains every behaviour of the real check's CRC register, and the
commit rules read the check's code only.

Tried and not closed (by name only; the harness variants marked so were not kept):

.. csv-table::
   :header-rows: 1
   :delim: |

   proof | engine | status before | status now
   commit_check_full (commit_check without the CRC cut) | abc pdr; abc scorr; pdr; ABC ``&gla`` (gate-level abstraction, 300 s) then scorr; pdr | open | pdr: open at frame 45 after 9 minutes; scorr; pdr: 8 of 11 properties in 1 minute, armed_ok, history_ok and kill_ok open after 16 minutes; ``&gla``: not closed when stopped after 6 minutes; its statement follows from commit_check (above)
   commit_check, k-induction (not kept) | smtbmc yices, depth 40 | not run | base case PASS to depth 40 (bounded); induction FAIL (kill_ok: a step in CHECKING during crossing 0, unreachable); not pursued once scorr; pdr closed it
   commit_check with the check's plain reference in the loop, its rules asserted or assumed as ctx_check proves them (not kept) | abc pdr | not run | open at frames 34 and 39 after 4 minutes
   ctx_check_ref (no cut, own bitwise CRC) | abc pdr; abc scorr; pdr | open at frames 15 and 19 | pdr: open at frame 14 after 5 minutes; scorr; pdr: open after 11 minutes; closed with ctx_check_step's load value (table above)
   ctx_check_ref, load value the bitwise CRC of the check's own register (not kept) | abc pdr; abc scorr; pdr | not run | crc_match_ok, update_ok, crc_hold_ok, contract_ok proved; result_ok open after 6 minutes
   ctx_check_ref, load value the reference's next value, all four rules asserted (not kept) | abc scorr; pdr | not run | PASS in 288 s (contract_ok alone 4.5 minutes), over the CI budget: ctx_check's rules assumed instead
   ctx_check_step on crc_d (the row_update_ok of ctx_check_row, every value, not kept) | ABC two frames, ``collapse`` | not run | collapse not done after 5 minutes (stopped); the load value is what the register takes
   ctx_check_ref with lemmas (own CRC = register, codes agree; the register's rules assumed as proved; not kept) | smtbmc bitwuzla, k-induction depth 2 | not run | base PASS; induction step undecided after 2 to 5 minutes (no cut, update input cut, register input cut): it needs two copies of the bitwise update equal on every value, the same XOR equivalence as below
   ctx_check_row on every value (no unit-vector bound; not kept) | smtbmc yices; abc bmc3; depth 6 | not run | yices: step 5 undecided after 10 minutes; bmc3: step 4 open after 3 minutes (XOR equivalence); the fact is ctx_check_crc's
   ctx_check_row_pairs | smtbmc bitwuzla, depth 6 | undecided, step 5 | undecided at step 5 after 5 minutes; boolector: step 5 undecided after 10 minutes; with the two bits by index (not kept), bitwuzla and yices, step 5 undecided after 10 minutes; ABC BDDs on the six frames from reset (``frames -F 6 -i``, ``collapse``): not done after 9 minutes (stopped); superseded by ctx_check_crc and ctx_check_step
   ctx_check_crc's miter, SAT-based (not kept) | ABC ``&cec -m``; ABC ``iprove`` | not run | both undecided after 150 s (XOR equivalence); the BDD step decides it in 10 s
   ctx_check_crc's miter, BDD on a failing miter | ABC ``collapse`` | not run | with the planted polynomial the miter's OR of 32 parities did not collapse in 5 minutes, hence random simulation first

Open (README, Known issues): commit_check_full as one run (its statement is commit_check's, as
above); ctx_check_row_pairs (bounded, undecided); the packer's first-frame checks (pack_guarantee_free and
the rest) were not rerun after the packer's stage proofs replaced them. pack_lane's induction rests on two harness
lemmas (the timing event is valid from crossing 1 of a lock; a frame needs a non-zero crossing
count). Formal rests on written arguments in three places: the packer's whole-packet and chain
checks follow from its one-slot check over every choice of module and slot; the descriptor rules
at the packer's port are assumed (trl_fmt's side is checked in simulation); the deficit bound of
the large and small builds is the Packer section's proof (Interface specification), checked
exhaustively at N = 3 only. The carpool reference in that section was read in summary only.

Coverage
========

``make coverage`` (in CI; the test list's runs are its runs) merges the coverage files of the
250 runs of both builds and the unit benches' runs with verilator_coverage and sums its
design-unit report per unit (``dv/cov/cov_units.py``); verilator_coverage's own points (``line``:
blocks, ``branch``: arms). Exclusions, each with its reason: ``dv/cov/cov_waivers.vlt`` (constant
functions evaluated at elaboration only, among them trl_ctx_check's CRC and range-mask tables; the
deficit clamps the Packer section's bound keeps out of reach). A unit, the total or the cover bins
below goal pass only as a listed miss (``miss`` lines of ``dv/cov/waivers.txt``), printed as one.
The sums leave out the bench code of ``dv/sva`` (checkers, formal properties and, from this
landing, the bound assertion modules ``trl_*_sva``). Clean-clone CI run of 0f25d5f (the same
figures as ec0f9b6's and ecff84b's):

.. csv-table::
   :header-rows: 1
   :delim: |

   unit | lines | branches
   trl_fc | 26/26, 100.0 % | 16/16, 100.0 %
   trl_in | 18/18, 100.0 % | 44/44, 100.0 %
   trl_mac | 43/43, 100.0 % | 48/48, 100.0 %
   trl_fmt | 16/16, 100.0 % | 14/14, 100.0 %
   trl_pack | 140/140, 100.0 % | 117/120, 97.5 %
   trl_ctx | 159/164, 97.0 % | 147/154, 95.5 %
   trl_i2c with the register file | 147/153, 96.1 % | 169/176, 96.0 %
   trl_health | 17/17, 100.0 % | 24/24, 100.0 %
   shared: trl_top, reset tree, TMR register | 256/281, 91.1 % | 0/0
   **total** | **822/858, 95.8 %** | **579/596, 97.1 %**

Cover bins (the context cross, 336 bins: commit state x the target quarantined or not x fc class x
clear busy x training, since which bank an active target reads is fixed by the commit state and
checked by ``a_view_bank``; the register cross, 360 bins; the bound checkers' cover properties):
in the CI run of 0f25d5f **902 hit, 5 excluded** (the unit I2C bench's copies of the
register-map and backdoor covers, which only the top has), **0 neither hit nor excluded**; the
I2C checker's cut covers (``c_cut_bits``, ``c_cut_byte0``, ``c_cut_byte3``) are hit by
``i2c_cut`` and the unit bench's ``cut`` part. At 36b9bc7 three bins were left that earlier runs
had reached by chance (two context cross bins, one register cross bin); commit 225003e added them
to ``ctx_cov_bcr_clear`` and ``ctx_cov_corr_test``. New directed tests of this landing hit the 16
bins the previous landing left open (Tests and targets). The ``cover_walk`` runs (10 seeds) walk
the commit FSM through every state under every fast-command class. The uncovered lines and arms
are written to ``build/cov/holes.txt`` (143 in the run of ecff84b, 100 of them arms of
trl_tmr_reg instances; read in the run of c8ba35b, 99 then, in trl_ctx: the re-checks of a command
when it is applied, read as out of reach since a command is checked when requested and only one
is pending (Commands; not proved), the step counter's saturation, past every watchdog bound, and
the ``return`` arms of ``state_class``, which Verilator counts as unrun although every arm runs).

Mutants
=======

``make mutants`` (in CI, after the coverage report): the 43 rows of ``dv/mutants/mutants.tsv``,
one-line RTL faults (deliberate test bugs) in two draws with shuf: M01..M30 across the units from
the RTL of 4d355bf, half in control logic, and M31..M46 over the lines changed from 4d355bf to
7f61267 (phase restart, the per-instance phase copies, the register file's split), each unit's
share by its changed lines; 13 of the second draw's 16 are rows (below). Three rows moved with
their lines after the draw (same faults): M11 (the triplicated partial-round order), M35 (a
reformatted line) and M40 (trl_pack's allocator phase view, removed by the per-consumer D and s
enables: the allocator a phase late, now on its first stage's select; in the clean-clone CI of
bc12e46 it had no verdict on a port connection, then ``make mutants MUT_IDS=M40`` on 69952b9 killed
it with smoke). Every row runs on one
scratch copy of the small top bench, every fault behind its own ``+MUTANT`` select, built without
coverage at -O0. Each row's test first runs on that copy with no fault selected; then the proofs
and the rows of every unit whose unmutated runs passed, with ``+MAX_ERRORS=1`` (a killed run ends
at its first error). The target prints each row's verdict and the counts per unit, and fails on a
survivor neither proved equivalent (eqy, ``dv/mutants/eqy/``) nor waived (at most two), on a row
without a verdict and on a unit whose unmutated run failed.

The 43 rows (``make mutants`` on commit 5bacac8, ``MUT_JOBS=4``, the machine at a load of about
24): **41 killed, 1 equivalent (M19, eqy), 1 waived (M08: seg_lo of lanes 77..79 has no reader),
0 survived, 0 without a verdict**; 411 s wall, 532 s CPU (schema build 252 s, runs and the proof
280 s, as the runner prints them). The 30 rows of 7f61267 the same way: 688 s wall, 514 s CPU
(build 252 s, runs and the proof 262 s). Wall time follows the machine's load more than the
table: side by side at ``MUT_JOBS=2`` each, 1,030 s for the 30 rows (build 491 s, runs 539 s;
543 s CPU) and 1,070 s for the 43 (build 476 s, runs 594 s; 597 s CPU). The second draw adds no
build time, 18 s and 62 s of CPU in the two pairs, 55 s of wall in the 2-job runs: about 15 s at
CI's 8 jobs (estimated, not measured on a clean clone); its longest job (``voter_cycles``'
unmutated run, 16 s of CPU) is shorter than the first draw's (``i2c_config``, 27 s). The
table's result column is of the 4-job run. The clean-clone CI run of the 30 rows
(``make mutants`` inside ``make ci``, commit 36b9bc7, 8 jobs): 28 killed, 1 equivalent,
1 waived; 268 s wall, 632 s CPU (schema build 347 s, runs and the proof 285 s).

.. csv-table::
   :header-rows: 1
   :delim: |

   unit | rows (first + second draw) | verdicts
   trl_in | 4 + 2 | 6 killed
   trl_mac | 4 + 1 | 4 killed, M08 waived
   trl_fmt | 2 + 0 | 2 killed
   trl_pack | 4 + 2 | 6 killed
   trl_fc | 4 + 2 | 6 killed
   trl_ctx | 4 + 3 | 6 killed, M19 equivalent
   trl_i2c | 4 + 2 | 6 killed
   trl_health | 4 + 1 | 5 killed

Units whose share is still to come: none. Each unit's share of the first 30 is the draw's (4 rows,
trl_fmt 2), not its size: by RTL lines (neither blank nor comment) the 30 would give trl_ctx 11.5,
trl_i2c 6.8, trl_pack 3.5, trl_mac 3.2, trl_in 1.7, trl_fc 1.4, trl_health 1.1, trl_fmt 0.7; the
lines are drawn once and not redrawn (README, Known issues).

Second draw: the candidate lister of 3e19a83 on the RTL of 7f61267, only lines the diff from
4d355bf adds whose text the RTL of 4d355bf did not hold (moved lines out), 214 in all; 16 rows by
largest remainder of each unit's share, at least one, at most half a unit's rows (rounded up) in
one class; the command is in the table's header. Shares: trl_in 50 lines (4 rows), trl_fc 44 (3),
trl_ctx 43 (3), trl_i2c 27 (2), trl_pack 20 (2), trl_mac 17 (1), trl_health 13 (1); trl_fmt
changed no logic line. Smoke kills 7 of the 13; the others take the cheapest test of the list
that kills them (``random`` and ``random_wide`` with ``+XINGS=500``, shared with the first draw,
``phase_restart``, ``voter_cycles``, ``relock_upset``), except M33 (noise strobes counted in an
off-phase run), which no test of the list killed: ``relock_noise_p`` (Fast commands: a noise
strobe on the run's own phase neither counts nor ends the run) was written for it and kills it.

Three drawn lines are not rows: no test kills them and no proof settles them.

.. csv-table::
   :header-rows: 1
   :delim: |

   id | line, fault | why no port or Test-access effect is expected
   M31 | trl_fc, TEST decoded from any strobe held in the input register, not only a locked phase-0 one | the command register loads while unlocked and on (k, 1); on (k, 1) the strobe held is a phase-0 one, and while unlocked the only strobe held with a code of the table is one on a trip cycle, which nothing reads before the command register reloads on (0, 1) of the next lock. eqy cannot show it (the command registers of the two designs differ on unlocked cycles); not proved
   M38, M41 | trl_in_module, reset value of the activation-load enable and of the pattern-load select, 0 to 1 | they differ only under reset and on the cycle after it, loading activation registers (datapath, not reset) that crossing 0 of the first lock reloads beat by beat before frame 0 reads them; a reset-value change is not an eqy partition; not proved

The tests run for them on the schema copy, all passing with the fault: M31 ``smoke``, ``fc``,
``relock_offphase``, ``relock_noise`` seed 1; M38 ``smoke``, ``reset``, ``reset_upset`` seed 1;
M41 ``smoke``, ``reset``, ``fc`` seed 1.

Against the earlier 2,130 s: the trl_pack and trl_i2c unit-bench copies are gone, as M11..M14,
M23 and M25 moved to tests of the small top bench that kill them (random_wide, smoke,
i2c_config with one access), and M22 from secded (72 s unmutated) to ctx_upset_staging (8 s); M19's
proof joins the bits of each net into one partition (62 partitions, 43 s CPU, from 1,531 and
235 s). The trl_i2c unit bench then cost 1,090 s to build because every task of the bench and of
the shared I2C controller was inlined into one process (29 MB of C++ from 0.7 MB of source). Its
tasks and the controller's are no longer inlined: the instrumented build
(``build/cov/unit_i2c/Vtb_i2c`` of ``make cov-unit-build``, TB_JOBS=2, load 21) takes 67 s of CPU
against 1,488 s for commit 95236bf on the same machine, largest C++ file 0.65 MB against 9.9 MB;
the three seeds print the same lines.

Fault probe of the I2C line conditioning (not rows of the table, and not a draw): 11 one-line
faults, chosen on the lines of trl_i2c_filter and trl_i2c_target that the line-conditioning rules
added, each on a scratch copy against ``make unit_i2c`` (seeds 1 to 3), the small top's
``i2c_scl_ring``, ``i2c_reset_foreign``, ``i2c_spikes``, ``i2c_regs``, ``i2c_partial`` and
``i2c_cover`` where the unit bench let it pass. Seven failed at first; the unit bench's cases then
added (``reset_foreign`` releases 0..22 cycles before an ACK slot ends, ``ring`` with SCL 10 ns
late, candidate and first-level flag upsets in ``all``) and its part ``double_edge`` fail the
other four and the one that failed on two seeds, every one on all three seeds, through the bound
assertions ``a_first_level_run``, ``a_no_edge_before_level``, ``a_level_on_edge``,
``a_cond_after_hold``, ``a_cond_on_last`` and ``a_cond_on_second_edge``. One of the eleven (the
first-level flag left out of the filter's edge) is argued to change nothing at the ports: its
edges come only before the first level, when an SDA edge can at most open a STOP candidate in
idle.

I2C checker, either outcome where the target may decide a cycle off (first levels out of reset,
the START/STOP window's end). The checker before it (0f81b81) fails the new runs on the RTL, which
follows Slow control: ``small/i2c_reset_edge`` seed 1 stops at case 3 (SCL fall, N = 24) with
``a_first_level_decidable``, and with the error limit raised fails 23 of its 42 cases, exactly
those with N 24..27, in all five kinds; ``unit_i2c`` parts ``reset_foreign`` (releases 23..26
cycles before the ACK slot ends), ``reset_start`` (N 22..25) and ``cond_edge`` (K 50..54, 110
cases a seed, ``a_cond_decidable``) fail seeds 1..3. The present checker passes them all, with the
rest of ``unit_i2c`` (24 runs) and the small top's I2C line, partial, spike and cover tests.
Read-only review of the checker, with a scratch bench that runs trl_i2c_target with its reset
or SDA or SCL input 0..2 cycles off the checker's: resets at every cycle 0..4,600 of another
device's transfer (8 x 4,601), 1,700 single-edge window cases, 45 second-edge cases and 21
watchdog cases pass; a START whose SDA fall rings at the first level (a pulse the checker's filter
rejects restarts a later filter's count) failed ``a_ack_own`` until the unsure time was made to
last until the line has held 28 samples (32 for SDA): 420 replays then pass; a second SDA edge at
the SCL fall that ends the first's window fails, as before the mend (README, Known issues).
Probe on scratch copies of the filter (first level a cycle later, earlier, later on one line, a
register stage before the synchronizer): the unit parts, an extended ``reset_foreign`` and the
probe's own reset and window sweeps pass with the checker's first form, efaed6e (the filter's own bound assertions
``a_first_level_due`` and ``a_first_level_run`` fail, as they should for a changed RTL); 19
faults in trl_i2c_filter and trl_i2c_target: none that the earlier checker catches gets past
efaed6e outside the earlier one's band of undecided cases; a window 47, 49 or 50 cycles long or SDA 6 cycles behind
SCL passes efaed6e and the earlier checker (outside that band) and fails the target's bound
assertions ``a_cond_after_hold`` and ``a_cond_on_last``. The probe ran on the checker before the
28-sample unsure time; its four reset faults (the target out of reset in a receive state, a low
first level taken as a fall, a first level after 20 samples, the synchronizer's reset value
counted) were run again on the present checker with parts ``reset_foreign`` and ``reset_start``
(seed 1): the checker fails the first two in both, the last two in ``reset_start``.

CI time
=======

Aim: ``make ci`` in half an hour; hard limit 120 minutes on a CI machine that may have 2 cores.
This landing's clean-clone ``.ci/run`` (empty HOME, commit 0f25d5f, 8 cores, nothing heavy
beside it): **1,055 s (17.6 minutes), 5,554 s of CPU** (user + sys of ``time``); checks and bench
builds to 443 s (formal 273 s), test list (250 runs, 3,179 s of simulator CPU) with the unit runs
to 933 s, coverage report and mutants to 1,051 s. The aim is met on 8 cores; on 2 cores at least
2,777 s (46 minutes) from the CPU time, estimated, not measured. Against the run of ec0f9b6 below
(the same list but ``i2c_reset_edge``) each run took about half the CPU (``small/i2c_ops`` 281 s
against 578 s): the machine, not the list.

The run of ec0f9b6 (empty HOME, 8 cores, nothing heavy beside it): 2,097 s (35.0 minutes),
11,185 s of CPU; checks and bench builds to 1,006 s (formal 575 s), test list (249 runs, 6,216 s
of simulator CPU) with the unit runs to 1,866 s, coverage report and mutants (207 s) to the end;
on 2 cores at least 93 minutes estimated. The run of ecff84b, beside
the whole small top's ``make synth`` and a fault probe's builds: 2,494 s, 11,386 s of CPU.

This landing's clean-clone ``.ci/run`` (empty HOME, commit bc12e46, 8 cores, beside trl_regarray's
detailed routing on 6 threads): **3,079 s (51.3 minutes), 10,579 s of CPU**; checks and bench
builds 1,321 s (formal 736 s), test list (242 runs, 5,343 s of simulator CPU) with the unit runs
1,448 s, coverage report and mutants about 310 s. It failed on one mutant row without a verdict
(M40: the per-consumer D and s enables removed its line, and the line it was moved to, a port
connection, has no mutant-schema form); the row now names a line that has one. The aim is
missed beside the layout run; on 2 cores at least 5,290 s (88 minutes) from the CPU time,
estimated, not measured.

This landing's clean-clone ``.ci/run`` (empty HOME, commit c8ba35b, 8 cores, beside one
place-and-route run on 5 threads at nice 5): **1,680 s (28.0 minutes), 9,241 s of CPU** (user +
sys of ``/usr/bin/time -v``); checks and bench builds 738 s (small bench 185 s, large 381 s:
C++ 126 s and 249 s), test list (202 runs, 5,376 s of simulator CPU) with the unit runs 749 s,
coverage report and mutants 193 s. The aim is met on 8 cores. On 2 cores: at least 4,621 s (77
minutes) from the CPU time, estimated, not measured.

The bench builds were the change: ``make ci`` ran them under a job server of two slots shared
with the checks, and Verilator's C++ make joins the job server of the make that calls it (its
``-j`` is not used then), so each bench's C++ compiled about two files at a time (764 s and 763 s
in the run of 225003e, 2,641 s in all). The job server now has a slot per core.

An earlier landing's clean-clone ``.ci/run`` (empty HOME, commit 839622a, this 8-core machine,
one place-and-route job on 4 cores beside it throughout), **2,269 s (37.8 minutes), 8,094 s of
CPU** (user + sys of ``/usr/bin/time -v``; the previous landing's run: 3,221 s to the coverage
report and 14,352 s of CPU with the mutants):

.. csv-table::
   :header-rows: 1
   :delim: |

   part | wall on 8 cores
   checks (lint, elab, model-test, instrumented unit-bench builds, formal 319 s) beside the two bench builds | 1,128 s (small bench 568 s: Verilator 57 s, C++ 502 s; large bench 559 s: Verilator 90 s, C++ 457 s)
   test list, 178 runs (simulator CPU 4,709 s; longest ``small/i2c_ops`` 556 s of CPU, 817 s wall), the unit benches' instrumented runs beside it | 905 s
   merge and coverage report | 14 s
   ``make mutants`` | 222 s (576 s of CPU)

What changed at that landing: the context-store checker decodes its bank rows once a
cycle, the frame checker walks a frame on its done cycle only, the I2C controller's and the
unit I2C bench's tasks are no longer inlined (the instrumented unit bench from 1,488 s to 67 s of
CPU), the unit runs go beside the list, and the mutants share one schema build. On 2 cores: at
least 4,047 s (67 minutes) from the CPU time, more where a build's largest file or the longest
run is alone; estimated, not measured (``taskset -c 0,1`` was not run), inside the 120-minute
limit. The half-hour aim is missed (README, Known issues).

Bench speed (README, Known issues): a write into DUT state from a process that waits (a test
task: upsets, forced values, the reset-tree upsets, the register-bus force loop) made Verilator
evaluate the logic it feeds at every resumption of any such process, several times a cycle and at
every time step of the I2C controller. Test code now queues those writes and one block that never
waits makes them, in the time step of the request and in request order; the force loop never
waits either. The block fails a run whose write is made in a later time step than its request,
and the cycle engine, every cycle, one whose writes made differ from its writes requested.

Written by non-blocking assignment from two processes of different triggers, a variable loses a
write in Verilator 5.052: the second trigger of a time step copies the variable into its update
shadow again, over the first process's write. That lost the module-state write of ``small/upset``
seed 2 in this change's first commit, 8da7ba9, where the cycle engine still made it (the earlier
attempt lost the same write). The engine's module-state write now goes through the block too,
and ``upset_copy``'s flips of CTRL, ORBIT_LEN and the health counters through upset_wide's flip
blocks, which also write them, so each of those copies has one writer. Still two: the clear FSM
state (the block and the flip blocks; forced only in a test without flips) and the CAL cells
(the CAL upset block and the flip blocks, as before this change). The count check above does not
see such a loss (the write is made, then overwritten); the tests' frame and counter checks do.

Figures (simulator CPU, instrumented builds, the runner of ``make tb-test`` on part of the list,
load average 23 to 31 on the 8 cores throughout; before: 7f61267, after: 8da7ba9 for
``small i2c_ops``, 9b47095 for the rest):

.. csv-table::
   :header-rows: 1
   :delim: |

   run | before | after
   ``small i2c_ops 1``, side by side | 576.9 s | 410.4 s (-29 %); the same log, the same coverage points of rtl/ and dv/sva/ hit (1,862 of 2,243)
   14 small runs of the changed writes (``upset`` 1 and 2, ``upset_wide``, ``regs_upset``, ``clear_upset``, ``reset_upset``, ``ctx_reset``, ``ctx_cov_wdog``, ``ctx_wdog_force``, ``phase_restart``, ``relock_jump``, ``train_wdog``, ``train_len``, ``smoke``; seed 1 unless named), side by side | 41.9 s | 29.8 s (-29 %); every log the same, every run's coverage points hit the same
   ``small random 1``, ``fairness_share 1``, ``cover_walk 1``, ``ctx_isolation 1``, side by side | 8.3, 53.8, 11.6, 13.8 s (87.4 s) | 6.6, 46.4, 7.7, 11.0 s (71.6 s, -18 %); the same logs and coverage points

After only, passing: on 8da7ba9 ``small i2c_ops_clear`` 391.2 s, ``i2c_cut`` 354.4 s,
``i2c_regs`` 268.4 s, ``i2c_wdog_high`` 206.5 s, ``i2c_spikes`` 172.9 s, ``saturate_cnt``
140.9 s, ``i2c_cover`` 27.5 s; on 9b47095 ``small upset`` 3 and 4, ``staging 1``, ``ctx_ops 1``,
``relock_upset 1``, ``ctx_sat_quar 1``, and the list's other 146 small runs (1,041 s), which
include the known failures ``small relock_check`` 1 and 2 and ``small restart_miss`` 1: they
pass. Not run: on 9b47095 the 14 long small runs above, ``i2c_wdog``, ``i2c_partial``,
``i2c_config``, ``ctx_read_refused``, ``ctx_upset_single`` 1 to 3 and ``fairness_resync``
(stopped for time on the loaded machine), the large build (its bench build waited for the large-bench lock past the end of
the work), ``make coverage``; so the whole list's CPU, its verdicts and its coverage after the
change are not measured, nor CI on 2 cores.

Profile after (``perf record`` on ``small i2c_ops``, 8da7ba9): sequential logic of the design
and its bound checkers, evaluated once a cycle, 72 %; combinational logic 13 % (27 % before), now
evaluated once a cycle except the I2C target's input logic, fed by the controller's timed
process; Verilator's assertion control (``$assertoff`` at run time) 5 %; model calls 3 %. The
packer's formal stage properties, also bound in simulation, still compute the expected packets
every cycle (about 6 % of small i2c_ops before this change); not changed. The object cache lives
in the build tree, so a clean clone gets no hits. A run's log is buffered until it ends.

Synthesis
=========

``make synth`` (outside CI) runs the stock OpenROAD flow's synthesis on ASAP7 from ``syn/config.mk`` and
``syn/constraints.sdc``, then the flow's post-synthesis timing report (``synth-report``):
hierarchical Yosys synthesis (slang front end), ring RAMs on the platform's 1R1W
``fakeregfile_128x64``. ``syn/check_tmr.py`` fails unless every triplicated bit keeps three flops
(and the whole top three reset synchronizers and four voters); ``syn/pnr_report.py --synth`` prints
cells and area per run and fails on a missing report section. No timing exception: before
placement the reset nets are unbuffered, so the post-synthesis worst paths are the reset tree's;
``make pnr`` buffers them (Place and route).

**Whole large top, full size** (``make synth SYN_UNITS=trl_top ABC_AREA=1``, RTL of commit 80a0b72,
run alone in the background; ABC_AREA selects the flow's own area
mapping script, as its speed script had not finished the twelve trl_mac_l2 after 2 h 41 min in
the earlier attempt): **2,839,589 cells, 357,252.6 um2, 27.6 % sequential**; Yosys 2 h 25 min
wall, 6.1 GB peak. ``syn/check_tmr.py`` on that netlist: **PASS, 796 triplicated registers, 15,096
bits, 45,288 copy flops, 3 reset synchronizers, 4 reset voters** (2 min).

.. csv-table::
   :header-rows: 1
   :delim: |

   unit (large) | area um2, with submodules
   trl_mac: 12 x (trl_mac_l1 6,040 + trl_mac_l2 8,650) | about 176,300
   trl_ctx (13 banks, scrubbers, commit FSM, check) | about 101,000
   trl_in: 12 x trl_in_module 2,820 | about 33,800
   register file (trl_regfile) | about 30,100
   trl_pack | about 6,620
   trl_fmt | about 5,260
   trl_health | about 2,310
   trl_i2c_target | 353
   **trl_top** | **357,252.6**

(Areas as Yosys's hierarchy report rounds them, three significant figures.) Post-synthesis timing
of that netlist (the flow's ``synth-report``, ideal clocks, WC): WNS -2,702.6 ps, TNS
-112,238,456 ps, all of it on the unbuffered reset tree: the worst path runs from
``g_rst[0].u_sync`` through its voter's output NAND2 (fan-out 1,760, 6.5 ns slew) to the scrubber
flags of bank 0; that report's OpenROAD step was stopped after 31 minutes and 13 GB.

Data paths of the same netlist (``make -C syn synth-datapath SYN_BUILD=large``:
``syn/synth_datapath.tcl``, OpenROAD on the synthesized database, WC, ideal clocks, the paths
through the four voted reset nets set aside for this report only; 7 min 47 s, 10.3 GB):
**WNS -1,187.0 ps, TNS -41,122,217.2 ps: a miss.** The worst endpoints are the input stage of
every trl_in module (``u_in.g_module[m].u_module.diff_q``), from trl_fc's phase register
(``u_fc.u_phase``): the phase decode reaches the twelve modules through two unbuffered nets (a
fan-out of 148 with a 1,826 ps slew, then 50 with 1,230 ps), about 1.9 ns of the 3.6 ns path; the
rest is the module's own logic, about 0.9 ns. The flow buffers such nets at placement, which the
full-size top has not had, so the figure after buffering is not known. The RTL answer is now in
trl_in: each module registers its own copy of trl_in's phase decode for the next cycle (ring
write, clear and cut-arrival count triplicated; read, decode and activation load one copy), so no
phase-decode net ends in module logic. Not yet synthesized at full size: the figures above are
without it and without the per-instance copies below.

Per-instance phase control since (Yosys alone on one unit of the small build, read_slang of the
small file list, generic cells, loads counted on the nets; not the flow, not timed):

.. csv-table::
   :header-rows: 1
   :delim: |

   unit | net | before | after
   trl_in | ``timing.evt.test`` | 55 gate loads in each module (about 660 large) | 3 gates and the stamp
   trl_in | ``timing.locked`` | 7 gates and one AND per module | 3 gates and the stamp
   trl_in | flops merged by flattened synthesis | 45 (15 single-copy bits x 3 modules) | none (``keep`` on the copies' processes)
   trl_mac | each phase bit | 28 to 36 gate inputs across trl_mac and its 8 instances | 4 or 5 gates in trl_mac; the one-hot next phase drives one flop per instance
   trl_pack | flop pins reached from ``timing.phase`` / ``timing.locked`` | 1,458 / 1,422 | 133 / 39
   trl_pack | largest nets after the phase decode | 620, 358, 165 loads | 36, then 6
   trl_ctx | read-row select nets | 10 nets of 3,510 loads, shared by the 5 banks (9,126 for 13) | 10 nets of 702 per bank
   trl_mac | ``act.valid`` | 1,545 (4 x 384 map-capture flops, 9 frame-control gates) | 9 gates; ``act.valid_next`` 4 copy flops; each copy 384
   trl_mac | phase copies under flattening | merged: one 10-bit bus of 37,630 loads | 8 copies (``keep``), 3,884 (layer 1) or 5,534 (layer 2) each
   trl_pack | D and s update enable | 1 net of 30 (28 deficit bits, 2 of s) | 4 nets of 7 (one per module), 1 of 2 (s)
   trl_ctx | ``step`` | 1 net of 75 | 3 nets: commit FSM 66, clear engine 7, access unit 2
   trl_ctx | ``stamp``, ``open``, first-lock row select | 5, 6, 24 | unchanged (below)

The last five rows: ``make -C syn loads`` (``synth -flatten -noabc``, loads as cell input pins by
``syn/net_loads.py``) on trl_mac, trl_pack and trl_ctx, main 7f61267 before, d0e3f04 after. The
update enable and the steps keep one AND per copy with this cycle's phase in 0..9 (``phase_live``:
12 to 17 gate inputs in trl_pack, 6 in trl_ctx), since a forced value is not known a cycle early.
``stamp``, ``open`` and the first-lock row select (the lock and phase bit 0 into every bank's read
row) stay decoded from this cycle's lock: each is 1 on the first locked cycle, which the unlocked
cycle before cannot tell (the locking strobe is then at the port, and no copy takes a path from
it); a copy with a lock term for that cycle would keep the same gate between ``timing.locked`` and
the loads. ``stamp`` and ``open`` have one unit each.

- ``make synth`` (SYN_BUILD=large, the default) runs **unit by unit**: each unit of ``trl_top`` as its
  own top from the same config and SDC (read_slang flattens the interface ports).
- ``make synth SYN_BUILD=small`` runs the whole small top (4 modules), every path between units
  included.

Small build, whole top (``make synth SYN_BUILD=small``, RTL of 938d569, the I2C line
conditioning of e886210; 2 h 20 min on the loaded machine, 20 min 42 s of it the flow's report,
4.7 GB peak): **811,790 cells, 110,841.1 um2**; ``syn/check_tmr.py`` PASS (363 ``trl_tmr_reg``
instances, 6,077 bits, 18,231 copy flops, 3 reset synchronizers, 4 reset voters). The flow's
report: WNS -437.3 ps at WC, on the reset tree (a voter's MAJ cell driving 1,313 loads). Data
paths (``make -C syn synth-datapath SYN_BUILD=small``, 2 min 17 s, 3.3 GB): **WNS +307.1 ps, TNS
0** at WC; the ten worst endpoints (+307.1 to +309.1 ps) are the commit FSM's step counter and
the quarantine register (``u_ctx``) from trl_fc's phase register.

The same, RTL of commit 5dcd56a, the same as 3472a6e's; 1 h 8 min Yosys, 2.1 GB, then 21 min and 4.7 GB for the flow's report, on the loaded
machine): **813,157 cells, 110,799.9 um2**; ``syn/check_tmr.py`` PASS (332 triplicated registers,
5,846 bits, 17,538 copy flops, 3 reset synchronizers, 4 reset voters). The flow's report: WNS
-253.5 ps at WC, on the reset tree (a voter's MAJ cell driving 1,219 loads). Data paths (``make -C
syn synth-datapath SYN_BUILD=small``, 3 min 18 s): **WNS +341.2 ps, TNS 0** at WC; the ten worst
endpoints (+341.2 to +358.4 ps) are the commit FSM's step counter and flags (``u_ctx.u_commit``)
from trl_fc's phase register.

Per unit, from the earlier small-top run (RTL of 4d355bf, before the register-file split, the I2C
watchdog change and the fast-command input register):

.. csv-table::
   :header-rows: 1
   :delim: |

   unit | cells | area um2
   trl_mac | 396,381 | 49,993.5
   trl_ctx | 255,783 | 37,579.7
   trl_i2c (register file, target) | 69,125 | 10,477.8
   trl_in | 55,328 | 7,758.0
   trl_fmt | 11,190 | 1,479.2
   trl_pack | 9,549 | 1,225.4
   trl_health | 6,226 | 892.0
   trl_fc, glue, reset tree | 3,122 | 491.7
   **trl_top** | **806,704** | **109,897.5 (32.8 % sequential)**

That run's WNS at WC, reset tree set aside: +307.0 ps (the scrubber's uncorrectable flags of bank
2, from the phase register); from ``fc_strobe_i`` +401.1 ps.

Large build, unit by unit (``make synth``, the previous landing's RTL: before this landing's
fast-command input register, 20-bit deficits and phase restart):

.. csv-table::
   :header-rows: 1
   :delim: |

   unit | cells | area um2 | WNS at WC | TNS
   trl_ctx | 653,453 | 95,720.0 | +268.0 ps | 0
   trl_i2c | 182,769 | 28,003.6 | +745.6 ps | 0
   trl_in | 167,801 | 23,445.4 | +548.7 ps | 0
   trl_pack | 44,840 | 6,082.4 | +1,302.9 ps | 0
   trl_fmt | 32,405 | 4,259.4 | +1,140.6 ps | 0
   trl_health | 13,763 | 1,939.5 | +1,031.5 ps | 0
   trl_fc | 1,008 | 139.7 | +1,131.8 ps | 0
   trl_mac | not run (below) | | | 

trl_mac large did not finish: the first run was killed by the kernel's OOM killer after 22 minutes
(3.7 GB, the machine's memory shared with other builds); the second was still in synthesis when
the previous landing was made. Its lanes do not depend on N, so they are the RTL of the small top's four
trl_mac modules, where no endpoint is below +594 ps; expected size about 1.19 M cells.

The unit runs time each unit's ports against the 500 ps budget of the SDC, so the paths from the
phase register into the units are cut there; the full-size top's data-path figure above is the
one that joins them.

Place and route
===============

``make pnr`` (outside CI) runs the stock OpenROAD flow from synthesis to the final report on ASAP7 for
each block of ``PNR_BLOCKS`` (``BUILD.BLOCK``, one after the other, ``NUM_CORES`` 3; ``make -C syn
pnr-synth-BUILD.BLOCK`` runs only its synthesis and the TMR check), from the same
``syn/config.mk`` and ``syn/constraints.sdc`` as ``make synth``: one 400 MHz clock (2,500 ps, 50 ps
uncertainty), 500 ps input and output delays on every port, no timing exception (the reset nets
are buffered by the flow like any other); 40 % core utilization (12 % for trl_ctx_acc and 6 % for
trl_regfile_read, whose 3,140 and 4,514 pins a 40 % die's edge cannot hold: PPL-0024),
placement density 0.60; ring RAMs
as ``fakeregfile_128x64`` macros (halo 2 um); corners WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V,
25 C); hold repaired at clock-tree synthesis to a 20 ps margin (10 ps for the rows routed before
trl_in_module's first attempt; 0 for trl_regarray, whose 7,020 array flops hold through their own
enable multiplexer at +2 ps with no clock skew in the path, where a margin buffered every one and
stopped at the repair's buffer limit, RSZ-0060; HOLD_SLACK_MARGIN: a repair
margin, since that repair works on placement parasitics and trl_pack_lane routed 1.2 ps, then
0.1 ps, short at BC without it); no repair between global and detailed routing
(SKIP_INCREMENTAL_REPAIR, after DRT-9419 on a far-missed clock). ``syn/corners.tcl`` then reads the extracted parasitics for setup WNS, TNS and
hold WNS per corner, and ``syn/pnr_report.py`` writes the table below; it fails on a missing report
or section, an unparsed line, a negative slack, a DRC violation or a net the detailed router did
not take.

Blocks follow the requirements' rule: each block whole or, past about 40,000 cells, at reduced
sizes or unit by unit, from the one config and SDC. The whole top (813 k cells small) and trl_mac,
trl_ctx, trl_i2c and trl_in (and trl_pack and trl_fmt large) are past that size, so they are taken
unit by unit: a submodule as its own top with the parameters of its instances in trl_top, set per
block in ``syn/config.mk`` from the package constants (``VERILOG_TOP_PARAMS``). Two blocks name a
module with other parameters than its defaults: ``trl_ctx_scrub_staging`` (trl_ctx_scrub with
KEEP_RAW 1, the staging bank's scrubber) and ``trl_regfile_cal`` (trl_regfile_field as one
calibration field: 20 bits, reset gain 512, pedestal 0). No block is taken at a reduced size.
trl_mac_l2 (one module's layer 2, 57 k cells) is past the size too, but it has no parameter and no
submodule other than the combinational neuron output stage, so a smaller form would need a switch
in the product: it is taken whole, in one attempt. Blocks over 5,000 cells run one at a time under
a machine-wide lock. Power is the flow's ``report_power`` at its default activity (no activity file:
OpenSTA's default input activity propagated through the logic, clock tree included); energy per
module and crossing is the total at WC times 25 ns over the modules the block serves (one for a
module's instance: trl_in_module, trl_mac_l1, trl_mac_l2, a bank's trl_regarray and trl_ctx_scrub;
none for trl_regfile_cal, one of 48 fields per module).

.. csv-table::
   :header-rows: 1
   :delim: |

   block (build) | size taken | cells | area um2 | util | WNS WC ps | TNS WC ps | WNS BC ps | TNS BC ps | hold WNS ps | DRC | routed | power WC mW | power BC mW | pJ per module and crossing, WC (modules) | commit | make target
   trl_fc (small) | whole | 1,315 | 171.1 | 43.5 % | +1107.2 | 0.0 | +1293.3 | 0.0 | +18.2 | 0 | yes | 0.146 | 0.230 | 0.91 (4) | 3472a6e | ``make pnr PNR_BLOCKS=small.trl_fc``
   trl_i2c_target (small) | unit of trl_i2c | 2,762 | 354.1 | 42.3 % | +1462.2 | 0.0 | +1731.4 | 0.0 | +18.8 | 0 | yes | 0.272 | 0.427 | 1.70 (4) | e886210 | ``make pnr PNR_BLOCKS=small.trl_i2c_target``
   trl_ctx_clear (small) | unit of trl_ctx | 626 | 75.2 | 42.6 % | +1035.6 | 0.0 | +1264.6 | 0.0 | +8.5 | 0 | yes | 0.060 | 0.094 | 0.37 (4) | 3472a6e | ``make pnr PNR_BLOCKS=small.trl_ctx_clear``
   trl_pack_lane (small) | unit of trl_pack | 3,634 | 358.4 | 43.5 % | +1306.7 | 0.0 | +1672.2 | 0.0 | +12.2 | 0 | yes | 0.479 | 0.756 | 2.99 (4) | 1b446e5 | ``make pnr PNR_BLOCKS=small.trl_pack_lane``
   trl_health (small) | whole | 6,470 | 910.6 | 41.2 % | +882.3 | 0.0 | +1189.7 | 0.0 | +33.3 | 0 | yes | 0.790 | 1.250 | 4.94 (4) | 3472a6e | ``make pnr PNR_BLOCKS=small.trl_health``
   trl_ctx_commit (small) | unit of trl_ctx | 8,762 | 1,215.7 | 41.9 % | +609.7 | 0.0 | +1081.0 | 0.0 | +9.8 | 0 | yes | 2.290 | 3.910 | 14.31 (4) | 5dcd56a | ``make pnr PNR_BLOCKS=small.trl_ctx_commit``
   trl_pack (small) | whole | 12,797 | 1,669.6 | 43.5 % | +1102.7 | 0.0 | +1544.0 | 0.0 | +6.7 | 0 | yes | 2.940 | 4.700 | 18.38 (4) | 5dcd56a | ``make pnr PNR_BLOCKS=small.trl_pack``
   trl_fmt (small) | whole | 13,337 | 1,649.1 | 44.5 % | +1115.0 | 0.0 | +1581.9 | 0.0 | +7.4 | 0 | yes | 2.210 | 3.560 | 13.81 (4) | 5dcd56a | ``make pnr PNR_BLOCKS=small.trl_fmt``
   trl_regfile_cal (small) | unit of trl_i2c | 373 | 46.6 | 45.7 % | +1529.3 | 0.0 | +1758.0 | 0.0 | +24.0 | 0 | yes | 0.044 | 0.069 | - | eddc6cd | ``make pnr PNR_BLOCKS=small.trl_regfile_cal``
   trl_ctx_scrub (small) | unit of trl_ctx | 4,857 | 745.1 | 48.4 % | +894.1 | 0.0 | +1194.4 | 0.0 | +38.2 | 0 | yes | 0.977 | 1.590 | 24.43 (1) | 5e6860c | ``make pnr PNR_BLOCKS=small.trl_ctx_scrub``
   trl_ctx_scrub_staging (small) | unit of trl_ctx | 5,282 | 783.0 | 48.8 % | +878.0 | 0.0 | +1188.8 | 0.0 | +30.1 | 0 | yes | 0.967 | 1.570 | 6.04 (4) | 5e6860c | ``make pnr PNR_BLOCKS=small.trl_ctx_scrub_staging``
   trl_mac_l1 (small) | unit of trl_mac | 44,259 | 5,500.1 | 41.7 % | +541.1 | 0.0 | +1308.8 | 0.0 | +1.7 | 0 | yes | 12.200 | 19.800 | 305.00 (1) | c3c550b | ``make pnr PNR_BLOCKS=small.trl_mac_l1``
   trl_ctx_acc (small) | unit of trl_ctx | 9,492 | 921.0 | 16.5 % | +952.8 | 0.0 | +1229.1 | 0.0 | +19.8 | 0 | yes | 0.331 | 0.509 | 2.07 (4) | 865e29a | ``make pnr PNR_BLOCKS=small.trl_ctx_acc``
   trl_in_module (small), second attempt | unit of trl_in | 17,162 | 2,204.1 | 44.9 % | +756.5 | 0.0 | +1485.8 | 0.0 | +7.7 | 0 | yes | 13.400 | 20.900 | 335.00 (1) | e4ca495 | ``make pnr PNR_BLOCKS=small.trl_in_module``
   trl_regfile_read (small), second attempt | unit of trl_i2c | 13,116 | 1,141.7 | 9.0 % | +1228.0 | 0.0 | +1673.5 | 0.0 | +19.3 | 0 | yes | 0.621 | 0.969 | 3.88 (4) | f42bdfd | ``make pnr PNR_BLOCKS=small.trl_regfile_read``
   trl_in_module (small), first attempt: **hold miss** | unit of trl_in | 16,823 | 2,186.8 | 44.0 % | +668.3 | 0.0 | +1488.4 | 0.0 | **-2.9** (BC; TNS -10.0) | 0 | yes | 12.800 | 19.800 | 320.00 (1) | 5e6860c | ``make pnr PNR_BLOCKS=small.trl_in_module``

Which rows cover which unit of trl_top (size taken, instances small / large); the logic in no row,
with its size in the whole small top's synthesis (Synthesis: ``make synth SYN_BUILD=small``, RTL
of 5dcd56a):

.. csv-table::
   :header-rows: 1
   :delim: |

   unit | rows | logic in no row
   trl_fc | trl_fc (whole) | none
   trl_in | trl_in_module (4 / 12) | the shared phase control and the frame stamp
   trl_mac | trl_mac_l1, trl_mac_l2 (4 / 12 each) | the triplicated frame control and the hand-over to trl_fmt
   trl_fmt | trl_fmt (whole) | none
   trl_pack | trl_pack (whole); trl_pack_lane (1 / 1) | none
   trl_ctx | trl_ctx_clear, trl_ctx_commit with trl_ctx_check, trl_ctx_acc (1 / 1 each); trl_regarray, one bank (5 / 13); trl_ctx_scrub (4 / 12); trl_ctx_scrub_staging (1 / 1) | trl_ctx's own logic, 35,395 cells (the clear engine's logic flattened into it): the SECDED decoders (18 per bank, 90 / 234, 226 cells each as their own top), the decode registers, the bank write ports, the view multiplexers, row tags and module state
   trl_i2c | trl_i2c_target (1 / 1); register file: trl_regfile_read (1 / 1), trl_regfile_cal (192 / 576) | the register file's own logic and its 28 / 44 other fields (the same module at other widths), 9,538 cells: address decode and refusals, pending write, ERR_CODE, context reads
   trl_health | trl_health (whole) | none
   trl_top | none | the reset synchronizers and voters and the joins between units, in trl_top's own 2,543 cells, into which that synthesis flattened trl_fc and the own logic of trl_in, trl_mac and trl_i2c

trl_secded_dec has no clock port, and the stock flow's clock-tree and later steps are untried on
such a block, so it is not a row. Rows of 3472a6e and 5dcd56a are of the same RTL; this landing's
later fixes changed trl_ctx_clear, trl_ctx_commit and trl_health (and trl_in, the register file),
so those three rows are of the RTL before them. The hold margin: the run with margin 0 on
trl_pack_lane gave hold -0.1 ps at BC, on ``send_valid_q`` through one gate into the
``lane_sof_o`` and ``lane_data_o`` output flops of the same clock leaf, where the clock tree's
repair had seen +1.35 ps and added no buffer. Each row: ``make pnr PNR_BLOCKS=...`` as named, then
``python3 syn/pnr_report.py build/pnr BLOCKS`` for the table.

Blocks not yet routed, the flow's synthesis and the TMR check only (``make -C syn
pnr-synth-small.BLOCK``, NUM_CORES 2, one at a time, RTL of 608aab8; trl_mac_l1 from the queue's
first attempt, ``make -C syn pnr-small.trl_mac_l1``, e39f618):

.. csv-table::
   :header-rows: 1
   :delim: |

   block (small) | cells | area um2 | TMR check | synthesis wall time
   trl_ctx_acc | 5,743 | 672.8 | PASS: 3 registers, 79 bits | 1 min 33 s
   trl_regfile_read | 7,164 | 759.0 | skipped: no triplicated register in its RTL | 1 min 7 s
   trl_regarray | 37,517 | 5,495.1 | skipped: no triplicated register in its RTL | 1 min 27 s
   trl_mac_l2 | 57,174 | 7,215.0 | skipped: no triplicated register in its RTL | 5 min 16 s

Peak memory of each synthesis 0.3 to 0.4 GB (trl_in_module 14,173 cells there, of the RTL before
its per-module phase control). The queue's first attempt of trl_mac_l1 stopped at that TMR check, which fails a block with
no triplicated register unless ``syn/Makefile`` lists it (TMR_FREE); the datapath blocks
trl_mac_l1, trl_mac_l2, trl_regarray and trl_regfile_read are now listed. Run times at NUM_CORES 5 beside the other work: trl_ctx_commit 27
min, trl_pack 39 min, trl_fmt 29 min (5.0 GB peak), trl_mac_l1 2 h 21 min (detailed routing 1 h
37 min, 13.5 GB: 10,734 violations after its first pass, 0 after the eighth), trl_in_module 41
min, trl_regfile_cal 5 min, trl_ctx_scrub 13 min, trl_ctx_scrub_staging 14 min; at NUM_CORES 6
on the loaded machine: trl_ctx_acc 1 h 4 min (6.1 GB; detailed routing 37 min on its 12 % die),
trl_in_module's second attempt 1 h 19 min (6.4 GB); trl_regfile_read's second attempt 1 h 38 min
(its first failed at pin placement, PPL-0024, at 12 %; placed at 6 % its core is 9.0 % used).
trl_regarray's second attempt (e4ca495) reached detailed routing (1,744 violations after half of
its first pass, 11.2 GB) and was stopped there, the machine out of memory beside the other
builds; its RTL, config and SDC are unchanged since, so it was resumed from its global route
(``5_1_grt``): at this landing it was in detailed routing's first repair pass (8,908 violations
after the first pass, 13.6 GB), not finished, so it has no row.

trl_in_module's first attempt misses hold by 2.9 ps at BC (two endpoints, TNS -10.0 ps): the read
beat, now a flop of the module (``rd_beat_q``), drives the ring RAM macro's read address through
the three hold buffers the clock-tree step added to a 10 ps margin; against the macro's 50 ps
hold time and its later clock the routed wires leave -2.9 ps. The flow's repair margin is now 20
ps (``HOLD_SLACK_MARGIN``, a repair margin, not a constraint). The second attempt (RTL of
e4ca495, with the per-module lock and TEST select) routes clean: hold +7.7 ps, setup +756.5 ps at
WC. Rows before that change were routed with the 10 ps margin. Not run (README, Known issues): floorplan to
final report of the blocks above. Not attempted: the whole top, the large trl_pack and trl_fmt.

Netlist tests
=============

``make gls`` (outside CI, after ``make pnr``): ``dv/gls/tb_netlist.sv`` in Icarus 13 on a
routed block (``GLS_BLOCK=BUILD.MODULE``, default ``small.trl_fc``) with the platform's RVT cell models,
every flop unknown at the start, the other inputs random with a few bits changing per cycle
(trl_i2c_target: I2C transfers to its strap address and a register-bus responder instead).
``gls-xstart``: after eight reset cycles every output is known in every cycle and every copy flop
of the triplicated registers is known; trl_fmt's ``desc.desc`` only while ``desc.valid`` is high
(the descriptor payload has no reset and loads with a valid descriptor). ``gls-upset``: each copy
flop in turn takes a one-cycle upset on one of two instances; the outputs must equal the other
instance's in every cycle and the mismatch output must rise within the 23 cycles after each flip.
``gls-port``: the small top bench (Verilator) with
``trl_fc`` as its routed netlist inside the RTL top, ``smoke`` seed 1, every lane frame against the
model; trl_fc is seen only through its ports (the bench's trl_fc backdoors are compiled out by
TB_FC_NETLIST, and that build refuses every other test).

The upset. Every flop of these netlists is ``DFFHQx4``, whose state is the output of a UDP that
Icarus cannot write; its ``delayed_D`` and ``delayed_CLK`` are the pin nets themselves (a force on
one cell's ``delayed_D`` moved the D of every flop on that net). So the bench forces the copy's own
D net to its inverse from 0.1 ns before a rising edge to 0.1 ns after: the cell captures the wrong
value, holds it for one cycle and reloads from the voter at the next edge by the design's logic.
``gen_dut.py`` fails unless that net has only its driver and that pin. A force on Q for one cycle
(the bench before) leaves the UDP's state alone; as ``DFFHQx4``'s next state is D alone it showed
the same at the outputs, but it is not an upset of the cell. On the blocks with a mismatch output
each flip gives exactly one mismatch cycle (trl_fmt: 102 flips, 102 cycles).

.. csv-table::
   :header-rows: 1
   :delim: |

   run | block | result | figures
   ``make gls-xstart`` | trl_fc (small), netlist of 3472a6e | pass | 183 copy flops known after reset, outputs known for 6,256 cycles (changed in 6,252), seed 1
   ``make gls-upset`` | the same | pass | 183 one-cycle upsets: outputs unchanged, one mismatch cycle each (183)
   ``make gls-xstart GLS_BLOCK=small.trl_i2c_target`` | trl_i2c_target (small), netlist of e886210 (START/STOP window 48 cycles), bench of 1a4ff3e | pass | 300 copy flops known after reset, outputs known for 53,585 cycles (changed in 821), seed 1; the pins carry I2C transfers to the strap address (START, repeated START and STOP with SCL high 128 cycles after the SDA edge) and the bench answers the register bus: 7 transfers, 9 words written, 1 refused (NACK at byte 3), 4 read, 2 cut words (PARTIAL_STOP, PARTIAL_RSTART), 1 to another address (NACK), each ACK, register-bus request, read word and error report as expected; vvp 19.4 s, 26 MB. On the netlist of b3f326e (the same line conditioning with a 64-cycle window), scratch copies of the bench: with SCL held high 28 or 67 cycles after a START's SDA edge no START is taken (address NACKed), at 68 it is; not repeated on e886210
   ``make gls-upset GLS_BLOCK=small.trl_i2c_target`` | the same | pass | 300 one-cycle upsets, 151 cycles apart while the transfers run: outputs unchanged, one mismatch cycle each (300); outputs changed in 821 of 53,585 cycles (the random-pin bench: 19 on the netlist of b3f326e, 6 on that of 3472a6e); vvp 18.9 s, 26 MB; on the netlist of b3f326e (64-cycle window) seeds 2 and 3 passed too (``vvp +SEED=`` on the same build) and a scratch copy flipping two copies of each bit failed from flip 2, not repeated on e886210. Not run with this bench: ``gls-top-xstart``, ``gls-top-upset``
   ``make gls-xstart GLS_BLOCK=small.trl_ctx_clear`` | trl_ctx_clear (small), netlist of 3472a6e | pass | 81 copy flops known, outputs known for 3,910 cycles (changed in 727), seed 1
   ``make gls-upset GLS_BLOCK=small.trl_ctx_clear`` | the same | pass | 81 upsets (every copy of the clear engine's registers): outputs unchanged, one mismatch cycle each
   ``make gls-xstart GLS_BLOCK=small.trl_health`` | trl_health (small), netlist of 3472a6e (before the mismatch-report alignment) | pass | 1,008 copy flops known, outputs known for 25,231 cycles (changed in 9,044), seed 1; 59 s, 56 MB
   ``make gls-upset GLS_BLOCK=small.trl_health`` | the same | pass, weak | 1,008 upsets, one at a time: the two instances' outputs equal in 23,208 cycles (changed in 8,330) but for the flipped one's own ERR_STATUS.VOTER and ``alarm_o`` (3 cycles, the reference's bit clear); no mismatch output, so no flip's report is required, and the random ``health.rd_addr`` seldom reads a counter; 86 s, 56 MB
   ``make gls-xstart GLS_BLOCK=small.trl_pack_lane`` | trl_pack_lane (small), netlist of 1b446e5 | pass | no triplicated state; outputs known for 2,047 cycles (changed in 315), seed 1; 6 s, 30 MB
   ``make gls-upset GLS_BLOCK=small.trl_pack_lane`` | the same | fails, as written | no copy flop to flip (the run says so)
   ``make gls-port`` | trl_fc (small), netlist of 3472a6e, in the small top | pass | ``smoke`` seed 1: 231 lane frames against the model, 0 mismatches; bench build 783 s (Verilator, -j 2), run 0.6 s; not rerun with this bench
   ``make gls-xstart GLS_BLOCK=small.trl_ctx_commit`` | trl_ctx_commit (small), netlist of 5dcd56a (before this landing's busy-rule fix) | pass | 312 copy flops known, outputs known for 9,223 cycles (changed in 6,937), seed 1; 160 s, 78 MB
   ``make gls-upset GLS_BLOCK=small.trl_ctx_commit`` | the same | pass | 312 upsets, one at a time: outputs unchanged, one mismatch cycle each; 103 s, 78 MB
   ``make gls-xstart GLS_BLOCK=small.trl_pack`` | trl_pack (small), netlist of 5dcd56a | pass, weak | 99 copy flops known, outputs known for 4,324 cycles, but changed in 3 only (random descriptors seldom make a frame), seed 1; 60 s, 97 MB
   ``make gls-upset GLS_BLOCK=small.trl_pack`` | the same | pass, weak | 99 upsets: outputs unchanged, one mismatch cycle each; outputs changed in 1 of 2,301 cycles; 52 s, 97 MB
   ``make gls-xstart GLS_BLOCK=small.trl_fmt`` | trl_fmt (small), netlist of 5dcd56a | pass | 102 copy flops known, outputs known for 4,393 cycles (changed in 2,448), ``desc.desc`` while ``desc.valid``, seed 1; 93 s, 99 MB; seeds 2 and 3 pass too (``vvp +SEED=`` on the same build); before that exception it failed as the upset run did (below)
   ``make gls-upset GLS_BLOCK=small.trl_fmt`` | the same | pass | 102 upsets: outputs unchanged, one mismatch cycle each, 2,370 cycles (changed in 1,379); 38 s, 99 MB; seeds 2 and 3 pass too
   ``make gls-xstart GLS_BLOCK=small.trl_ctx_acc`` | trl_ctx_acc (small), netlist of 865e29a, bench of 7f61267 | pass | 237 copy flops known, outputs known for 7,498 cycles (changed in 594), seed 1; vvp 284 s, 69 MB
   ``make gls-upset GLS_BLOCK=small.trl_ctx_acc`` | the same | pass | 237 upsets, one at a time: outputs unchanged, one mismatch cycle each (237), 5,475 cycles (changed in 446); vvp 225 s, 69 MB
   ``make gls-xstart GLS_BLOCK=small.trl_in_module`` | trl_in_module (small), netlist of e4ca495, bench of 7f61267 | fails | 81 copy flops known after reset, but ``act_o`` unknown from cycle 800 of 3,910 (the first 10 reported); the bench drives the module's phase-control inputs (write and read slots and beats) at random, not in trl_in's order, so a read can meet a ring word never written; that cause is not confirmed, and no protocol stimulus for this block exists; ``gls-upset`` not run
   ``make gls-top-xstart`` | whole small top, ``make synth SYN_BUILD=small`` of 938d569 (811,790 cells), bench of ecff84b | **fails** | ``alarm_o`` unknown on cycles 17 to 24 after reset (then 1: ERR_STATUS.FRAME from the random inputs' missing beats); the rest known for 5,690 cycles (changed in 1,443), the ORBIT_LEN write acknowledged, module 0's header in 305 lane frames, back to BC 0 in 46, seed 1; iverilog 112 s, 8.5 GB; vvp 2,183 s, 3.0 GB. Cause, from a scratch copy of the bench printing trl_health's inputs and the packer's voters for 120 cycles: the triplicated ``u_spare``, ``u_wanting``, ``u_share`` and ``u_win`` of ``trl_pack_alloc`` load unknown values on cycles 9 to 49 (their inputs come from the packet descriptors, which have no reset), so ``mismatch_pack``, and from it ERR_STATUS.VOTER, are unknown (VOTER stays unknown through the run; ``mismatch_ctx`` is unknown on cycle 7); the copies would agree in silicon, but the run fails its check, and no RTL change is made for it (README, Known issues)
   ``make gls-top-upset`` | the same | not run | its record is the X-start run's, which failed
   ``make gls-top-xstart`` | whole small top, ``make synth SYN_BUILD=small`` of 5dcd56a (813,157 cells) | pass | 17,538 copy flops known after reset; ``lane_data_o``, ``lane_sof_o``, ``i2c_sda_oe_o`` and ``alarm_o`` known for 5,398 cycles (changed in 1,357), seed 1; the ORBIT_LEN write acknowledged in all 7 bytes; module 0's header in 278 lane frames, back to BC 0 in 42; iverilog 132 s, 8.6 GB; vvp 2,526 s, 3.0 GB
   ``make gls-top-upset`` | the same as the row above (bench of 200c17b, its X-start record) | pass | 24 one-cycle upsets (5 command, 4 each of state, ORBIT_LEN, BCR_VALUE, TRAIN_LEN, 3 CTRL): outputs equal the record in all 5,398 cycles; negative control, two copies of ORBIT_LEN bit 0: outputs differ from the record in 8 of 400 cycles (first at 5,291 ns), so the stimulus uses that register; vvp 2,668 s, 3.0 GB. Read from the record (not a check): module 0's header BC counts 0..7 between BCRs before the ORBIT_LEN write and 0..5 after it, each BCR sets 0, 16 training frames follow each LINK_RESET
   ``make gls-top-port`` | the same | not run | Verilator build stopped after 14 minutes in verilator_bin at 8.1 GB, to leave memory for the upset run; not retried (the place-and-route queue held the heavy lock)
   ``make gls-top-port GLS_TOP_PORT_SRC='-f rtl/trl_small.f' GLS_TOP_PORT_DIR=...`` | none: the same bench on the RTL | pass | 15,185 frames, 0 mismatches, 261 with latents (module 0 from its SWAP at aligned crossing 14,914), 8 writes placed; build 226 s, run 12 s; on 3d97eac (the train-voter tests now left out of this bench, which had stopped elaborating with them): pass, the same figures, build 203 s, run 12 s

Whole small top (``GLS_TOP_NETLIST=`` the ``1_2_yosys.v`` of ``make synth SYN_BUILD=small``): one
instance in Icarus, through its ports only: the first strobe out of reset locks it, then a strobe
every crossing (BCR on crossing 4 of every 8, LINK_RESET on crossing 10 of every 29, IDLE
otherwise), random module inputs, and ORBIT_LEN = 6 written through the I2C pins (one word,
START to STOP; SCL at 68 cycles a bit, the target's limits rather than Fast-mode Plus; byte 3 ends
on phase 9, so its request falls on phase 4 or 5). Then 24 copy flops take one-cycle upsets, 23
cycles apart: 5 of the commit FSM's command, 4 each of its state, ORBIT_LEN, BCR_VALUE and
TRAIN_LEN, the 3 of CTRL, evenly over copies and bits; last, the negative control, two copies of
ORBIT_LEN bit 0, and 400 cycles after it; the I2C word waits 128 cycles after reset, and SCL stays
high 128 cycles after each START and STOP edge. ``gls-top-xstart``: as ``gls-xstart``, its outputs
recorded; ``gls-top-upset``: the outputs against that record (same seed and stimulus) in every
cycle up to the control, and the control must change an output, else the run fails (the stimulus
would not use the register). The top has no mismatch port, so no flip's report is checked.
In use during the flips: BCR_VALUE (each BCR loads BC from it), ORBIT_LEN (BC counts 0..5
between BCRs) and TRAIN_LEN (16 training frames after each LINK_RESET), all in module 0's lane
header or the training words. Not in use: CTRL (REPORT_CORRECTED shows only in a corrected
frame, which nothing at the ports makes) and the commit FSM (IDLE throughout: a STAGE needs a
CTX_CMD write, 4,450 cycles of I2C at 0.47 s a cycle); their flips show only that one copy
does not reach the outputs.
``gls-top-port``: the small top bench (Verilator) on the netlist, ``smoke`` seed 1 with
module 0 staged and committed through the I2C pins (a sparse image: one layer-1 tap, one layer-2
weight, a bias and SHIFT_L2; 53 bytes), every lane frame against the model; each write reaches
the model on the cycle the pins place it (130 cycles after the SCL rise of the word's last bit,
every write held to phases 3..6), its ACK against the model's answer; no register read. A block
without a mismatch output (trl_health) is judged on its outputs only (the flipped instance may
show its own upset in ERR_STATUS.VOTER and ``alarm_o``), and a block with no
triplicated state fails ``gls-upset``, each run saying so; ``GLS_PNR`` names another tree's
``make pnr`` results.

Each check was seen to fail on a scratch copy of the bench: with the copies' resets never applied
``gls-xstart`` fails (copy flops and outputs unknown); with the Q forces of the bench before never
released ``gls-upset`` failed (outputs differ once two copies of a bit are forced; on trl_health
from flip 105 on; with one instance against a recorded run, on trl_fc from flip 19 on); with two
copies of each bit upset as above, ``gls-upset`` on trl_fmt fails from flip 1 on. ``gls-top-upset``
carries its own negative control (above). trl_fmt's failure before this change was the bench's:
``desc.desc`` is unknown from reset until the first ``lat.valid`` (seed 1: the first two checked
cycles; seed 2: at least ten) while ``desc.valid`` is low, in the X-start run as in the upset run
of the present netlist; the earlier X-start pass was not reproduced.
The whole-top smoke with its context load fails on a scratch copy of
the RTL whose neuron rounding is dropped (``trl_mac_requant``: aligned crossing 14,928, latent 0
expected 2, seen 1), which the earlier quarantined-only smoke could not see. ``gls-port`` was not
run against a planted netlist fault.

The platform's own ``fakeregfile_128x64.v`` has pins unlike its Liberty and LEF views and ORs
writes into memory; the netlist tests use ``dv/gls/fakeregfile_128x64.v``, whose read timing
follows the RTL wrapper.
