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
     - Level bit A per module, A = 0 served first, rotation breaks ties; levels kept when there
       is no partial round (Packets and lane frame, Packer, step 5).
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
       by the model); ``small/regs`` (ALIGN_DELAY to an active module refused with its code)
   * - 3
     - CLEAR while frames still read the bank (staging after COPY, module right after
       QUARANTINE).
     - serious
     - RETURN until the last staging-select frame leaves S4; module CLEAR waits for its
       unquarantined frames.
     - not yet built (commit FSM and CLEAR)
   * - 4
     - Reset: unreset banks streamed through the decoders raise hundreds of events; from X the
       counters and ``alarm_o`` stay X.
     - serious
     - Banks cleared after reset; error capture and counters masked until the clear is done.
     - ``small/reset``, ``large/reset`` (random initial state, resets under traffic; after the
       last reset every counter equals the model's count from zero and ``alarm_o`` equals
       ERR_STATUS); ``alarm_o`` is not checked in the cycles right after reset; the netlist
       X-start run is not yet built (release flow)
   * - 5
     - A swap releases an auto-quarantined module, then its last old-select frame re-quarantines
       it.
     - serious
     - A poisoned frame quarantines only when not already quarantined and the bad word is in
       the bank its newest frames select.
     - not yet built (automatic quarantine, commit)
   * - 6
     - ``ctx_quarantine`` after ``ctx_commit`` is undone by the swap.
     - minor
     - QUARANTINE of the target in CHECKING or ARMED aborts the commit with a code.
     - not yet built (commit FSM)
   * - 7
     - Partial word then repeated START is dropped silently.
     - minor
     - Partial-word codes at STOP and at repeated START.
     - not yet built (I2C bus engine)
   * - 8
     - A watchdog on every state trips in LOADING or ARMED.
     - minor
     - Watchdogs on hardware-paced states only, ARMED bounded by the orbit length.
     - not yet built (commit FSM watchdogs)
   * - 9
     - A new image with fewer latents frees link share, so other modules' grants change across
       the swap.
     - minor
     - The swap itself changes no bit; with equal packet lengths the frames are identical.
     - not yet built (commit)
   * - 10
     - Rounding add in a signed 20-bit accumulator wraps: a latent of 63 comes out 0.
     - minor
     - ReLU first, then round and shift unsigned.
     - ``small/worstcase``, ``large/worstcase`` (weights 31, activations 255, bias 16,383,
       SHIFT_L2 12 and 13), ``model-test``
   * - 11
     - A zero-hold I2C controller fakes START or STOP; a 50 ns spike passes a 20-sample filter.
     - minor
     - 22-sample filter, filtered SDA delayed behind SCL.
     - not yet built (I2C bus engine)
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
