=============
Design review
=============

One round on the requirements and the architecture, by reviewers outside the design. Each
finding was fixed in the architecture before design work; this table carries it forward with the
project's own tests. Test names are ``<build>/<test>`` of ``dv/tb/tests.txt`` (run by
``make test``), ``unit_pack`` is the trl_pack unit bench (``dv/unit``), ``model-test`` the
reference model's self-test. "Not yet built" names the feature that will carry the test.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - failing case
     - sev.
     - fix
     - test or run that covers it
   * - 1
     - Packer fairness: a one-bit "owed" flag with rotation lets the spread of extra bits between
       saturated modules reach about 2,058 bits over 4,096 crossings (limit 100).
     - serious
     - Level bit A per module, A = 0 served first, rotation breaks ties. Replaced after the
       second review (case S3 below) by a deficit per module against its fair share of each
       partial round (Packets and lane frame, Packer, steps 4 and 5).
     - ``large/fairness`` (all saturated; all saturated with one quarantined; modules 0 and 1
       full with the rest at 40 %; module 0 full with the rest at 40 %, guarantee never cut),
       ``unit_pack`` (random quarantine subsets, N = 12, 4, 3), ``model-test``
   * - 2
     - Register writes land mid-frame and tear it; an ALIGN_DELAY change skips or repeats an
       arrival unseen.
     - serious
     - Writes commit at the end of phase 9 and are in force by aligned crossing; ALIGN_DELAY
       only while the module is quarantined (ALIGN_ACTIVE otherwise).
     - ``small/config``, ``large/config`` (random writes under traffic placed on their crossing
       by the model); ``small/regs`` (ALIGN_DELAY to an active module refused with its code);
       ``small/i2c_config`` (the same through the I2C pins: writes under traffic, ALIGN_DELAY to
       an active module NACKed with ALIGN_ACTIVE)
   * - 3
     - CLEAR while frames still read the bank (staging after COPY, module right after
       QUARANTINE).
     - serious
     - RETURN until the last staging-select frame leaves S4; module CLEAR waits for its
       unquarantined frames.
     - ``small/ctx_clear_offset`` (CLEAR issued at every crossing offset after QUARANTINE and
       after COPY, every frame against the model), ``small/ctx_clear_scrub``; the bound
       checker ``trl_ctx_checker`` (bank zero when CLEAR_DONE rises, not before the tenth row)
   * - 4
     - Reset: unreset banks streamed through the decoders raise hundreds of events; from X the
       counters and ``alarm_o`` stay X.
     - serious
     - Banks cleared after reset; error capture and counters masked until the clear is done.
     - ``small/reset``, ``large/reset`` (random initial state, resets under traffic; after the
       last reset every counter equals the model's count from zero and ``alarm_o`` equals
       ERR_STATUS); ``alarm_o`` is not checked in the cycles right after reset; the netlist
       X-start runs (``make gls-xstart``, ``make gls-top-xstart``) on the routed ``trl_fc``,
       ``trl_i2c_target``, ``trl_ctx_clear``, ``trl_health``, ``trl_pack_lane``, ``trl_ctx_commit``,
       ``trl_pack`` and ``trl_fmt`` and on the synthesized
       small top (every output known from reset on, 5,398 cycles through the ports: lock, BCR,
       LINK_RESET, an I2C write); ``small/ctx_reset``, ``large/ctx_reset``
       (reset with live modules, banks, commits and counters, then every counter zero)
   * - 5
     - A swap releases an auto-quarantined module, then its last old-select frame re-quarantines
       it.
     - serious
     - An uncorrectable word quarantines its module only when it is in the bank the module's
       newest frames select (Context store operations, Scrub and upsets).
     - ``small/ctx_requar`` (double-bit upset, automatic quarantine, stage and commit with no
       clear: the module resumes at the swap, frames against the model)
   * - 6
     - ``ctx_quarantine`` after ``ctx_commit`` is undone by the swap.
     - minor
     - QUARANTINE of the target in CHECKING or ARMED aborts the commit with a code.
     - ``small/ctx_abort_quar`` (ABORT_QUAR in CTX_STATUS.RESULT and ERR_CODE)
   * - 7
     - Partial word then repeated START is dropped silently.
     - minor
     - Partial-word codes at STOP and at repeated START.
     - ``small/i2c_partial`` (two bytes then repeated START, then STOP; 1..3 bytes after a
       whole word: PARTIAL_RSTART / PARTIAL_STOP with the word's address, nothing written);
       ``unit_i2c``; ``trl_i2c_checker`` (a_partial_report)
   * - 8
     - A watchdog on every state trips in LOADING or ARMED.
     - minor
     - Watchdogs on hardware-paced states only, ARMED bounded by the orbit length.
     - ``small/ctx_wdog`` (ARMED held beyond ORBIT_LEN + 16 by BCRs trips with WATCHDOG),
       ``small/ctx_wdog_force`` (two copies of the commit state forced: trip and recovery with
       its code), ``small/ctx_ops`` (a pause before the commit succeeds)
   * - 9
     - A new image with fewer latents frees link share, so other modules' grants change across
       the swap.
     - minor
     - The swap itself changes no bit; with equal packet lengths the frames are identical.
     - ``small/ctx_swap_same``, ``large/ctx_swap_same`` (identical image under saturated
       traffic, every frame bit-identical to the run without the commit),
       ``small/ctx_swap_new``, ``large/ctx_swap_new`` (new image against the model)
   * - 10
     - Rounding add in a signed 20-bit accumulator wraps: a latent of 63 comes out 0.
     - minor
     - ReLU first, then round and shift unsigned.
     - ``small/worstcase``, ``large/worstcase`` (weights 31, activations 255, bias 16,383,
       SHIFT_L2 12 and 13), ``model-test``
   * - 11
     - A zero-hold I2C controller fakes START or STOP; a 50 ns spike passes a 20-sample filter.
     - minor
     - 24-sample filter (60 ns), filtered SDA 4 cycles behind SCL; an SDA edge with SCL high is
       START or STOP only after 48 cycles of SCL high (L2).
     - ``small/i2c_spikes`` (zero-hold controller, 50 ns spikes on both lines under a
       configuration and traffic run, every frame against the model); ``unit_i2c`` (controller
       at the Fast-mode Plus limits, zero hold, spikes)
   * - 12
     - Fairness over modules with L > G cannot hold between n = 12 and n = 5.
     - minor
     - "Continuously overloaded" = truncated in every crossing of the window.
     - ``large/fairness`` measures over modules truncated in every crossing
   * - 13
     - The accuracy target depends on the weights.
     - note
     - Weights and shifts from a fixed, documented generator rule.
     - ``large/accuracy`` prints its rule, its figure and every miss

Second review
=============

A second reading of the plan against the requirements; nothing was run by the reviewers. Each
case was worked through and fixed in the design or the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - failing case
     - sev.
     - fix
     - test or run that covers it
   * - S1
     - Synthesis merges the three copies of a voted register (equal clock, reset and D), so
       the voter becomes a wire and no triplication is left in the netlist.
     - serious
     - Keep attributes on every copy and voter, kept hierarchy on ``trl_tmr_reg``, the
       reset voter and synchronizer, and a reset per copy (S2), so the copies' inputs differ.
     - ``syn/check_tmr.py`` in ``make synth`` fails unless every triplicated register keeps
       three flops per bit (checked on a synthesis of the reset tree and ``trl_fc`` with the
       flow's script; the full-size run is not done); ``make gls-upset``: every copy flop of
       the routed ``trl_fc`` (183), ``trl_i2c_target`` (270), ``trl_ctx_clear`` (81) and
       ``trl_health`` (1,008, no mismatch output: outputs only) forced to its inverse for a cycle,
       outputs equal an unflipped twin and a mismatch after each; ``make gls-top-upset``: 24 copy
       flops of the configuration and commit-FSM registers of the synthesized small top, outputs
       equal a recorded run (weak: the idle stimulus never uses those registers, and the run
       passes with the forces never released)
   * - S2
     - One upset in the single reset synchronizer resets all three copies of every register.
     - serious
     - Three synchronizers, and one 2-of-3 voter per copy; the single-copy datapath has a
       fourth voter.
     - ``small/reset_upset``, ``large/reset_upset`` (synchronizer flops and copy voters upset
       under traffic: frames, configuration and module state unchanged)
   * - S3
     - The one-bit level starves a module that is in every partial round while others re-enter
       it with A = 0 (one partial quantum in 4,096 crossings, about 12,000 bits behind).
     - serious
     - A deficit per module against its fair share of each partial round (Packer, steps 4 and
       5); fairness is also measured as the spread of each module's deviation from its fair
       share.
     - ``large/fairness_share`` (the case's load and the fairness loads, both figures),
       ``unit_pack``, ``model-test``
   * - S4
     - Staging keeps the last image and its CRC after RETURN, so STAGE 5 then COMMIT 5 without
       a load commits module 3's cleared weights.
     - serious
     - STAGE and the end of RETURN zero staging; STAGE clears STAGE_CRC and CRC_WRITTEN, and
       the check fails with CHECK_CRC until STAGE_CRC is written.
     - ``small/ctx_stage_keep``, ``large/ctx_stage_keep``
   * - S5
     - An ABORT accepted while ARMED is applied after a SWAP at the next orbit boundary; an
       ALIGN_DELAY accepted while quarantined lands after the release.
     - serious
     - An accepted ABORT or QUARANTINE of the target blocks SWAP from its acceptance;
       ALIGN_DELAY[m] refused while a commit to m is in CHECKING or ARMED, and in the cycle
       after a COMMIT m is delivered.
     - ``small/ctx_abort_armed``, ``large/ctx_abort_armed``; on the boundary step's own cycle
       ``small/ctx_abort_step``, ``large/ctx_abort_step``

Deficit-rule review
===================

A model of the Packer section by a reviewer outside the design, each case reproduced in a second
model of the rule.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - failing case
     - sev.
     - fix
     - test or run that covers it
   * - D1
     - RESYNC cleared the deficits and restarted the rotation, so the fairness spread failed in
       windows with RESYNCs (large, all 12 at n = 12, RESYNC every 255 crossings: 102 bits
       against 100; every 3: 8,196; small, all full, every 227: 108).
     - serious
     - RESYNC on crossing k makes s = 0 before crossing k is allocated and keeps every D_m
       (Packer, step 6; Fast commands).
     - ``large/fairness_resync`` seed 101 (all 12 at n = 12 with RESYNC every 255, 237 and 3
       crossings; module 0 quarantined, the rest full, RESYNC every 7: spreads 6, 12, 6 and 12
       bits), ``small/fairness_resync`` seed 1 (all 4 full, RESYNC every 227: 12 bits), in the
       clean-clone CI run (``make test``); ``unit_pack`` (random
       RESYNCs, every frame against the model)
   * - D2
     - The bound ``|D_m|`` < 1.5 S was claimed, not shown; a ten-crossing pattern reaches 2.10 S at
       N = 12, a search 3.13 S, against saturation at 4 S, which breaks the zero sum.
     - serious
     - Bound (N - 1) S / 2 proved in the Packer section (step 5, for any p and tie order); D_m
       widened to 20 bits in the large build (range over 3.4 times the bound; small 3.5, formal
       5.2).
     - ``large/deficit_pattern`` seed 101, ``small/deficit_pattern`` seed 1 (deficits against the
       model at every change; largest ``|D|`` 2.096 S on the large build, bound 5.5 S);
       ``pack_deficit`` (the set bounds, unbounded, N = 3); ``a_pack_deficit`` in every
       simulation
   * - D3
     - Read with "continuously overloaded" as L > G, the spread fails for any rule (loads 12, 5,
       4, ..., 4, 1: 73,728 bits over 4,096 crossings).
     - minor
     - The Packer section states the reading: modules truncated in every crossing of the
       window.
     - ``large/fairness``, ``large/fairness_resync``, ``small/fairness_resync``, ``unit_pack``
       (figure (a) over modules truncated in every crossing; fairness_resync prints the L > G
       reading beside it)

Phase-relock review
===================

A reading of the off-phase restart (Fast commands; Timing, Phase restart; Watchdogs, id 4) by a
reviewer outside the design, given the requirements and those sections only; cases worked by
hand, nothing run by the reviewer. The rule: four off-phase strobes in a row on one phase
restart the block as a forced phase does, so a two-copy phase upset inside 0..9 recovers without
reset.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - failing case
     - sev.
     - fix
     - test or run that covers it
   * - R1
     - A two-copy phase upset that jumps inside a clear's or a COPY's row crossing skips rows
       (phases 2..7 never come) and the FSM finishes at the boundary, CLEAR_DONE set, before
       the first off-phase strobe is seen: stale rows stay, with no error.
     - serious
     - Fixed: a triplicated shadow of the phase (``u_fc.u_phase_due``); a voted phase other
       than the shadow is a forced value, shown as 15, and the cut work is redone (Phase
       restart). See the Phase-jump review.
     - ``small/relock_jump``, ``large/relock_jump`` (clear, COPY and check pass cut by jumps
       of either register)
   * - R2
     - A sender that strobes only for commands (BCR once per orbit) relocks on its fifth
       strobe after the upset, four orbits or more; one that sends none never relocks.
     - serious
     - An upset now restarts at once and relocks on the next strobe; the sender is specified
       to strobe every crossing (Fast commands), and a command-only sender is stated to get no
       bound. Listed in the README.
     - ``small/relock_upset``, ``large/relock_upset`` (a strobe every crossing)
   * - R3
     - Locked block, command-only sender, noise strobes in step with the crossing on one phase
       four times with no real strobe between: the block restarts, may relock on a noise strobe
       and then stays off the sender's phase while the noise breaks every later run.
     - serious
     - Fixed for noise with codes outside the table: runs count only strobes with a code of
       the table, and only such a strobe locks (Fast commands; Phase-jump review J1). With a
       strobe every crossing a locked block cannot trip (its phase-0 strobes end every run).
     - ``small/relock_noise``, ``large/relock_noise``; ``small/relock_offphase``
   * - R4
     - Noise at one strobe in three crossings keeps any run from reaching four.
     - minor
     - Fixed for noise with codes outside the table (neither counts nor ends a run); a noise
       strobe that carries a code of the table still ends one.
     - ``small/relock_noise``, ``large/relock_noise`` (a moved sender with noise between its
       strobes)
   * - R5
     - After the relock BC restarts at 0 (unless the relocking strobe is a BCR), so the orbit
       boundary and an ARMED commit's swap follow the new count until the next BCR.
     - minor
     - Stated in Phase restart (BC and the orbit boundary follow the sender again from the
       first BCR after the relock).
     - ``small/relock_upset`` (frames from x + 11, BC from the model)
   * - R6
     - A fourth off-phase strobe one cycle before a forced value: the pending 15 and the forced
       restart could make two trips.
     - minor
     - Stated in Fast commands: a trip or unlock before that cycle cancels the 15 and ends the
       run (one trip).
     - not run as a directed case
   * - R7
     - Whether a run trip counts a voter mismatch is not said.
     - minor
     - Stated: all three copies show 15, no voter mismatch.
     - ``small/relock_offphase`` (VOTER_MISMATCH_CNT against the model)
   * - R8
     - The Watchdogs row drops "in a row, no other strobe between".
     - minor
     - The row gives the whole condition.
     - none (text)
   * - R9
     - The letter u names both the upset crossing and a clear's crossing in Phase restart.
     - minor
     - The upset crossing is x.
     - none (text)

Phase-jump review
=================

A reading of the phase-jump restart and the code-filtered off-phase run (Timing; Fast commands;
Watchdogs; Context store operations; Test access) by a reviewer outside the design, given the
requirements and those sections only; cases worked by hand, nothing run by the reviewer. The
rule under review: a voted phase other than its triplicated shadow, or outside 0..9, or the 15
of four off-phase strobes is a forced value, shown as 15; off-phase runs count only strobes with
a code of the table.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - failing case
     - sev.
     - fix
     - test or run that covers it
   * - J1
     - Noise on sender phase 5 every crossing; after any unlock the next strobe is the noise,
       so the block locks on it, the sender's strobes form a run of four, it restarts and locks
       on the noise again, every four crossings: no frame is ever sent.
     - serious
     - Only a strobe with a code of the table locks, after reset and at every relock (Timing,
       Phase and crossings).
     - ``small/relock_lock``, ``large/relock_lock`` (noise on one phase every crossing, six
       restarts); ``small/relock_unlocked``, ``large/relock_unlocked`` (noise on the unlocked
       cycles after reset and before each relock)
   * - J2
     - Command-only sender (a BCR an orbit) and random-code noise on one phase every crossing:
       table-coded noise (6 codes in 256) builds a run of four, the block relocks on the noise
       and the sender's later strobes never complete a run.
     - serious
     - The sender is specified to strobe every crossing (Fast commands); then its phase-0
       strobes end every noise run. A command-only sender is stated to get no guard. Listed in
       the README.
     - not run (outside the specified use)
   * - J3
     - After a jump, a command-only sender leaves the block unlocked until its next strobe (R2).
     - serious
     - As J2: bounded by the sender's next strobe, one crossing with a strobe every crossing. A
       4-of-6 vote of counter and shadow would correct a two-copy upset without a restart; not
       built. Listed in the README.
     - ``small/relock_upset`` (a strobe every crossing)
   * - J4
     - A check pass cut on its last row: "counting only steps made" puts the result at step 0
       of the new lock, before the redone pass reads row 9; the cut-work table says step 1.
     - serious (text)
     - The commit row of the cut-work table defers to the check-pass rows: a pass cut before
       its last row runs again in crossing 0; one cut on the cycle of its last row is complete
       (every row read) and gives its result at step 1 (the commit FSM restarts its step count
       when the lock drops in CHECKING right after a step edge).
     - ``small/relock_check``, ``large/relock_check`` (cuts on rows 9, 8, 5, 0; images failing
       on row 9 only); ``large/restart_ctx`` seed 101
   * - J5
     - A commit ARMED across a restart swaps at the relock, whose BC(0) = 0 counts as an orbit
       boundary, thousands of crossings before the sender's boundary.
     - serious
     - No crossing is an orbit boundary after a restart until the first BCR; an ARMED commit
       swaps after it or its watchdog returns it to LOADING (Phase restart).
     - ``small/relock_armed``, ``large/relock_armed``
   * - J6
     - A context write committed before a forced value whose step is cut: applied at step 0 of
       the new lock or dropped is not stated; a write in crossing 0 could meet it at step 0.
     - minor
     - A CTX_CMD request is refused (CMD_REFUSED) while a committed command waits for a step
       other than this cycle's: one committed before the forced value, or pending then and
       committed on the next cycle, is held to step 0 of the new lock and no request in
       crossing 0 can overwrite it (Phase restart); nor can one on a forced value that falls
       on the step's cycle (k+1, 0), which the table does not name. In locked running a
       command waits only on its step's cycle, so no other acceptance changes. trl_ctx_commit's bound checker: a
       committed command is never overwritten before its step, the command applied at a step
       is the one committed last. A STAGE_WIN write is refused (STAGE_CLOSED) under the same
       rule while a committed staging write waits for its step (trl_ctx_acc).
     - ``small/relock_cmd``, ``large/relock_cmd``; the STAGE_WIN rule ``small/relock_stage``
       (three cuts a seed, the crossing-0 write refused, the image committed)
   * - J7
     - The scrub while unlocked (phase 0) is not stated: one row only would be visited.
     - minor
     - Stated as built: before the lock and while unlocked the rows are read in turn (Scrub and
       upsets).
     - ``small/relock_scrub`` (over 4,100 unlocked cycles with flips; the bank array read by
       backdoor before the relock)
   * - J8
     - "Loads the same next value" allows one next-value net for counter and shadow: a
       transient there slips all six copies alike and no jump is seen.
     - minor
     - The shadow takes the phase due after its own voted value, its own next-value logic
       (Phase restart).
     - trl_fc's bound checker (``a_phase_step``: a planted shared next-value net fires it);
       ``small/relock_upset`` (shadow jumps)

Release review
==============

A reading of every RTL file against the Interface specification, in the order phase restart,
radiation tolerance, 400 MHz timing, I2C and X sources, by a reviewer outside the design; five
cases confirmed by scratch runs of the small bench (outside the suite), the rest by reading.
Found nothing wrong in trl_fc's jump detection, code filter, off-phase runs, lock and
``u_bc_synced``, the missed-beat count, the redone clear, the reset tree, the I2C synchronizers
and filter.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - failing case
     - sev.
     - fix
     - test or run that covers it
   * - F1
     - A CTX_CMD cut by a restart is overwritten by one requested in crossing 0 of the new lock
       (accepted, ACKed, lost).
     - corrupt
     - Refused while a committed command waits for a step (Phase restart, cut work); the same
       for a STAGE_WIN write (STAGE_CLOSED).
     - ``small/relock_cmd``, ``large/relock_cmd``; ``small/relock_stage`` (cut STAGE_WIN)
   * - F2
     - One upset of staging's single-copy decode register during a COPY writes a valid wrong
       codeword into the module's bank: silent, lasting, RESULT COMMITTED.
     - corrupt
     - The COPY writes the stored codeword; only a corrected word is re-encoded (Commit).
     - ``small/upset_copy`` (a flip on each of the ten COPY cycles, the bank read back)
   * - F3
     - One upset of an uncorrectable flag of the decode register quarantines a module until
       software commits again.
     - lasting
     - The flags are triplicated and voted (``u_dec_uncorr``); a SET inside a SECDED decoder
       still acts as an uncorrectable word (README, Weaknesses).
     - ``small/upset_uncorr_flag`` (check pass, ARMED, COPY, a live module)
   * - F4
     - A check pass cut before its last row finishes on the unlocked row stream, not run again:
       a staging row changed while unlocked is not checked (ARMED, then ABORT_UNCORR).
     - spec
     - The pass rewinds to its state after row 0 and takes rows 1..9 at (0, 3)..(1, 1) of the new
       lock (Phase restart, cut work: row 0 as last presented before (0, 3)).
     - ``small/relock_check_flip``, ``small/relock_redo``, ``large/relock_redo``
   * - F5
     - A COPY cut by a restart goes on writing while unlocked: a flip into the target bank then
       is overwritten, not counted.
     - spec
     - COPY writes only while locked on phases 0..9, and runs again from crossing 0 to (1, 2).
     - ``small/relock_copy_flip``; ``small/relock_stage`` (a flip into rows 9 and 0 of a redone COPY)
   * - F6
     - The register file's phase-9 write-commit decode drives about 620 field enables (34,560
       copy-flop enables in the large build).
     - timing
     - Not changed. A registered enable per field group, tried, left the current cycle's gate
       (lock, forced value) on every field's path: flop pins reached from ``timing.phase``
       13,218 before, 13,233 after, and Yosys's mapping already splits the decode into trees of
       63 loads or fewer (small build, generic cells); not taken in.
     - none (listed in the README)
   * - F7
     - Comments: a jump "shown as a value in 0..9" (trl_fc shows 15); trl_mac's lat.valid.
     - style
     - Rewritten.
     - none
   * - F8
     - trl_pack_alloc's P, p, partial-round order, winners and share are single-copy: one upset
       leaves the deficits' sum off zero for good.
     - lasting
     - Triplicated and voted; the phase 1 to 3 flops (x, S(l)) can still do it (README,
       Weaknesses).
     - ``a_deficit_zero_sum`` in every run; a one-copy upset run outside the suite (no suite test)
   * - F9
     - The known-failure list still named relock_check and restart_miss, which pass.
     - process
     - Removed.
     - ``small/relock_check``, ``small/restart_miss``

I2C line-conditioning review
============================

A pin-level model of the Slow control line conditioning (synchronizer, filters, SDA delay, the
START/STOP window, reset), written from the specification without the RTL, driven by waveforms
at the I2C-bus specification's Fast-mode Plus, Fast-mode and Standard-mode limits, with random
sampling phase and input thresholds between 30 and 70 %. L1 to L3 are met by the present rules
(L3 sets the window's length); L4 to L7 stand.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - failing case
     - sev.
     - fix
     - test or run that covers it
   * - L1
     - Filters that start at 1 out of reset: with SDA low and SCL high at the release (another
       device's ACK slot), SDA's filter makes an edge with SCL high, a START the bus never had;
       the target ACKs in the other device's transfer and writes CTRL.
     - corrupt
     - Each filter takes its first level after 24 equal samples, with no edge (Slow control).
     - ``small/i2c_reset_foreign``, ``unit_i2c`` part ``reset_foreign``
   * - L2
     - A ring on SCL's fall (8 to 40 ns, from 5 to 15 ns after it) delays the filtered SCL fall
       past a zero-hold SDA change, which a 4-cycle SDA delay alone makes a STOP (the word
       NACKed, nothing written) or a START (a read returning 0xFFFFFF79 for 0x12345679).
     - corrupt
     - An SDA edge with SCL high is START or STOP only if SCL stays high for the next 48 cycles;
       an SCL fall within them makes it data (Slow control).
     - ``small/i2c_scl_ring``, ``unit_i2c`` part ``ring``
   * - L3
     - With a 64-cycle window, a START at the minimum tHD;STA (260 ns) is lost when a 50 ns spike
       on SDA comes 42 to 57 ns after its edge (41 to 57 ns in the unit bench); [address W]
       [pointer] Sr [address R] then writes a word where a read was meant (0x7F7FFFF8 in the
       unit bench).
     - corrupt
     - Window 48 cycles: such STARTs are kept from a tHD;STA of 240 ns, and L2's ring stays data
       with SDA up to 70 ns ahead of the SCL fall (20 ns with a 50 ns ring starting up to 57 ns
       after the fall).
     - ``unit_i2c`` part ``start_spike`` (on a 64-cycle window it fails from a spike at 41 ns);
       no top-level test
   * - L4
     - The target's own SDA changes come about 63 ns after SCL crosses its threshold: with 300 ns
       falls (Fast-mode or Standard-mode devices on the bus) its data hold at the pins is about
       -235 ns, and a receiver with a low SCL threshold decodes STARTs and STOPs inside a read
       from it; with Fast-mode Plus falls (120 ns) about -57 ns, against tHD;DAT >= 0.
     - serious
     - Not changed (the answer timing at the pins, Slow control, would move); listed in the
       README. A fix would delay the target's SDA changes to 120 ns or more after its SCL fall,
       inside tVD;DAT (450 ns).
     - none
   * - L5
     - A 5 to 50 ns glitch on SDA starting 40 to 57 ns after a data change at the minimum tSU;DAT
       (50 ns, Fast-mode Plus) moves the filtered SDA edge past the filtered SCL rise: the bit is
       sampled wrong and a START or STOP follows.
     - minor
     - Not changed; listed in the README. In the model, a candidate only after 40 cycles of
       filtered SCL high and data sampled 40 cycles after the rise decoded every such case.
     - none
   * - L6
     - The internal hold is about 130 ns, not the standard's 300 ns: a Fast-mode or
       Standard-mode transmitter that changes SDA as SCL passes 70 % with 300 ns falls is decoded
       wrong in about a third of random-threshold trials (13 of 40 and 11 of 40 on a 64-cycle
       window, a 170 ns hold; not repeated at 48 cycles).
     - note
     - The block is a Fast-mode Plus target (Slow control); listed in the README.
     - none
   * - L7
     - A START within about 60 ns of the end of reset is not seen.
     - note
     - Stated (Slow control).
     - ``unit_i2c`` part ``reset_start`` (a START 20..40 cycles after the release, either
       outcome between 22 and 27); ``small/i2c_reset_edge``

Checked and found sound on the model with a 64-cycle window (not repeated at 48 cycles but for
L3's case): full transfers
(START, bytes, repeated START, STOP, a new START after tBUF) at the Fast-mode Plus, Fast-mode and
Standard-mode minima with zero and minimum data hold and setup, rise and fall times of 10 to
1,000 ns and thresholds of 30 to 70 % per line; reset released at 300 random points of
transfers (no false condition, the next START decoded); 50 ns spikes on either line outside the
cases above; a START 65 ns or more after a STOP; a STOP after a START with SDA low 60 ns or
more; the target's own drive decoded as data.
