================================
Trelleborg-AE top-level testplan
================================

Tests of ``trl_top`` against the C reference model, from the interface specification. One
Verilator build per size (``build/tb_large``, ``build/tb_small``); a run is ``+TEST=name
+SEED=n``. ``make tb-test`` runs the list ``dv/tb/tests.txt`` (most seeds on the small build, the
targets on the large one) and ends with ``N passed, N failed``; a test named in
``dv/tests/known_fail.txt`` is reported but does not fail the run.

Bench
=====

==================  ========================================================================
part                what it does
==================  ========================================================================
clock, reset        400 MHz; state randomised at start (``--x-initial unique``,
                    ``+verilator+rand+reset+2``); reset held 4..9 cycles under random inputs
                    and strobes; lock 0..12 cycles after ``clear_done``
input BFM           beat b on phase b; random data on phases 8, 9 and on beats with valid low;
                    random inputs before the lock
fast commands       one strobe per crossing on phase 0 (scheduled or drawn), missing strobes,
                    invalid codes, extra strobes on phases 1..9
register bus        backdoor on ``u_i2c.reg_bus``: one request cycle, response within 4 cycles
                    checked against the model (ok, code, read data); one write per commit:
                    after a write on phase 9 of crossing j the next waits for crossing j + 2,
                    except where a test asks for WRITE_BUSY
context backdoor    39-bit codewords (model SECDED encoder) into every word of a bank; the model
                    gets the same data words
module state        all three copies of ``u_quarantine`` and ``u_sel_staging`` written on phase 5
                    of crossing j; the model is told crossing j (state sampled at (t+1, 1))
commit target       all three copies of ``u_commit_target`` ({valid, module}) written while the
                    old and the new target have been quarantined for 6 crossings; the model is
                    told the crossing of the write
upsets              one bit of one copy of ``u_quarantine``, ``u_sel_staging`` or
                    ``u_commit_target`` flipped; the model is not told
lane monitor        words of crossing c rebuilt in frame order (word p L + l on lane l,
                    phase p); ``lane_sof_o`` exactly on phase 0 from crossing 6 on, outputs 0
                    and no sof before
scoreboard          every frame of crossing t + 6 against ``trl_model_frame(t)``; a mismatch
                    prints test, seed, crossing and the packets decoded both ways; stop after 4
end of test         3 quiet crossings, read of every defined register against the model,
                    ``alarm_o`` against ERR_STATUS, drain, ``RESULT PASS|FAIL``
assertions          RTL assertions off from time 0 until the first reset has been held
                    (``+ASSERT_FROM_START`` keeps them on)
==================  ========================================================================

The backdoors are the Test access names of the specification; every test uses the register-bus,
context and module-state backdoors. The block has no backpressure by design; saturation is
covered instead.

Generator rules
===============

Fixed before any result and never tuned on one. Randomness is a 64-bit LCG (MMIX constants)
seeded from the test seed; contexts use their own stream seeded by (seed, bank).

==================  ========================================================================
item                rule
==================  ========================================================================
shower              2-D Gaussian on the 8 x 8 map: centre on a uniformly drawn cell plus
                    U[-0.5, 0.5) in row and column, sigma U[0.6, 2.0] cells, energy
                    log-uniform in [50, 12800]; cell value = energy * gauss / (2 pi sigma^2),
                    encoded to the largest code not above it
occupancy f         each cell non-zero with probability f; exponent U{0..5}, mantissa uniform
saturation          every cell exponent U{12..15}
mix (random tests)  per arrival: shower 50 %, occupancy U[0, 1) 25 %, saturation 5 %, zero 10 %,
                    random codes 10 %
missing beats       per arrival with probability p: one in five all beats, else each beat 1/4
                    and one more at random
context SIGNED      weights U{-31..31}; SHIFT_L1 = ceil(log2(sqrt(9) * 31)) = 7, SHIFT_L2 =
                    ceil(log2(sqrt(64) * 31)) + 2 = 10 (+2 for the 0..63 range); biases
                    U{-4..4} output LSB (times 2^shift)
context POSITIVE    weights U{0..31}; SHIFT_L1 = ceil(log2(9 * 15.5)) = 8, SHIFT_L2 =
                    ceil(log2(64 * 15.5)) + 2 = 12; biases 0 (zero input gives no latent)
context WIDE        as SIGNED, but SHIFT_L2 = 8 (no +2 margin) and latent biases U{16..48}
                    output LSB (times 2^8, within the bias range): latents centred on 32 and
                    spread over 0..63, clipping at 0 and 63 included (random_wide). A first
                    rule (SHIFT_L2 9, biases U{0..31}) reached 8 % of latents >= 32 on one
                    run and was replaced once, before the seeds were fixed
threshold           0, or U{0..3} in random tests
==================  ========================================================================

Tests
=====

=============  =====  ============================================================================
test           build  covers
=============  =====  ============================================================================
smoke          both   module 0 active on showers, the rest quarantined
random         both   mixed traffic, random ALIGN_DELAY, SHIFT_IN, CAL, CTRL, ORBIT_LEN,
                      BCR_VALUE, TRAIN_LEN; random fast commands, invalid codes, off-phase
                      strobes, missing beats; module quarantine and staging select toggled
align_delay    both   ALIGN_DELAY 0, 7, 15 set while quarantined, then released under traffic;
                      refused with ALIGN_ACTIVE when active; impulses at every delay 0..15:
                      latency 6 crossings after the aligned input, printed per delay
config         both   CAL, SHIFT_IN, TEST_PATTERN, CTRL writes on random phases 0..9 under
                      traffic with TEST commands, placed on their crossing by the model;
                      ALIGN_DELAY writes to active modules refused
regs           both   RO (READ_ONLY), reserved and not-yet-built (RESERVED_ADDR), reserved reads
                      (READ_RESERVED, data 0), ERR_CODE first capture and RC clear, ERR_STATUS
                      W1C, ``alarm_o``, WRITE_BUSY, ALIGN_ACTIVE, reserved bits, reset values
fc             both   ORBIT_LEN 24: BCR on the last crossing of an orbit gives one boundary;
                      BCR with BCR_VALUE, BCR on the first crossing; RESYNC under saturation;
                      TEST single and back to back; LINK_RESET with TRAIN_LEN 16 (restarted
                      inside the window), 3, 0, 1; invalid codes, missing strobes, off-phase
                      strobes; FC_CODE_ERR_CNT, FC_PHASE_ERR_CNT, TRAIN_DROP_CNT against the
                      driven counts
missing        both   30 % and 50 % of arrivals with missing beats; FRAME_ERR_CNT against the
                      driven count, RC clear; beats stored as zero (frames)
reset          both   four resets under traffic on random phases, one with a register request
                      in flight; outputs 0 until crossing 6 after the new lock
worstcase      both   weights 31, activations 255, biases 16383 / -16384, shifts (0, 12..15),
                      (12, 13) and signs mixed: latents by hand against the model, frames
secded         both   single data, check and double-bit flips in own and staging banks while
                      quarantined, then released with REPORT_CORRECTED off and on
staging        both   staging bank loaded with its own context; select set on about half the
                      modules and toggled under traffic; the commit target moved over every
                      module twice and to none once (drained as for a bank load), the staging
                      bank reloaded every third change (SIGNED, POSITIVE or WIDE, own context
                      stream): the target with its select set reads the staging bank, every
                      other frame its own bank (frames against the model); the four
                      select/target combinations counted
upset          both   under traffic and state changes, one single-copy upset in about every
                      other crossing (never on the cycle of a state write): frames unchanged;
                      VOTER_MISMATCH_CNT >= upsets (one mismatch cycle each: the voter rewrites
                      the copy on the next edge), ERR_STATUS.VOTER set, the other bits against
                      the model; both cleared before the end-of-test sweep
random_wide    both   random with the WIDE context in every bank; figure: share of latents >= 32
                      and the histogram in quarters of 0..63 (every latent of the packets sent,
                      from the model); fails if none reaches 48..63
saturate_cnt   both   nine off-phase strobes a crossing (phases 1..9): FC_PHASE_ERR_CNT read
                      half way (about 32,850), at saturation 65,535 and after more strobes
                      (stays 65,535), RC clear. With ``+SAT_ALL`` (small build): 65,540
                      crossings with a missing beat in every arrival, an invalid code and one
                      single-copy upset in every crossing: FRAME_ERR_CNT, FC_CODE_ERR_CNT and
                      VOTER_MISMATCH_CNT read 65,535, and again after 20 more such crossings;
                      TRAIN_DROP_CNT is not saturated
fairness       large  target: 4,096 crossings each of module 0 full with the rest at 40 %
                      occupancy, all saturated, all saturated with module 5 quarantined,
                      modules 0 and 1 full with the rest at 40 %: no packet within its
                      guarantee truncated; spread of the bits above the guarantee between the
                      modules truncated in every crossing, against 100
accuracy       large  target: share of latents within 1 LSB of the double path on showers
                      (CAL pedestal U{0..3}, gain U{448..576}, SHIFT_IN 1), against 99.5 %;
                      every miss printed
latency        large  target: impulses on a zero background with random ALIGN_DELAY: latency
                      6 crossings for every impulse
=============  =====  ============================================================================

Figures come from ``trl_model_grants`` and ``trl_model_latents``; the frames themselves are
always compared. Status side effects (ERR_CODE capture, W1C, RC) are read back only from the
crossing after the access.

Run options: ``+XINGS=n`` (length of random and config), ``+TRACE_REG`` (every register access
with model and DUT answers), ``+SHOW_FRAMES=n`` (first n frames decoded), ``+INJECT_AT=t``
(corrupts the frame of aligned crossing t: the scoreboard must report it),
``+MAX_MISMATCHES=n``, ``+SAT_ALL`` (saturate_cnt: also the 65,540-crossing part).
