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
                    invalid codes, extra strobes on phases 1..9 (each to the model with its
                    phase); a restart the model then has due (four in a row on one phase)
                    fails a test that does not plan it
I2C controller      ``tb_i2c_ctrl`` (shared with ``unit_i2c``) on ``i2c_scl_i``, ``i2c_sda_i``,
                    ``i2c_sda_oe_o``: open drain, SDA the wired AND with the target; tLOW 500,
                    tHIGH 260, tSU;DAT 50, tHD;STA, tSU;STA, tSU;STO 260, tBUF 500 ns, each plus
                    0..2.5 ns; zero data hold (SDA changes to a random value at the SCL fall);
                    50 ns spikes on both lines in a share of the windows the test sets; START,
                    repeated START, STOP, bytes with ACK, auto-increment blocks, partial words,
                    a byte cut by STOP or repeated START after n bits, held SCL; a ringing SCL
                    fall (back high 8..40 ns from 5..15 ns after it, SDA changed on the fall
                    itself), on every fall or on a chosen one; a 50 ns SDA spike (high)
                    40..57 ns after the SDA fall of every START and repeated START, set or
                    drawn, with tHD;STA exactly 260 ns (off, no numbers drawn for it); a read
                    from another device, the bench playing it, with one phase held for a
                    reset; no START within tBUF after the target's reset (one just after it
                    is not seen). Checks: the target pulls SDA only in its slots and never
                    changes it while SCL is high (the ring is the controller's), data valid
                    within 450 ns, SDA released outside a transfer.
                    ``i2c_addr_i`` strapped to an address drawn per seed (0x08..0x77)
register path       per test (table below). I2C: an untimed ``reg_write`` / ``reg_read`` is one
                    transfer on the pins ([W ptr][4 bytes], [W ptr] rSTART [R][4 bytes]),
                    blocks one transfer with auto-increment. Backdoor: ``u_i2c.reg_bus.req_*``
                    forced only while a backdoor access is in flight, released otherwise, so
                    the bus engine drives the bus; accesses timed to (crossing, phase) always
                    take it
bus monitor         passive on ``u_i2c.reg_bus`` while released: each request to the model on
                    its cycle (``trl_model_reg_write`` / ``trl_model_reg_read``) and checked to
                    be the word sent on the pins; no request without a word; response within 4
                    cycles (16 for context reads) against the model (ok, code), read data 13
                    cycles later under ``trl_model_read_care``. On the pins: ACK of every byte
                    3 against the model's answer, bytes 0..2 ACKed, read words equal to the bus
                    response and to the model under ``trl_model_read_care``
settle rule         a CTX_CMD, STAGE_CRC, STAGE_WIN or ALIGN_DELAY write waits while
                    ``trl_model_write_settled`` says its answer is open: on the backdoor the
                    request is held back; on the pins the controller stretches its own SCL low
                    time before the last bit of the word (tLOW is a minimum) until the request,
                    by the measured pin-to-bus latency, lands on phases 3..6 (the open cycles
                    are phase 0 of a step's crossing); the monitor still checks
                    ``trl_model_write_settled`` at the request. One write per commit on the
                    backdoor: after a write on phase 9 of crossing j the next waits for crossing
                    j + 2, except where a test asks for WRITE_BUSY
context backdoor    39-bit codewords (model SECDED encoder) into every word of a bank; the model
                    gets the same data words; a flip lands in the cycle driven last and the
                    model is told that cycle (``trl_model_bank_flip_at``)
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
end of test         3 quiet crossings, read of every defined register against the model (bus
                    backdoor on every path), ``alarm_o`` against ERR_STATUS, drain, ``RESULT
                    PASS|FAIL``
assertions          the units' own assertions, ``trl_<unit>_sva`` in dv/sva bound to each unit
                    (the RTL holds none), and the checkers below: off from time 0 until the first
                    reset has been held (``+ASSERT_FROM_START`` keeps them on); across a phase
                    restart (Timing, Phase restart) the units' own phase-relative ones pause on
                    the forced cycle and the 3 after it; the hand-over checkers (mac, fmt, desc,
                    pack, frame, the packer's formal props) pause from the forced phase, seen on
                    ``timing.phase``, until their first hand-over of the new lock's aligned
                    crossing 0 ((2, 1) activations, (4, 9) latents, (5, 1) descriptors), then
                    start again as after reset; the top checker skips ``lane_sof_o`` on the
                    forced cycle and the 3 after; the context view props expect no stream row
                    of a forced phase or the 2 cycles after; the ctx checker skips the forced
                    cycle and the next, and does not time a state run or a clear's rows across
                    a restart (state order and the cleared bank zero at CLEAR_DONE still
                    checked); the packer's deficit bound and start checks run on
ctx checker         ``trl_ctx_checker`` bound to trl_ctx, votes the Test access copies itself:
                    SWAP only from ARMED at a step with BC = 0 and at least one crossing
                    armed, and always there when nothing aborts it (an ABORT or QUARANTINE
                    of the target requested on the step's own cycle: its answer decides);
                    ARMED only after 20
                    cycles of CHECKING entered from LOADING; no SWAP once an ABORT or
                    QUARANTINE of the target is accepted, LOADING after its step; COPY at
                    step j + 3, RETURN at j + 5, IDLE at j + 9 (later only while a module
                    clear holds the engine), within 16 crossings; own bank equal to the copy
                    of staging at RETURN, staging zero at the end of RETURN and at (k+2, 0)
                    after a STAGE; no row of a cleared bank zeroed before (s+1, 0), every row
                    zero at (s+2, 0) (s from the command's step and the module's last
                    unquarantined frame) and before CLEAR_DONE reads 1; stream views equal
                    the decoded row of the bank the select and target allow (data and flags,
                    the read of (p - 2) or (p - 1)); commit_err codes 0x10..0x16 but 0x13;
                    every context and ALIGN_DELAY write answered by the refusal rules
                    (either answer where clear busy or the write buffer is open; on phase 0
                    of a step's cycle with that step's command applied, its own transition
                    either way); CTX_STATUS STATE, TARGET, CLEAR_BANK and RESULT against its
                    own tracking; a cover per property. Forced states (copies differ) switch
                    the sequence checks off until IDLE or LOADING. Self-check on a scratch
                    copy: a SWAP written into all three copies in ARMED, a forced view word,
                    a forced commit code 0x13 and a forced accept of a refused STAGE each
                    fire their assertion
i2c checker         ``trl_i2c_checker`` bound to trl_i2c_target (both benches): decodes the
                    pins by the Slow control rules (two-flop synchronizer, level after 24
                    equal samples, the first out of reset with no edge, SDA 4 cycles behind
                    SCL; START, repeated START, STOP taking effect after 48 cycles of SCL
                    high, an SCL fall before that making the edge data, a second SDA edge
                    before that making the first take effect at once; no SDA drive before
                    the first START after reset; 7-bit address; pointer, 32-bit little-endian
                    words) and compares the DUT's outputs 2 cycles late. Where the DUT's
                    filters, a cycle off, may decide otherwise (a line changing within 2
                    samples of its first level, an SCL fall within 2 cycles of a window's
                    end) it accepts either outcome: a START so taken decodes the address
                    (another device's is checked as one); in or after a transfer that may be
                    ours, SDA drive, requests and reports go unchecked until the next START
                    or STOP both take. Then: every byte 3 of our write gives exactly one
                    write request at the pointer with {d3, d2, d1, d0}, answered before its
                    ACK slot is sampled, ACK equal to rsp_ok (no silently dropped write); no
                    request outside a byte 3 or a read word; every refusal with a nonzero
                    code, at the top the codes the address alone gives; PARTIAL_STOP /
                    PARTIAL_RSTART with the word's address after 1..3 bytes counted (a byte
                    once its ACK slot opens), no report for a cut inside byte 0; byte 3 cut
                    before its ACK slot: a partial word and no write request (no whole-word
                    cut is left); each read word snapshot by one read at the pointer, its
                    bits on SDA equal to rsp_rdata; pointer + 4 per word; SDA pulled only in
                    our slots and never changed while SCL is high; I2C_TIMEOUT and wdog_trip
                    2^20 +- 8 cycles after the last SCL edge; a cover per property.
                    Self-check on a scratch copy (unit bench, seed 1): a dropped byte-3
                    write request fires a_wr_ack_after_rsp, a refused write answered ACK
                    a_wr_ack_rsp, PARTIAL_STOP reported as PARTIAL_RSTART a_partial_report
formal props        ``trl_formal_props``, ``trl_formal_ctx_props`` (bound): the formal proofs'
                    commit, check, context-store and packer properties as concurrent SVA in
                    every simulation (Formal, Context store proofs)
cover               per frame, from the model: commit state x the target's frame quarantined
                    or not x fast-command class x clear busy x training, 336 bins (the bank
                    an unquarantined target frame reads follows from the state, Commit
                    timing, and a_view_bank checks it); and the control-register cross (360
                    bins, below).
                    Each is counted twice: plain arrays, whose ``COVER ctx cross
                    hits/total`` line the runner shows per run, and a cover group
                    (``cg_ctx``, ``cg_regs``) whose bins ``make coverage`` merges over the
                    list (Coverage)
==================  ========================================================================

The backdoors are the Test access names of the specification; every test uses the context and
module-state backdoors and the register path of the table "Register path per test"; the context
store tests use the register bus for every operation and name the other backdoors they use
(module release at the start, staging filled by backdoor where a test repeats commits, flips,
forced states). The block has no backpressure by design; saturation is covered instead.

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

===============  =====  ============================================================================
test             build  covers
===============  =====  ============================================================================
smoke            both   module 0 active on showers, the rest quarantined
random           both   mixed traffic, random ALIGN_DELAY, SHIFT_IN, CAL, CTRL, ORBIT_LEN,
                        BCR_VALUE, TRAIN_LEN; random fast commands, invalid codes, off-phase
                        strobes, missing beats; module quarantine and staging select toggled
align_delay      both   ALIGN_DELAY 0, 7, 15 set while quarantined, then released under traffic;
                        refused with ALIGN_ACTIVE when active; impulses at every delay 0..15:
                        latency 6 crossings after the aligned input, printed per delay
config           both   CAL, SHIFT_IN, TEST_PATTERN, CTRL writes on random phases 0..9 under
                        traffic with TEST commands, placed on their crossing by the model;
                        ALIGN_DELAY writes to active modules refused
regs             both   RO (READ_ONLY), reserved and not-yet-built (RESERVED_ADDR), reserved reads
                        (READ_RESERVED, data 0), ERR_CODE first capture and RC clear, ERR_STATUS
                        W1C, ``alarm_o``, WRITE_BUSY, ALIGN_ACTIVE, reserved bits, reset values;
                        context registers in IDLE: CTX_CMD op 0 and out-of-range STAGE, COMMIT,
                        ABORT, QUARANTINE, CLEAR (CMD_REFUSED), CTX_STATUS and WDOG_LAST
                        (READ_ONLY), STAGE_CRC and STAGE_WIN (STAGE_CLOSED), CTX_WIN
                        (BANK_ACTIVE), word 180, bank N window, 0x008C, CORR_CNT[N+1]
                        (RESERVED_ADDR), counter clears accepted
fc               both   ORBIT_LEN 24: BCR on the last crossing of an orbit gives one boundary;
                        BCR with BCR_VALUE, BCR on the first crossing; RESYNC under saturation;
                        TEST single and back to back; LINK_RESET with TRAIN_LEN 16 (restarted
                        inside the window), 3, 0, 1; invalid codes, missing strobes, off-phase
                        strobes; FC_CODE_ERR_CNT, FC_PHASE_ERR_CNT, TRAIN_DROP_CNT against the
                        driven counts
train_wdog       small  LINK_RESET with TRAIN_LEN 16, the training counter forced to 255 in the
                        window (model told: ``trl_model_train_force``): TRAIN_LEN + 1 training
                        frames, then none; WDOG_LAST 3, WDOG_TRIP_CNT 1, ERR_CODE 0x20 at 0x02D4,
                        ERR_STATUS WDOG and VOTER, VOTER_MISMATCH_CNT 1 (the forced copies),
                        TRAIN_DROP_CNT 17, against the model and the specification
train_len        small  TRAIN_LEN written inside a window: 8 lowered to 2 (8 training frames, no
                        trip), the next window 2, 2 raised to 10 (2 frames), 3 raised to 12 with
                        the counter forced (4 frames, the trip); training frames counted, the
                        watchdog registers, VOTER_MISMATCH_CNT and TRAIN_DROP_CNT against the model
                        and the specification
train_restart    small  a phase restart on each phase 0..9 in crossing 8 of a 16-crossing window
                        (``phase_restart`` steps): TRAIN_DROP_CNT counts the frame being sent and
                        the two before it, 3 on every phase (not the frame allocated on phase 6),
                        against the model and the specification, then cleared
voter_cycles     small  two single-copy flips in two of eight units (register file, I2C target,
                        trl_health, trl_ctx, trl_fc, trl_pack, trl_mac, trl_fmt), 0..4 cycles
                        apart, every ordered pair (model told: ``trl_model_voter_mismatch``):
                        VOTER_MISMATCH_CNT one up for flips in one cycle, two otherwise, read three
                        crossings later; per distance, the pairs counted as the specification
missing          both   30 % and 50 % of arrivals with missing beats; FRAME_ERR_CNT against the
                        driven count, RC clear; beats stored as zero (frames)
reset            both   four resets under traffic on random phases, one with a register request
                        in flight; outputs 0 until crossing 6 after the new lock
worstcase        both   weights 31, activations 255, biases 16383 / -16384, shifts (0, 12..15),
                        (12, 13) and signs mixed: latents by hand against the model, frames
secded           both   single data, check and double-bit flips in own and staging banks while
                        quarantined, then released with REPORT_CORRECTED off and on
staging          both   staging bank loaded with its own context; select set on about half the
                        modules and toggled under traffic; the commit target moved over every
                        module twice and to none once (drained as for a bank load), the staging
                        bank reloaded every third change (SIGNED, POSITIVE or WIDE, own context
                        stream): the target with its select set reads the staging bank, every
                        other frame its own bank (frames against the model); the four
                        select/target combinations counted
upset            both   under traffic and state changes, one single-copy upset in about every
                        other crossing (never on the cycle of a state write): frames unchanged;
                        VOTER_MISMATCH_CNT >= upsets (one mismatch cycle each: the voter rewrites
                        the copy on the next edge), ERR_STATUS.VOTER set, the other bits against
                        the model; both cleared before the end-of-test sweep
clear_upset      both   every bit of the clear FSM's registers (``u_ctx.u_clear``: state, job,
                        report, row, watchdog, drain) flipped in one copy three times, with the
                        engine idle, in a staging clear's run and in a module clear's wait or run,
                        under traffic: frames unchanged, no copy left different after the edge,
                        VOTER_MISMATCH_CNT one up a crossing after each flip, every clear done
                        with CTX_STATUS as the model; VOTER and the count cleared before the sweep
phase_restart    both   six restarts under mixed traffic, modules 0 and N-1 saturated, random
                        commands with LINK_RESET: two copies of ``u_fc.u_phase`` written to 10..15
                        on phase n or n + 5 of restart n (n = 0..5), relock 1..36 cycles later
                        with IDLE, BCR, RESYNC or TEST; the model told at the forced cycle
                        (``trl_model_phase_restart``). Restart 2 with a commit ARMED, relocked by a
                        BCR (SWAP at step 0 of the new lock, then to IDLE, COMMITTED; no orbit
                        boundary after a restart until a BCR), restart 4 in the row crossing
                        of a staging CLEAR (CLEAR_DONE, every staging word read 0). Outputs open on
                        the forced cycle and 3 after, then 0 until crossing 6, from there every
                        frame against the model; after each, WDOG_LAST 4, WDOG_TRIP_CNT n,
                        FC_STATUS 1, ERR_STATUS.WDOG against the specification, those and
                        VOTER_MISMATCH_CNT, ERR_CODE against the model; end-of-test sweep. Figure:
                        forced cycle to the end of the first frame compared. In the list: small
                        seed 1, large seed 101. ``+RESTART_PHASE=p`` forces every restart on
                        phase p (run outside the list on phases 1 and 9)
restart_ctx      both   twice each: a commit cut in CHECKING (COMMIT's edge to the result's), SWAP,
                        COPY, RETURN (half in the zeroing crossing) and a module clear cut in its
                        wait and in its rows (Timing, Phase restart, cut work), forced cycle drawn
                        in the state's cycles, ORBIT_LEN 8, the relocking strobe a BCR and no BCR
                        after it. After each relock CTX_STATUS
                        and a word of the bank at work read in every crossing up to 8 (6 for a
                        clear), then the commit polled to IDLE or the clear to CLEAR_DONE, all 180
                        words of the target and staging (or of the cleared bank), ERR_CODE and
                        STAGE_CRC: every read and every frame from crossing 6 of each new lock
                        against the model; RESULT COMMITTED (CHECKING: SWAP at step 8 of the new
                        lock), CLEAR_DONE with CLEAR_BANK, the words and the watchdog registers
                        against the specification. In the list: small seeds 1..3 (3 a known
                        failure), large seed 101
restart_miss     both   restart_ctx with one module's arrival missing beats in each cut crossing not
                        forced on phase 0: FRAME_ERR_CNT against the specification (counted when a
                        beat before the forced cycle is missing) and the model. In the list: small
                        seed 1, large seed 101; a known failure
relock_offphase  both   under phase_restart's traffic, the sender's phase shifted six times: no
                        phase-0 strobe and one on phase p with a drawn code of the table in four
                        crossings (p 8, 9, then drawn; on odd shifts empty crossings inside the
                        run), relock on phase p of the
                        next crossing with IDLE, BCR, RESYNC or TEST. Restart cycle from the
                        model (``trl_model_restart_due``): the fourth strobe's + 2, ``u_fc.u_phase``
                        voted 15 on it; outputs open there and 3 after, then 0 until crossing 6,
                        from there every frame against the model; after each WDOG_LAST 4,
                        WDOG_TRIP_CNT n, FC_STATUS 1, FC_PHASE_ERR_CNT (+4), ERR_STATUS WDOG and
                        FC against the specification, those and ERR_CODE, VOTER_MISMATCH_CNT,
                        FC_CODE_ERR_CNT, CTX_STATUS against the model. Twice, runs that must not
                        restart: three on p, a phase-0 strobe, three on p; p and another phase
                        alternating over 8 crossings (FC_STATUS 1, WDOG_TRIP_CNT unchanged).
                        ``+SHIFTS=n``. In the list: small seed 1, large seed 101
relock_upset     both   under phase_restart's traffic, six phase jumps: two copies (pair drawn) of
                        ``u_fc.u_phase`` (jumps 0, 2, 4) or ``u_fc.u_phase_due`` (1, 3, 5) written
                        on (u, q) to v in 0..9, q 0 for the first then drawn, v from the other
                        nine; the model told (``trl_model_phase_upset``, a forced value). The
                        restart on that cycle with no off-phase strobe waited for, relock 1..36
                        cycles later with IDLE, BCR, RESYNC or TEST; outputs open on the jump's
                        cycle and 3 after, then 0 until crossing 6, from there every frame against
                        the model; bound checkers paused as for phase_restart. After each
                        WDOG_LAST 4, WDOG_TRIP_CNT n, FC_STATUS 1, FC_PHASE_ERR_CNT as driven (0),
                        ERR_STATUS WDOG and VOTER against the specification, those and
                        VOTER_MISMATCH_CNT, ERR_CODE against the model. ``+UPSETS=n``,
                        ``+UPSET_PHASE=q``, ``+UPSET_VALUE=v``. In the list: small seeds 1, 2, large
                        seed 101
relock_jump      both   design review case R1: restart_ctx's set-up with each cut a phase jump
                        inside the work, on a drawn cycle of a check pass's rows (the second with a
                        wrong STAGE_CRC), a COPY's row writes, RETURN's zeroing rows, a module
                        clear's rows; twice each (``+ROUNDS=n``), each kind once forward past the
                        phase due and once backward (value drawn), once into ``u_fc.u_phase`` and
                        once into ``u_fc.u_phase_due``. After each relock the work
                        redone as the cut-work table gives: CTX_STATUS read in crossing 0 shows
                        CLEAR_BUSY (a clear: CLEAR_DONE 0), the commit ends COMMITTED with all 180
                        words of the target equal to the staging image and staging zero, or
                        LOADING with CHECK_CRC and the target kept, the cleared bank all zero with
                        CLEAR_DONE; every read and every frame from crossing 6 of each new lock
                        against the model. In the list: small seeds 1..3, large seed 101
relock_noise     both   design review cases R3, R4: a sender that strobes only for commands (BCR on
                        every boundary of ORBIT_LEN 24, one crossing in ten another command) and
                        noise strobes of codes outside the table in step with the crossing on one
                        drawn phase 4, 9 and 40 in a row, on phase 0 4 in a row, then on two
                        phases (one every crossing, the other one in three): no restart, FC_STATUS
                        1, WDOG_TRIP_CNT unchanged, FC_PHASE_ERR_CNT and FC_CODE_ERR_CNT equal to
                        the strobes driven and the model. Then four sender moves to a drawn phase p
                        (codes of the table, on odd moves gap crossings inside the run) with noise
                        (phase 0, another phase, p in the gaps) in one crossing of 3, 2, 1, 1:
                        restart on the fourth strobe of the table + 2 (``u_fc.u_phase`` 15 there),
                        relock by the sender's next strobe, frames from crossing 6 of the new lock;
                        then 20 more noise strobes on one phase without a restart; WDOG_TRIP_CNT 4
                        at the end. In the list: small seeds 1..3, large seed 101
relock_noise_p   small  Fast commands: noise on the run's own phase. Six sender moves to phase p
                        (8, 9, then drawn), a strobe every crossing; after the move's strobe 3, 2
                        or 1 a crossing without the sender's strobe and a noise strobe on p:
                        restart on the fourth strobe of the table + 2, not after the noise, relock
                        by the sender's next strobe, frames from crossing 6 of each lock against
                        the model, FC_PHASE_ERR_CNT and FC_CODE_ERR_CNT as driven, WDOG_TRIP_CNT 6.
                        Kills mutant M33. In the list: small seeds 1, 2
relock_unlocked  both   phase-jump review case J1: three noise strobes (codes outside the table)
                        on the first unlocked cycles after reset and after each of six restarts
                        (four jumps as relock_upset, u_phase and u_phase_due in turn, then two
                        sender shifts as relock_offphase), then the lock by a strobe of the table:
                        every frame from crossing 6 of each lock against the model, the registers
                        of relock_upset and relock_offphase. In the list: small seed 1, large seed
                        101
relock_lock      both   phase-jump review case J1: noise strobes (codes outside the table) on
                        sender phase 5 of three crossings before the first lock and of every
                        crossing after it, locked and unlocked; six restarts on phases 0, 3, 4, 7,
                        9, 1 (forced values 10..15 and jumps of ``u_fc.u_phase`` and
                        ``u_fc.u_phase_due``), the sender silent 1..2 crossings after two of them:
                        each lock on the sender's strobe of the table, every frame from crossing 6
                        against the model, WDOG_TRIP_CNT, FC_STATUS, FC_PHASE_ERR_CNT and
                        FC_CODE_ERR_CNT as driven. In the list: small seeds 1, 2, large seed 101
relock_armed     both   phase-jump review case J5: ORBIT_LEN 24, the sender's BCR once per orbit
                        and IDLE otherwise; four commits ARMED and cut by a restart (forced value,
                        jumps) at least two crossings before the sender's boundary: three swap at
                        the sender's first BCR after the relock (one relocked by a BCR, SWAP at
                        step 0), CTX_STATUS ARMED in that BCR's crossing, the bank equal to the
                        image; the fourth without BCRs returns to LOADING with RESULT WATCHDOG
                        (WDOG_LAST 1) and keeps the bank. In the list: small seeds 1, 2, large
                        seed 101
relock_check     both   phase-jump review case J4: eight check passes cut on rows 9 (its last,
                        (k+2, 1)), 8, 5 and 0 by forced values and jumps, the image failing on row
                        9 only: word 0 of row 9 not zero with the CRC right (CHECK_RANGE), then a
                        two-bit flip in a staging row-9 word (CHECK_UNCORR); CTX_STATUS on (1, 4)
                        CHECKING, the result LOADING with the code, ABORT, the bank kept. In the
                        list: small seeds 1, 2, large seed 101
relock_redo      both   cut-work table, check pass: five passes of good images cut on rows 9, 8,
                        6, 3 and 0, a staging word of row 5 changed on (0, 0) of the new lock:
                        the pass cut on its last row complete (ARMED in crossing 3), the others
                        run again in crossing 0 (CHECK_CRC in crossing 3); ABORT to IDLE;
                        ``+REDO_ROW=r`` cuts every pass on row r. In the list: small seeds 1, 2,
                        large seed 101
relock_cmd       both   phase-jump review case J6: STAGE, COMMIT, ABORT, QUARANTINE and CLEAR, each
                        requested on (j, p) and its step j cut by a forced value or a jump on
                        (j+1, 0), on (j, 9), or on (j, q), p < q <= 8, with the write pending;
                        ERR_CODE cleared while unlocked. After the relock: a QUARANTINE requested
                        in crossing 0 refused (CMD_REFUSED in the answer and ERR_CODE, MOD_STATE
                        unchanged); a probe on (1, 0) answered as the command at step 0 leaves the
                        store (ABORT after STAGE, ALIGN_DELAY refused ALIGN_ACTIVE after COMMIT,
                        STAGE after ABORT, CLEAR after QUARANTINE, QUARANTINE after CLEAR);
                        CLEAR_BUSY in crossing 1 and not in 2 after STAGE and CLEAR, the zeroed
                        bank's rows; one restart with nothing cut, its crossing-0 command
                        accepted. Every frame from crossing 6 against the model. In the list:
                        small seeds 1, 2, large seed 101
relock_stage     both   cut-work table, STAGE_WIN and COPY: three STAGE_WIN writes requested on
                        (j, p) in LOADING, their step cut on (j+1, 0), on (j, 9) and on (j, q)
                        with the write pending, ERR_CODE cleared while unlocked; a STAGE_WIN
                        write in crossing 0 refused (STAGE_CLOSED in the answer and ERR_CODE),
                        one on (1, 0) accepted; the image committed after a BCR: its CRC check
                        passes only with the cut word stored, the refused one not, the late one
                        stored; the own bank read back. Two COPYs cut on (j+4, 1)..(j+5, 1), a
                        one-bit flip into a staging word of row 9 or 0 on (0, 2)..(1, 3) of the
                        new lock: COMMITTED, the target bank's words, its codeword of the
                        flipped word (clean) and CORR_CNT against the model; a third with staging
                        words of rows 9, 0 and 2 changed by a load on (0, 3)..(0, 8): the target
                        takes the new words of rows 9 and 0 (read again locked), the old one of
                        row 2. In the list: small seeds 1, 2, large seed 101
relock_scrub     small  phase-jump review case J7: three restarts each followed by 4,100..5,000
                        cycles without a strobe; six single-bit flips per span in distinct banks
                        and rows (staging too), spread from the second unlocked cycle to 600
                        cycles before the relock, and on the last span a two-bit flip in staging:
                        before the relock every single-bit word reads clean in the array
                        (``mem_q`` peek) and the two-bit one does not; after it CORR_CNT (sum 18),
                        UNCORR_CNT, ERR_STATUS.UNCORR, MOD_STATE, the words and every frame from
                        crossing 6 against the model. In the list: small seed 1
random_wide      both   random with the WIDE context in every bank; figure: share of latents >= 32
                        and the histogram in quarters of 0..63 (every latent of the packets sent,
                        from the model); fails if none reaches 48..63
saturate_cnt     both   nine off-phase strobes a crossing (phases 1..9): FC_PHASE_ERR_CNT read
                        half way (about 32,850), at saturation 65,535 and after more strobes
                        (stays 65,535), RC clear. With ``+SAT_ALL`` (small build): 65,540
                        crossings with a missing beat in every arrival, an invalid code and one
                        single-copy upset in every crossing: FRAME_ERR_CNT, FC_CODE_ERR_CNT and
                        VOTER_MISMATCH_CNT read 65,535, and again after 20 more such crossings;
                        TRAIN_DROP_CNT is not saturated
fairness         large  target: 4,096 crossings each of module 0 full with the rest at 40 %
                        occupancy, all saturated, all saturated with module 5 quarantined,
                        modules 0 and 1 full with the rest at 40 %: no packet within its
                        guarantee truncated; spread of the bits above the guarantee between the
                        modules truncated in every crossing, against 100
accuracy         large  target: share of latents within 1 LSB of the double path on showers,
                        context rule SIGNED (Generator rules), threshold 0, calibration CAL
                        pedestal U{0..3}, gain U{448..576}, SHIFT_IN 1; against 99.5 %; every
                        miss printed
latency          large  target: impulses on a zero background with random ALIGN_DELAY: latency
                        6 crossings for every impulse
===============  =====  ============================================================================

Packer fairness
---------------

Figures from ``trl_model_grants`` and ``trl_model_latents`` (unit bench: its own descriptors and
the model's grants): x, q, l, p and P per crossing by the Packer steps 1-3. (a): spread of the bits
above the guarantee between modules truncated in every crossing; (b): fair-share deviation, 6 x
(granted - fair share) summed, fair share x outside P and ``l + p / |P|`` in P, largest minus
smallest over the modules in P at least once. Both against 100 bits over 4,096 crossings.

================  =====  ===========================================================================
test              build  covers
================  =====  ===========================================================================
fairness_share    both   target: review case, 4,096 crossings: roles shuffled by the seed; i has
                         n = 12 every crossing, trios (one module each in the small build) n = 12
                         on even and K + 1 (5, 9) on odd crossings or the reverse, fillers fixed
                         (large: five, U{1..4} redrawn to sum 13; small: one with 4). Contexts:
                         POSITIVE, latents always on get a bias U{1..3} output LSB, the trios' other
                         latents bias 0 (zero input on low crossings, saturated on high), the rest
                         zero weights; threshold 0; the planned n checked every frame. Then the
                         fairness test's four loads on its contexts. Figures (a) and (b) per load,
                         module i's partial quanta against its fair share
fairness_resync   both   target with RESYNC (the deficit-rule review, D1): every active module at
                         n = 12 every crossing, 4,096 crossings per load; large: RESYNC every 255,
                         every 237 and every 3 crossings, then module 0 quarantined with RESYNC
                         every 7; small: RESYNC every 227. Figure (a) against 100, the L > G
                         reading printed for information, (b) against 100, n = 12 every frame
deficit_pattern   both   the deficit-rule review's D2 pattern from reset: ``|P|`` = N with p = 2, then
                         P = the modules not yet served with p = 1 down to ``|P|`` = 2 (quarantine and
                         within-guarantee modules chosen so that p = 1); every change of the three
                         copies of ``u_pack.u_alloc.u_deficit`` against ``trl_model_deficits``;
                         largest ``|D|`` / S printed, fails above (N - 1) S / 2
unit_pack         unit   trl_pack alone (N = 12, 4, 3) against ``trl_model_pack_frame``: random
                         segments, then the review case (as above; N = 3: n 12 / 1, no filler) and
                         random quarantine subsets of 1..min(5, N - 1) modules, 32..160 crossings
                         each, the rest full (or, in subsets drawn mixed, each full or a random
                         class); 4,096 crossings per part, no RESYNC or training: (a) and (b) per
                         part and the largest of each within one subset, against 100
================  =====  ===========================================================================

Context store tests
===================

Against the model (frames, register answers and reads), over the register bus backdoor; other
backdoors as named. ORBIT_LEN 16..40 so that commits reach a boundary quickly; k is the COMMIT's
step, j the boundary it swaps at.

==================  =====  ======================================================================
test                build  covers
==================  =====  ======================================================================
ctx_ops             both   operator calls: STAGE (staging reads 0), 180 STAGE_WIN words and
                           STAGE_CRC read back, COMMIT (CHECKING at k+2, ARMED at k+4, SWAP at
                           the next boundary, IDLE, COMMITTED), own bank reads the image,
                           QUARANTINE, CLEAR (done, every word reads 0), CLEAR of staging in
                           LOADING, ABORT
ctx_swap_same       both   all modules saturated, module m's own image committed over the bus;
                           the seed rerun without the commit: every lane frame identical
ctx_swap_new        both   two new images (WIDE, POSITIVE), one by bus, one by backdoor, under
                           mixed and saturated traffic; own bank reads the image
ctx_upset_single    both   one single-bit flip (data or check) about every 1,000 crossings into
                           any bank; REPORT_CORRECTED clear: frames equal to a rerun without
                           flips; set: C flags counted against the model's corrected frames
ctx_upset_double    both   double-bit flip into an active module's bank, twice per module: only
                           that module quarantined, from the frame the model gives; figure:
                           crossings from flip to quarantine (target <= 2)
ctx_isolation       both   the seed three times (POSITIVE contexts, x and one more module
                           saturated): baseline, module x's bank corrupted, x quarantined by
                           QUARANTINE; every other module's packets equal where neither run
                           truncated them, else a subset of the same latents; both kinds seen
ctx_commit_resync   small  RESYNC on the SWAP crossing; then on the COMMIT step's and the SWAP
                           crossing
ctx_upset_staging   both   single and double flips into staging in CHECKING and in ARMED:
                           singles swap; CHECK_UNCORR and ABORT_UNCORR (RESULT, ERR_CODE), no
                           SWAP; the word rewritten, the commit goes through
upset_copy          small  release review finding 2: ten commits, on COPY cycle c of the c-th one bit
                           of staging's decode register (a bit no frame uses) flipped for one
                           cycle: RESULT COMMITTED, every codeword of the bank equal to the image's
                           (``mem_q`` peek) and its window word; CORR_CNT at most one above the
                           model's (the correctable error a stored-codeword copy leaves)
upset_uncorr_flag   small  release review finding 3: one copy of one uncorrectable flag of the
                           decode register (``u_dec_uncorr``) set for one cycle: staging's in the
                           check pass, in ARMED and on a COPY cycle, a live module's own in ARMED;
                           RESULT COMMITTED, MOD_STATE as the model's, no module quarantined
relock_check_flip   small  release review finding 4: check passes cut on rows 8, 5, 3, 1 (forced
                           values, jumps), a two-bit flip while unlocked into a staging row read
                           before the cut: CTX_STATUS CHECKING on (1, 4), LOADING with CHECK_UNCORR
                           on (3, 4) against the model; the bank kept
relock_copy_flip    small  release review finding 5: COPYs cut on their first and last
                           presentation, the last row's write and a drawn cycle, a single-bit flip
                           into the target's bank while unlocked (a row the model's unlocked span
                           visits): CORR_CNT one up as the model's, RESULT COMMITTED, the bank equal
                           to the image
ctx_sat_quar        both   all saturated, one module quarantined; commits to another module and
                           to the quarantined one (released at the SWAP)
ctx_bcr_armed       small  ORBIT_LEN 24, commit armed, BCR on the crossing with BC 23: one
                           boundary, SWAP there (BC 0 then 1)
ctx_clear_scrub     small  20 staging and 40 module-bank clears with a flip into the row being
                           cleared at offsets 0..39 cycles after the step: rows read 0
ctx_clear_offset    small  review finding 3: CLEAR of a module bank at crossing offsets 0..8
                           after its QUARANTINE; CLEAR of staging 0..16 crossings after a SWAP
                           (held by the settle rule until IDLE); frames unchanged
ctx_clear_phase     small  CLEAR of a quarantined module bank requested on every phase 0..9, one
                           and two crossings after its QUARANTINE (requested on phase 4 and on
                           phase 9), in IDLE; and on every phase of crossings j + 1 .. j + 9 of
                           a commit to another module, QUARANTINE on phase 4 of the crossing
                           before (the RETURN steps' phase 0 among them); every answer against
                           the model, held requests (settle rule) counted
ctx_load_scrub      small  LOADING: a single-bit flip into staging row r seen by its read at the
                           end of (x, r), a new image loaded by backdoor 1..4 cycles later (the
                           pending write-back of the old word wins for 1..3); staging word and
                           CORR_CNT against the model, then the word rewritten and committed
ctx_reset           both   review finding 4: random codewords in every bank and random state
                           copies at reset, three times: counters 0, ERR_STATUS 0, alarm_o low
                           for 50 crossings, CTX_STATUS 0, all quarantined, banks read 0
ctx_requar          small  review finding 5: double-bit auto-quarantine, STAGE and COMMIT
                           without CLEAR: released at the SWAP, no Q afterwards
ctx_abort_quar      small  review finding 6: QUARANTINE of the target in CHECKING and in ARMED:
                           ABORT_QUAR (RESULT, ERR_CODE, ERR_STATUS.COMMIT), no SWAP
ctx_wdog            small  review finding 8: 300 crossings in LOADING, then the commit succeeds;
                           ARMED held by BCRs (BCR_VALUE 7) past ORBIT_LEN + 16: WATCHDOG
                           (RESULT, ERR_CODE at 0x02D4, WDOG_LAST 1, WDOG_TRIP_CNT 1)
ctx_wdog_force      small  review finding 8: two copies of ``u_commit.u_state`` forced to
                           CHECKING in LOADING (model told: ``trl_model_commit_force``): LOADING
                           within 4 crossings, RESULT WATCHDOG, WDOG_LAST 1, WDOG_TRIP_CNT 1,
                           ERR_CODE 0x20 at 0x02D4; the write's voter-mismatch cycle
                           (VOTER_MISMATCH_CNT 1, ERR_STATUS.VOTER) against the model too
ctx_stage_keep      both   second review case 4: after a commit, STAGE 5 (mod N): staging reads
                           0; COMMIT without writing, and with the old image's CRC: CHECK_CRC
ctx_abort_armed     both   second review case 5: ABORT on (j-1, 3), (j-1, 9), (j, 0), (j, 5),
                           (j, 8), (j, 9): no SWAP, ABORT_CMD, still quarantined; ALIGN_DELAY
                           refused (ALIGN_ACTIVE) in CHECKING and ARMED, accepted in LOADING;
                           (j+1, 0) is left open (checked against the state after step j)
ctx_abort_step      both   ABORT and QUARANTINE of the target around an ARMED commit's boundary
                           step x - 1 (ORBIT_LEN 4095, a BCR in crossing x - 1), requested on
                           (x-1, 9): no SWAP, ABORT_CMD or ABORT_QUAR; on (x, 1): SWAP, the ABORT
                           refused, IDLE, COMMITTED; on (x, 0), the step's cycle, through the
                           bus backdoor: either, the design's reading taken from
                           ``u_commit.u_state`` after the step and given to the model (before
                           the transition as the same request on (x-1, 9)); answer, RESULT,
                           ERR_CODE, ERR_STATUS and quarantine against both; in the ctx
                           checker a_must_swap and a_no_swap_after_abort leave that request
                           out, a_swap_if_refused and a_no_swap_while_answered hold its answer
                           to the SWAP (the SWAP reading run on a scratch copy of the commit
                           FSM only)
ctx_read_reserved   both   reads of reserved context addresses (window word 180 of bank 0, word
                           255 of bank N-1, bank N, staging word 180, 0x008C): READ_RESERVED
                           with data 0, ERR_CODE captures code and address
cover_ctx           both   random commands (some refused), staging by backdoor, random fast
                           commands with LINK_RESET, flips, releases while IDLE: the COVER cross
ctx_cov_range       small  one range rule broken per image, each kind once (weight -32, slot 4,
                           reserved bits of words 0..16, row 9 word 0, lanes 76..79, biases
                           out of range, reserved bits of parameter words 8 and 9):
                           CHECK_RANGE; with a wrong STAGE_CRC: CHECK_CRC; with an
                           uncorrectable word too: CHECK_UNCORR; every limit at its edge passes
                           (ARMED), then ABORT
ctx_cov_checking    small  staging word made uncorrectable on (k+1, 9), the pass's row 9:
                           CHECK_UNCORR; just after the pass read row 0: the model's
                           ABORT_UNCORR; ABORT in CHECKING; ABORT on (k+2, 9) after a failed
                           and a passed check: LOADING, ABORT_CMD, ERR_CODE keeps the check's
                           code
ctx_cov_cmds        small  refused CTX_CMD, STAGE_CRC and STAGE_WIN writes in IDLE, while the
                           STAGE zeroing is busy, in CHECKING, ARMED, SWAP, COPY and RETURN;
                           QUARANTINE of the target in SWAP (commit runs on, CLEAR of it refused
                           until IDLE, then done)
ctx_cov_poison      small  a double flip into staging in SWAP, COPY and RETURN: POISON_SWAPPED
                           (RESULT, ERR_CODE); quarantine as the model gives (a listed known
                           failure: RESULT before IDLE)
ctx_cov_wdog        small  two copies of ``u_clear.u_state`` forced to no state and to WAIT:
                           CLEAR_BUSY 0 after 32 crossings, CLEAR_DONE 0, WDOG_LAST 2 (against
                           the Watchdogs table; the model has no call for it);
                           ``u_commit.u_state`` forced to SWAP, COPY, RETURN (IDLE after 24,
                           target quarantined) and ARMED (LOADING after ORBIT_LEN + 16, RESULT
                           WATCHDOG), each force one VOTER_MISMATCH_CNT count against the model;
                           then a commit
cover_walk          small  commit FSM walked through every state by commands (some refused,
                           staging by backdoor), target quarantined after half the SWAPs, module
                           clears in CHECKING and later states, quarantine profiles (none, some,
                           all) set while IDLE, a single-bit flip in half the crossings (into
                           staging in LOADING and around the COPY too), CTRL,
                           TEST_PATTERN, ORBIT_LEN (short, long with BCR boundaries) and
                           TRAIN_LEN 0..6 changed while IDLE; each crossing's fast command the
                           class whose predicted bins of both crosses this run has hit least
ctx_cov_bcr_clear   small  two commits, ORBIT_LEN 24, LINK_RESET at j - 4 (TRAIN_LEN 16): BCR on
                           j + 1, j + 2 with the target quarantined by QUARANTINE at step j + 1
                           (SWAP), and on j + 3, j + 4 with the target released (COPY), each
                           while a module CLEAR of another bank waits (its module quarantined
                           the step before); the run fails if the context cross bin stays unhit
ctx_cov_corr_test   small  every module active, TEST on two crossings with a nonzero TEST_PATTERN,
                           a single-bit flip into an own layer-2 word landing on (t+3, 4) for
                           each: frames k, k + 1 (CHECKING) with REPORT_CORRECTED clear on
                           ORBIT_LEN 40 and 600, frames k + 2, k + 3 (ARMED) with it set on
                           ORBIT_LEN 40; ABORT after; the run fails if a register cross bin
                           stays unhit
==================  =====  ======================================================================

I2C tests
=========

Through the I2C controller on the pins (one byte is about 6.9 us, 2,760 cycles: a single-word
write about 2,000 crossings), against the model; the bus backdoor only for the end-of-test sweep.
The target's own events are given to the model from the pins (``trl_model_i2c_event``): a
partial word at the cycle the controller drives its STOP or repeated START, the time-out 2^20
cycles after the last SCL edge, each with 64 cycles of slack for the synchronizer and filter.
ERR_CODE, ERR_STATUS (I2C, WDOG, REG), WDOG_TRIP_CNT and WDOG_LAST are then read against the
model, and the code, address and bits also against the specification; ERR_CODE is cleared
after each event so the next one is captured.

=============  =====  ============================================================================
test           build  covers
=============  =====  ============================================================================
i2c_regs       both   every register of the map once through the pins, arrays at their first and
                      last entries, blocks by auto-increment: reset values ID .. MOD_STATE in one
                      read; CTRL .. TRAIN_LEN with reserved bits set, read back; RO writes NACKed
                      (READ_ONLY, first capture in ERR_CODE, RC clear); reserved, unaligned,
                      CAL cell 48 and CORR_CNT[N+1] writes NACKed (RESERVED_ADDR), reserved and
                      unaligned reads 0 (READ_RESERVED); ERR_STATUS W1C and ``alarm_o``;
                      TEST_PATTERN, ALIGN_DELAY, SHIFT_IN, CAL blocks read back; ALIGN_DELAY to an
                      active module NACKed with ALIGN_ACTIVE and its address; CTX_CMD op 0,
                      STAGE_CRC, STAGE_WIN, CTX_WIN writes NACKed, CTX_CMD reads 0, CTX_WIN and
                      STAGE_WIN reads; every counter read, FC_CODE_ERR_CNT after two invalid
                      codes and its RC clear
i2c_partial    small  review finding 7: two bytes of a word then a repeated START and a read (the
                      word unchanged, PARTIAL_RSTART at its address), two bytes then STOP
                      (PARTIAL_STOP), a whole word and 1 or 3 bytes (the first word written,
                      PARTIAL_STOP at the next address), two partial words (the first captured);
                      no register-bus request for a partial word
i2c_spikes     small  review finding 11: zero-hold controller, a 50 ns spike in every window on
                      both lines, edges asynchronous to the core clock: CAL, SHIFT_IN,
                      TEST_PATTERN, CTRL writes and reads under traffic with TEST, RESYNC and BCR
                      commands; every frame against the model
i2c_config     small  review finding 2 through the pins: random CAL, SHIFT_IN, TEST_PATTERN, CTRL
                      writes and reads under traffic and TEST commands, each placed by the model
                      on the cycle of its bus request (random gaps walk the request phase; the
                      phases are printed); ALIGN_DELAY to an active module NACKed (ALIGN_ACTIVE)
i2c_ops        both   the operators' calls with traffic and random fast commands: STAGE m, the
                      720-byte image to STAGE_WIN in one transfer, its CRC-32 to STAGE_CRC;
                      COMMIT m, CTX_STATUS polled through the pins until IDLE, RESULT COMMITTED,
                      SWAP of m (model); own bank read back at its ends
i2c_ops_clear  both   the rest of the calls (each half needs about 2.2 M cycles, the list gives
                      6 M), on the banks loaded at bring-up: QUARANTINE 3 (Q packets
                      from its step, every frame against the model); CLEAR 3: CLEAR_DONE with
                      CLEAR_BANK 3, every word of bank 3 read back as 0 through CTX_WIN in one
                      transfer (that CLEAR_DONE comes only after the last row is the bound
                      context checker's property: a read on the pins takes about 800 crossings)
i2c_wdog       small  SCL held low in the ACK slot of a data byte (the target pulls SDA) for
                      2^20 cycles and more: SDA released within the bound plus 64 cycles,
                      I2C_TIMEOUT with the word's address, ERR_STATUS.WDOG and .I2C,
                      WDOG_TRIP_CNT + 1, WDOG_LAST 5; the word not written, the next transfers
                      work
i2c_wdog_high  small  the same with SCL held high in the ACK slot of byte 1 of a word (the target
                      pulls SDA): SDA released while SCL is high, I2C_TIMEOUT at the word, WDOG,
                      WDOG_LAST 5; about 300 s of CPU for the 2^20 cycles
i2c_cover      small  a write, a read and the general call to other addresses (no ACK, no
                      request); one read from 0xFFFC across the pointer wrap (READ_RESERVED with
                      0, then ID); a data byte cut by STOP after one whole byte and by a repeated
                      START after two, 1..6 bits each (PARTIAL_STOP / PARTIAL_RSTART at the word,
                      nothing written, the read after the repeated START at the word); a held
                      byte flipped after byte 1 of a word (``u_i2c.u_target.held_q``, the
                      target's own name; Test access lists none): byte 3 NACKed, no request,
                      VOTER_MISMATCH_CNT and ERR_STATUS.VOTER checked, then cleared
i2c_cut        small  a byte counts once its ACK slot opens: write words cut by STOP and by
                      repeated START after k = 0, 1, 4, 7, 8 bits of byte i = 0..3, 40 cases (k =
                      8 in the SCL-high time of bit 0, before its ACK slot; k = 0 the condition's
                      own clock after byte i - 1), so i bytes count, half behind a whole word:
                      ERR_CODE (code, address) and ERR_STATUS.I2C (nothing for a cut inside byte
                      0, a partial word at the word for i = 1..3); a one-byte read from the
                      pointer, at the cut word (a new transfer after STOP, the repeated START's);
                      the cut word read back unchanged; a whole word there through the pins
=============  =====  ============================================================================

The trl_i2c unit bench runs the same 40 cuts against its own bookkeeping as its part ``cut``
(``+test=cut``, a run of its own beside ``all`` for each seed of ``make unit_i2c``).

Line conditioning
-----------------

=================  =====  ========================================================================
test               build  covers
=================  =====  ========================================================================
i2c_reset_foreign  small  a read from another device (the bench playing it) whose data bytes spell
                          [own address W] [0x0008] [0x03A55A01]: ``rst_ni`` low 4, 8, 12 cycles
                          at 20, 35, 50 cycles into the device's ACK slot (SCL high 100 cycles
                          more, SDA low), then in address bit 7, data bit 7, a controller ACK, the
                          final NACK, a data bit's SCL-low phase and two drawn slots: 16 cases.
                          ``i2c_sda_oe_o`` 0 throughout, no register-bus request; the model reset
                          on the reset's cycle, banks loaded and the block locked again during
                          the transfer, every frame after against the model; CTRL reads 0 by
                          backdoor and through the pins
i2c_reset_edge     small  ``rst_ni`` low 4..12 cycles, released N cycles (counted at the pins)
                          before an SCL fall, an SCL rise and an SDA change with SCL low (tSU;DAT
                          before the rise) of the other device's read, N 22..29 and two drawn from
                          20..40 each; before the SDA fall of its START on the idle bus and of the
                          START of [own address W] STOP, N 24..27 and two drawn each: 42 cases,
                          the run failing if the measured N miss 24..27 before an SCL edge or
                          26..27 before an SDA change. ``i2c_sda_oe_o`` 0 in the read, no
                          register-bus request; the own address ACKed or not (either allowed,
                          both counted); CTRL and a TEST_PATTERN word read 0 by backdoor, the
                          word written and read back through the pins after each own-address
                          case and every fourth of the others. Covers ``c_first_level_unsure``,
                          ``c_cond_unsure``, ``c_unsure_start_other``, ``c_lost`` of the top
                          instance: 27, 12, 4, 4 on seed 1; about 180 s of CPU
i2c_scl_ring       small  zero hold on a ringing SCL fall (back high 8..40 ns from 5..15 ns after
                          it, drawn per fall): CTRL written 0x00000025 with the ring on the fall
                          where bit 2 of byte 0 rises (ACKed, CTRL reads 1); a TEST_PATTERN word
                          holding 0x12345679 read with the ring on the controller's ACK of byte 0
                          (SDA falls; 0x02345679 on the pins); 20 random configuration writes and
                          reads through the pins with every fall ringing, 50 ns spikes in 30 % of
                          the windows for the second half; every answer against the model
i2c_double_edge    small  two SDA edges 26..45 cycles apart, SCL held high (the report given to
                          the model at the second), three rounds on a TEST_PATTERN word: STOP,
                          START after 1..3 bytes (PARTIAL_STOP at the word), a read of 1..4
                          bytes ended by STOP, START in its last ACK slot, one of 1 byte ended by
                          START, STOP in its NACK slot (both at the word, the second at the next
                          one after 4 bytes); START, STOP after 1..3 bytes (PARTIAL_RSTART), a
                          read from the pointer at the word; the word unwritten; then a word
                          written and read back through the pins. Covers
                          ``c_start_at_second_edge``, ``c_stop_at_second_edge`` of the top
                          instance: 6 each on seeds 1 and 2
=================  =====  ========================================================================

The unit bench's parts ``ring`` (the two ring cases, then its basic, partial, broken and random
parts with every fall ringing, then basic, partial and random with SCL 10 ns late at the target,
so a zero-hold SDA change's filtered edge and the SCL fall share a cycle, at least 1,000 times)
and ``reset_foreign`` (the 16 resets, then 41 with the ACK slot ending 0..40 cycles after the
release, each followed by a read and a write of the word at 0x0008; across each reset at most the
SCL edge still in the filter is lost and none is made; in the 41 the SCL fall ending the slot is
lost too when it reaches the pins up to 21 cycles after the release cycle, the first whose
closing edge samples ``rst_ni`` high, is kept from 28 and may be either between) are runs of
their own for each seed of ``make unit_i2c``; its part ``all`` also flips each START/STOP
candidate bit of each control-state copy as a START and a STOP take effect, and each filter
copy's first-level flag with the lines high.

Its part ``reset_start``, also a run of its own, holds ``rst_ni`` low 4..12 cycles on the idle
bus and releases it N = 20..40 cycles (each; at the pins, from the release cycle to the first
cycle sampling the SDA fall) before the START of

* a write [own address W] [pointer] [4 bytes] STOP: the START seen (every byte ACKed, the word in
  the responder's store) or not (Slow control: within the filter's first level; no ACK, no
  request, SDA never pulled, and the same write after tBUF works); not seen up to N = 21 (fewer
  than 24 samples), seen from N = 28; the word then read back;
* a read from another device whose data bytes spell [own address W] [0x0008] [0x03A55A01]: SDA
  never pulled, no request or report; then a read, a write and a read of an own word.

No SCL edge is lost or made over these resets. The run prints N at the pins and the write's
outcomes (seeds 1..3: not seen at N = 20..23, seen at 24..40; in ``reset_foreign`` the SCL fall
is lost with the held phase ending up to 24 cycles after the release). The bench clears the
controller's tBUF wait after the release for these STARTs. Checker covers of the unit instance
per seed 1, 2, 3, ``reset_foreign`` + ``reset_start``: ``c_first_level_unsure`` 5 + 10,
``c_cond_unsure`` 0 + 12, ``c_unsure_start_other`` 0 + 4, ``c_lost`` 0 + 4.

Its part ``start_spike``, also a run of its own, puts the controller's SDA spike on every START
and repeated START at tHD;STA 260 ns (Design review, I2C line-conditioning review, L3): 18 cases
with the spike at 40, 41, .., 57 ns, each a START write of a word, [address W] [pointer] Sr
[address R] of it and [address W] [pointer] STOP with a read after it, the word checked unwritten
in the responder after each read; then its basic, partial and random parts with the offset drawn
per condition. Every request, ACK, read byte and report against the bench's bookkeeping as in
the other parts. On a scratch copy with a 64-cycle window in trl_i2c_target the part fails
from the 41 ns case, with the checkers bound or not (40 ns passes).

Its part ``double_edge``, also a run of its own, makes two to four SDA edges in one SCL-high time,
each 26..45 cycles after the one before, drawn per case (the filter passes a level held 24
samples; the second edge falls inside the first's 48-cycle window): on the idle bus START, STOP
and START, STOP, START; at the end of a write 0..3 bytes into a word, STOP, START with the SDA
rise at tSU;STO or 0..50 ns after SCL's (a repeated START whose SDA rises late), START, STOP, and
each run on to 3 and 4 edges once; inside byte 0..3 of a word after 1..8 of its bits; a read
ended by STOP, START in the controller's ACK slot of byte 0..3 and by START, STOP in its NACK slot:
35 close edges. Checked against the first condition: PARTIAL_STOP after STOP, START and
PARTIAL_RSTART after START, STOP, at the word, no write request; the pointer at the word (after a read's byte 3 at the next word, not read); the address
byte ACKed after a START in force; each case followed by a read, then the basic and partial parts.
Checker covers ``c_start_at_second_edge``, ``c_stop_at_second_edge`` (17 and 18 on seed 1).
Self-check on a scratch copy of the checker, seeds 1..3: with a second edge that cancels the first
it fails ``a_err_expected`` (the first PARTIAL_STOP), with one ignored while the first waits
``a_no_drive_low``.

Its part ``cond_edge``, also a run of its own, makes one SDA edge with SCL high and the SCL fall
K core cycles after it at the pins, both half a cycle after a clock edge, for every K of 48..56.
SDA is seen 4 cycles behind SCL, so K = 52 puts the filtered fall in the 48th cycle of the
START/STOP window; within 2 of it (50..54) either outcome is accepted, below it the edge must be a
data change, above it a START or STOP. 22 cases per K, each then 3 bits and STOP:

* own write after 0..3 bytes of a word (0 or 1 whole word before), SDA rising and falling in bit 7
  of the next byte: the partial word at the word, PARTIAL_STOP or (START taken) PARTIAL_RSTART,
  reported at the edge or at the STOP; nothing written;
* own read, in the controller's slot of byte 0..3: ACK then SDA rising, 8 bits read and NACKed
  after it (the next byte, after byte 3 with the next word's read, or 0xFF and no read); NACK then
  SDA falling;
* four transfers to another device, and the idle bus with SDA falling and rising: no drive, request
  or report.

Each case is followed by a read at the pointer the outcome gives and a word written and read back
there. The outcomes seen (writes with 1..3 bytes, reads after an ACK) are counted per K: on seeds
1..3 a data change up to K = 51, a START or STOP from 52. Checker covers of the unit instance
``c_cond_unsure`` 110 and ``c_lost`` 80 on each of seeds 1..3.

Refused context-window reads
----------------------------

==================  =====  ======================================================================
test                build  covers
==================  =====  ======================================================================
ctx_read_refused    both   every refusal of a context-window read the specification gives:
                           CTX_WIN word 180 and 255, own bank N (word 0 and 17), 0x7BFC,
                           STAGE_WIN word 180 and 255, unaligned CTX_WIN (+1, +2) and STAGE_WIN
                           (+3); each in IDLE and in LOADING: answer READ_RESERVED with data 0,
                           then ERR_CODE {address, 0x0A} and ERR_STATUS.REG, against the model
                           and the specification; a defined window word read after each; two in
                           a row keep the first. Bus backdoor on both builds; on the small
                           build then through the pins word 180, bank N and STAGE_WIN +3 in
                           IDLE (about 0.14 M cycles each there)
==================  =====  ======================================================================

Not provoked: a refused context read in the same cycle as an I2C target report or a commit
code (the ERR_CODE tie order); the model leaves ERR_CODE open there.

On the large build ``i2c_regs``, ``i2c_ops`` and ``i2c_ops_clear`` run through the pins as on the
small one (``make test-long``, +MAX_CYCLES=6000000 each). Not yet run to the end on the large
build: the instrumented large bench simulates about 640 cycles per CPU second, and at nice 19 on
the loaded machine i2c_regs reached crossing 140,484 and i2c_ops_clear crossing 133,573 after
35 min of CPU each, no error by then (the small runs end near crossings 150,000 and 209,000).

Register path per test
----------------------

=========================================  ==========  ============================================
test                                       path        why
=========================================  ==========  ============================================
i2c_*                                      I2C         the pins are the subject; sweep by backdoor
i2c_cover, i2c_wdog_high                   I2C,        the transfers under test on the pins, the
                                           backdoor    set-up and checks by backdoor: cost
i2c_reset_foreign, i2c_scl_ring,           I2C,        the transfers under test on the pins,
i2c_double_edge, i2c_reset_edge            backdoor    set-up and read-backs by backdoor
smoke                                      I2C small,  no access but the sweep: the bus engine
                                           backdoor    drives reg_bus, the monitor sees nothing
                                           large
secded                                     I2C small,  CTRL set through the pins; the CTRL clear
                                           backdoor    on a random phase by backdoor (timed)
                                           large
missing, align_delay, staging              I2C small,  blocks of N words through the pins; on the
                                           backdoor    large build (12 words a block) about 5
                                           large       minutes of CPU more per run
random, random_wide, config, upset,        backdoor    configuration writes timed to a random
upset_wide, regs_upset                                 (crossing, phase); i2c_config is the pin
                                                       counterpart
regs, regs_phase9                          backdoor    WRITE_BUSY needs two requests in one
                                                       crossing, phase 9 against phase 8 reads
                                                       need a placed request; i2c_regs covers the
                                                       map through the pins
fc, saturate_cnt, latency, worstcase,      backdoor    cost: their writes and reads sit between
fairness                                               scheduled commands and windows of
                                                       thousands of crossings (a word on the pins
                                                       is about 2,000 crossings)
accuracy                                   backdoor    bulk calibration (48 CAL words a module)
reset, reset_upset                         backdoor    a request in flight at the reset cycle
phase_restart, restart_ctx, restart_miss,  backdoor    reads and commands placed between restarts
relock_offphase, relock_upset,                         and timed to the cut work
relock_jump, relock_noise,
relock_noise_p, relock_lock,
relock_unlocked, relock_armed,
relock_check, relock_scrub,
relock_redo, relock_cmd,
relock_stage
fairness_share                             backdoor    loads timed to crossings
ctx_* and cover_ctx                        backdoor    context-store timing: commands, window
                                                       writes and status reads placed on
                                                       (crossing, phase) around steps; i2c_ops is
                                                       the pin counterpart
end-of-test sweep (every test)             backdoor    about 50 reads: 100,000 crossings on pins
=========================================  ==========  ============================================

Figures come from ``trl_model_grants`` and ``trl_model_latents``; the frames themselves are
always compared. Status side effects (ERR_CODE capture, W1C, RC) are read back only from the
crossing after the access.

Run options: ``+XINGS=n`` (length of random and config), ``+I2C_ACCESSES=n`` (i2c_config, 16), ``+TRACE_REG`` (every register access
with model and DUT answers), ``+SHOW_FRAMES=n`` (first n frames decoded), ``+INJECT_AT=t``
(corrupts the frame of aligned crossing t: the scoreboard must report it),
``+MAX_MISMATCHES=n``, ``+SAT_ALL`` (saturate_cnt: also the 65,540-crossing part).

Property classes
================

The requirements' five property classes, the bound checkers (``dv/sva``) and assertions that
hold them in every simulation, and the tests that exercise them. The scoreboard and the bus
monitor (Bench) check the same classes against the model in every test.

====================  ==============================================  =================================
class                 checker: assertions                             tests
====================  ==============================================  =================================
no check state        ``trl_ctx_checker``: a_checking_from_loading,   ctx_ops, ctx_swap_same,
skipped               a_armed_from_checking (a full CHECKING pass     ctx_swap_new, ctx_upset_staging,
                      entered from LOADING), a_swap_from_armed,       ctx_abort_quar, ctx_abort_armed,
                      a_copy_return_order, a_copy_at_j3,              ctx_bcr_armed, ctx_wdog,
                      a_return_at_j5, a_idle_at_j9, a_must_swap,      ctx_wdog_force, cover_ctx,
                      a_no_swap_after_abort,                          ctx_abort_step, i2c_ops;
                      a_no_swap_while_answered, a_swap_if_refused;    ``make formal`` (commit_free,
                                                                      commit_free_copy)
                      ``trl_formal_props``: a_commit_checking,
                      a_commit_armed, a_commit_swap,
                      a_commit_history, a_commit_kill,
                      a_commit_uncorr
no silently dropped   ``trl_i2c_checker``: a_wr_req_match,            i2c_regs, i2c_partial,
write                 a_wr_req_once, a_req_stray, a_wr_ack_rsp,       i2c_config, i2c_spikes, i2c_ops,
                      a_wr_ack_after_rsp, a_partial_report,           regs, regs_phase9, config,
                      a_partial_due, a_cut_word_unsent;               ctx_abort_armed, i2c_cut,
                      ``trl_ctx_checker``:                            unit_i2c
                      a_ctx_write_answer (every context and
                      ALIGN_DELAY write answered by the refusal
                      rules)
nothing left after a  ``trl_ctx_checker``: a_clear_not_early,         ctx_ops, ctx_clear_scrub,
clear                 a_clear_rows_on_time, a_clear_done_zero,        ctx_clear_offset, ctx_clear_phase,
                      a_clear_fsm_done_zero, a_stage_zeroes,          ctx_stage_keep, ctx_reset,
                      a_return_zeroes, a_copy_write (each copy row    i2c_ops_clear, cover_walk
                      at the write port against staging as read),
                      a_copy_equal (at RETURN, by decoded data,
                      raw where uncorrectable)
correct error codes   ``trl_ctx_checker``: a_commit_code,             regs, regs_phase9, i2c_regs,
                      a_ctx_write_answer, a_status_result;            i2c_partial, i2c_wdog,
                      ``trl_i2c_checker``: a_refusal_code,            ctx_read_refused,
                      a_map_code, a_partial_report,                   ctx_upset_staging, ctx_abort_quar,
                      a_err_expected, a_wdog_with_err; the bus        ctx_stage_keep, ctx_wdog,
                      monitor compares every answer code with the     ctx_wdog_force, i2c_cut,
                      model's                                         unit_i2c
no path between       ``trl_ctx_checker``: a_view_bank (each view     ctx_isolation, staging,
contexts              from the bank the select and commit target      ctx_upset_double, ctx_sat_quar,
                      allow), a_stream_row; ``trl_mac_checker``:      ctx_swap_new, ctx_stage_keep,
                      a_no_staging_view, a_lat_state;                 secded
                      ``trl_top_checker``: a_quarantine_q
====================  ==============================================  =================================

Test list and CI time
=====================

``dv/tb/tests.txt`` runs in order on ``JOBS`` slots (``xargs -P`` takes the lines in order), so
the longest runs come first. The runner gives each run's wall time and the simulator's CPU time
and guards a run with 1,800 s of CPU (5,400 s of wall; ``make test-long`` 7,200 s of CPU). Measured on the instrumented small build
(commit 42d56e2, this machine at load 20 to 38): 54 of the small runs, all PASS, 746 s of CPU
together; ``ctx_upset_single`` 1..3 95 to 105 s each (moved up to follow the I2C runs),
``fairness_share`` 1, 2 72 and 83 s, ``ctx_isolation``, ``random_wide`` and ``cover_ctx`` 13 to
17 s, every other ``ctx_*``, ``regs_upset``, ``upset``, ``reset_upset`` and ``upset_wide`` run
under 9 s. Not measured on this build: the large runs (no large binary was built on this
branch), ``i2c_ops`` and ``i2c_ops_clear`` (stopped by the earlier 1,800-s wall guard after 7
minutes of CPU on the loaded machine) and the other 45 small runs (stopped unfinished).

``cover_walk`` 1..10 (added after that run; instrumented small build, load about
22): 14.1 to 15.7 s of CPU each, 147 s together.

No seed is cut. This landing's clean-clone CI run (commit 839622a) measured the whole list:
178 runs, 4,709 s of simulator CPU in all (the longest ``small/i2c_ops`` 556 s), 905 s wall on 8
cores with the unit runs beside it (Sign-off figures, CI time); the previous landing's run: 159 runs,
6,257 s. The large
build's three I2C-pin runs (about an hour of CPU each) are in ``dv/tb/tests_long.txt``
(``make test-long``), outside CI.

Coverage
========

``make coverage`` (in CI). The bench builds of ``make test`` are instrumented
(``--coverage-line --coverage-user``), so every run of the list is also a coverage run: it writes
``build/tb_runs/<size>_<test>_<seed>.dat`` beside its log. The unit benches run their seeds of
``make unit_pack`` and ``make unit_i2c`` again on instrumented builds (``build/cov``). The
coverage files are merged with ``verilator_coverage --write``; ``verilator_coverage --report
summary,hier`` gives line, branch, cover-group and cover-property figures per design unit (a
Verilator line point is a block of statements, a branch point an arm of an ``if``; a
``case`` item is a line point); ``dv/cov/cov_units.py`` sums the design units per unit of
``trl_top``:

==================================  ============================================================
unit                                design units
==================================  ============================================================
trl_fc                              trl_fc
trl_in                              trl_in, trl_in_module, trl_ram_1r1w
trl_mac                             trl_mac*
trl_fmt                             trl_fmt
trl_pack                            trl_pack*
trl_ctx                             trl_ctx*, trl_secded_enc, trl_secded_dec, trl_regarray
trl_i2c with the register file      trl_i2c*, trl_regfile*, trl_sync2
trl_health                          trl_health
shared                              the other ``trl_`` modules: trl_top, reset synchronizers and
                                    voters, trl_tmr_reg (counted in the total only)
==================================  ============================================================

The target fails when a unit or the total is below 90 % of its line points or of its branch
points, when a cover-group bin or a cover property is neither hit nor excluded, when a run of the
list or a unit run left no coverage file, or on an unparsed report line. Exclusions:
``dv/cov/cov_waivers.vlt`` (read by every instrumented build) turns coverage off for the bodies
of constant functions, which run only at elaboration (``map_cell``, the ``trl_mac_l2`` lane and
neuron maps, ``lcm_upto``, ``share_table``, ``div6_exact``, ``cnt_addr``, the ``trl_ctx_check``
CRC and range-mask tables), and for the deficit
clamps of ``trl_pack_alloc``, which the Packer section's bound keeps out of reach; cover bins
that cannot occur are listed in ``dv/cov/waivers.txt``, one pattern per line with its reason
from the specification. No ``coverage_off`` comment is in ``rtl/``. The
uncovered lines and branch arms are listed in ``build/cov/holes.txt``, the annotated sources in
``build/cov/annotate``.

Cover bins: the runs below merged with ``verilator_coverage --write``, reported
with ``--report summary,hier`` and counted by ``cov_units.py`` with that
commit's
``dv/cov/waivers.txt`` (cover groups' bins and the top bench's cover properties; a bin is a
hierarchy point of one). "Small list" is every ``small`` line of ``dv/tb/tests.txt`` but the I2C
pin runs and ``ctx_read_refused`` (about 40 minutes of CPU on this machine, not run); the large
runs and the unit benches were not run either.

==========================================  =====  ========  ================================
runs                                        hit    excluded  neither hit nor excluded
==========================================  =====  ========  ================================
clean-clone CI ``make coverage``, a57a52c   --     144       488
bench of 5db529e, small list                372    144       498
small list with ``cover_walk`` 1..10        829    0         16: context cross 2, register
                                                             cross 3, I2C checker covers 11
clean-clone CI ``make coverage``, 839622a   864    0         16 (the same 16)
that run's merged file with the new runs    875    5         0
==========================================  =====  ========  ================================

The last row is not a ``make coverage`` run (the list was not run): 839622a's merged file,
``verilator_coverage --write`` with the new runs (small ``ctx_cov_bcr_clear``,
``ctx_cov_corr_test``, ``i2c_cover``, ``i2c_wdog_high``, seed 1 each, and ``unit_i2c`` seeds
1..3 with its cut-byte part), counted by ``cov_units.py``. Of the 16, the two context cross bins
(a BCR in COPY, or in SWAP after a QUARANTINE of the target, while a module clear runs and
training is on) and the three register cross bins (all active, TEST_PATTERN, corrected frames in
CHECKING, ``rc_off``, both orbits, and in ARMED, ``rc_on``, short orbit) are hit by the two
``ctx_cov`` tests, two frames each; ``c_broken_byte`` on both benches by the cut bytes;
``c_no_drive_other``, ``c_ptr_wrap`` and ``c_wr_word_upset`` at the top by ``i2c_cover``,
``c_wdog_trip_scl_high`` by ``i2c_wdog_high``. The five left, ``c_map_*`` and
``c_req_backdoor`` of the unit bench's checker, are excluded: they cover the register map's
answers and the register-bus backdoor, which only trl_top has (Registers; Test access); the top
instance's are hit.

Formal
======

``make formal`` (in CI): SymbiYosys on the formal build (N = 3, one lane, C = 160, G = 53,
K = 4, S = 6), harnesses in ``dv/formal``; any status but PASS fails the target. The same
properties run as concurrent SVA in every simulation (``trl_formal_props``, bound in the top
bench and the trl_pack unit bench). Times from one run on this machine with a load average near 30
(``make formal FORMAL_JOBS=2``, the five packer tasks: 989 s wall; their solver and front-end
processes took 110, 34, 105, 13 and 22 s of CPU for pack_build, pack_lane, pack_rank_lemma,
pack_alloc and pack_deficit, about 3 minutes of wall at -j2 on an idle machine, not measured).

The packer is proved for every frame in four stages, each unbounded (k-induction) on the
guarantee of the stage before: the hand-over registers (allocation outputs; packets, offsets and
total) are cut free and held to that guarantee and to their load phase, which the stage before
proves of the real registers. Together: every lane word is the frame of the packets back to back
from bit 0 within C, zero-filled; each packet is its module's once, in module order, with the
header of its descriptor and its K + g top-ranked latents in ascending index order; a packet
within G goes whole and an overloaded one keeps min(n, K) latents.

=====================  ===========================================  ==================  =====  =============
proof                  property (every frame)                       mode, engine        depth  result
=====================  ===========================================  ==================  =====  =============
pack_deficit           the j largest voted deficits sum to at most  prove, smtbmc       24     PASS, 169 s
                       j (N - j) S / 2, all N to 0 (Packer, step    bitwuzla
                       5); start < N; a frame 9 cycles after every
                       real descriptor
pack_alloc             x and L > G from the descriptors at the      prove, smtbmc       12     PASS, 82 s
                       port, g <= x, lengths within C, no quantum   bitwuzla
                       left while a module wants; allocation
                       outputs load only on their phase (deficits
                       and start free)
pack_build             packets as descriptor and grant give:        prove, smtbmc       2      PASS, 724 s
                       header, presence, kept = K + g top-ranked,   bitwuzla
                       T when one is dropped, each latent in its
                       slot (one module and slot picked by free
                       constants, so every one); offsets back to
                       back within C; the guarantee; packets and
                       offsets load only on their phase. On
                       pack_alloc (outputs cut), lemmas: pipeline
                       registers hold the captured crossing's
pack_lane              every lane word and ``lane_sof_o`` equal     prove, smtbmc       4      PASS, 182 s
                       the frame of the packets at their offsets    bitwuzla
                       (training word, zero without a frame). On
                       pack_build (packets, offsets, total cut)
pack_rank_lemma        min(k, n) present latents have rank < k      bmc, smtbmc         1      PASS, 806 s
                       (assumed by pack_build and the first-frame
                       tasks)
=====================  ===========================================  ==================  =====  =============

First-frame checks, run by name outside CI (bounded, depth 36, abc bmc3, deficits and start cut
free and held to pack_deficit's bound): pack_guarantee_free (last PASS 187 s), pack_frame_cap_free
(last PASS 399 s), pack_frame_free (last NOT DECIDED, step 34 after 17 minutes); those results
are from before the RESYNC and deficit-width change and were not rerun. pack_frame_free's
property is decided for every frame by pack_build and pack_lane.

Commit FSM (in CI):

=====================  ============================================  ==================  =====  ==============
proof                  property                                      mode, engine        depth  result
=====================  ============================================  ==================  =====  ==============
commit_free            CHECKING only at a committed COMMIT's step;   prove, abc pdr      --     PASS, 12 s
                       ARMED only from CHECKING with a passing
                       check; SWAP only from ARMED at BC = 0, with
                       no ABORT / QUARANTINE of the target pending;
                       kills and uncorrectable staging words abort;
                       copies agree (check result free)
commit_free_copy       the same with copy 2 of the state free        prove, abc pdr      --     PASS, 21 s
commit_cover_free      SWAP reachable (non-vacuity)                  cover               70     PASS (step 55)
commit_check           the commit rules with the real CRC check      prove, abc pdr      --     NOT CLOSED
=====================  ============================================  ==================  =====  ==============

Planted faults on scratch copies of ``rtl/`` (deliberate test bugs, never in ``rtl/``), each run
with ``FORMAL_RTL``; none passes:

* smallest deficit served first (trl_pack_alloc order): pack_deficit not proved (induction step
  fails, 86 s); a bounded run from reset to depth 40 finds no violation, since the formal build
  needs three partial rounds (about 45 cycles) to pass the bound; the depth-55 run was not done;
* one quantum more for module 1 (trl_pack_alloc grant): pack_alloc not proved (34 s); bounded
  from reset, depth 30: FAIL at step 20;
* a latent of rank K + g kept too (trl_pack_frame, <= for <): pack_build not proved (96 s), the
  kept-set lemma fails;
* the lane cut one bit off (trl_pack_lane): pack_lane not proved (64 s), lane_ok fails;
  bounded from reset, depth 35: FAIL at step 24 (lane_ok), 641 s.

Earlier planted faults: SWAP from CHECKING, arming on a failed check, an ignored abort
(commit_free FAIL in 3-4 s), two free state copies (commit_free_copy FAIL), a latent of module 1
never sent (pack_guarantee_free FAIL, 23 s), one quantum too many for module 1
(pack_frame_cap_free FAIL, 42 s). GUARANTEE_BITS lowered by 8 is no violation at N = 3 (every
module still keeps min(n, K)): pack_guarantee_free passes it.

Context store proofs
--------------------

Harnesses ``trl_formal_check`` (the check alone), ``trl_formal_commit`` (the commit FSM; PROGRESS
adds the real clear engine) and ``trl_formal_view`` (trl_ctx); properties in
``trl_formal_ctx_props``, bound in every simulation as concurrent SVA (``trl_formal_binds``:
``trl_formal_check_props`` into trl_ctx_check, ``trl_formal_progress_props`` and
``trl_formal_view_props`` into trl_ctx; backdoor writes and forced states suspend the sequence and
ownership rules until IDLE with no target and no select).

==========================  ========================================  ===============  =====  ==============
proof                       property                                  mode, engine     depth  result
==========================  ========================================  ===============  =====  ==============
ctx_check_row               one CRC update of the check (S' = A S ^   bmc, bitwuzla    6      PASS, 82 s
                            D) equals a bitwise CRC-32 of the 576
                            row bits, LSB first, on every unit
                            vector of (register, row); CRC register
                            cut free
ctx_check                   the check against the plain reference,    prove, abc pdr   --     PASS, 45 s
                            every input free, rows in any order:
                            rows 0..9 taken in order from start_i;
                            the register INIT at start, changed only
                            by a row update; done 3 cycles after the
                            last row,
                            held to the next start; code the lowest
                            of UNCORR, CRC (CRC_WRITTEN 0 or
                            CRC ^ ~0 != STAGE_CRC), RANGE (the range
                            rules word by word); update network cut
ctx_view                    module m's views show its own bank, or    prove, abc pdr   --     PASS, 123 s
                            staging only with its select and the
                            target naming m; a select set only for
                            the target; the target only in
                            SWAP..RETURN; stream row (p - 2) mod 10,
                            always 0..9; banks' read data, check
                            result and register bus free
commit_progress_free        every applied command's effect at its     prove, abc pdr   --     PASS, 143 s
                            step (Commands table; an ABORT requested
                            on a step's cycle is checked against
                            that step's command); select only for
                            the target, target only in SWAP..RETURN
                            and changed only at a STAGE
commit_progress_seq_free    SWAP at j: SWAP to j+2, COPY j+3..j+4,    prove, abc pdr   --     PASS, 31 s
                            RETURN from j+5, IDLE at j+9 at the
                            earliest
commit_progress_bound_free  IDLE before step j+16 (within 16          prove, abc pdr   --     PASS, 806 s
                            crossings of the SWAP)
commit_progress_clear_free  CLEAR N done at (s+2, 0), a module CLEAR  prove, abc pdr   --     PASS, 438 s
                            done by (s+5, 0)
ctx_check_row_pairs         ctx_check_row on every pair of bits too   bmc, bitwuzla    6      NOT DECIDED:
                            (a product of two bits would show)                                step 5 open
                                                                                              after 5 min;
                                                                                              by name only
ctx_check_step              the CRC register's load value on a row    prove, ABC       --     PASS, 53 s
                            update is the bitwise CRC-32 of the       BDDs, 2 frames
                            register and the row, every value, one    from a free
                            cycle after any state                     state
ctx_check_ref               the check, no cut, against the            prove, abc       --     PASS, 34 s
                            reference's own bitwise CRC, cut passes   scorr; pdr
                            included: result, the two CRC registers
                            equal and the two row-0 states while a
                            rewind can load them; load value on a
                            row update from ctx_check_step, the
                            reference's next value cut free,
                            ctx_check's rules assumed
==========================  ========================================  ===============  =====  ==============

commit_progress_bound_free and commit_progress_clear_free run in ``make formal-ctx-long`` (outside
CI, times from single runs); the other PASS rows are in ``make formal``, times from one run of
them with commit_free, commit_free_copy and commit_cover_free at FORMAL_JOBS = 2 on the shared
machine beside other jobs: 8 of 8 PASS in 282 s wall. The commit_progress tasks use the real clear engine and a free check result; they assume the
commit_free properties (proved there with free clear inputs) and prove their own helper
invariants with the property (steps since SWAP equal the FSM's count; a waiting module clear's
module stays quarantined, its bank frees within 2 steps; nothing runs before the post-reset clear;
no CLEAR of the commit's own module). ctx_check_row is bounded at depth 6: the register and the row
are free, so the first update after reset (cycle 5) already ranges over every value; every later
update is the same problem.

Assume-guarantee, SWAP only after a passing check with the real check:

===============================================  ==========================  ========================
assumption                                       assumed by                  proved by
===============================================  ==========================  ========================
check result held from done to the next start,   commit_free, progress_free  ctx_check (contract_ok)
cleared by start, no code without done           (free result)
the CRC register update is the bitwise CRC-32    ctx_check (update cut)      ctx_check_row
of the row taken the cycle before
the CRC register's load value on a row update    ctx_check_ref               ctx_check_step
is that update (every value)
ctx_check's four rules (load value free)         ctx_check_ref               ctx_check
update and reference row linear over GF(2)       ctx_check_row               by construction: the
                                                 (unit vectors)              check's masks and
                                                                             XORs, the reference's
                                                                             shift and XOR
stream row 0..9                                  ctx_check                   ctx_view (row_ok)
===============================================  ==========================  ========================

commit_free gives: SWAP only from ARMED, ARMED only at a step of CHECKING with done and code 0 of
the check started at the COMMIT's step. ctx_check gives: done with code 0 only when, since that
start, rows 0..9 were taken in order, none uncorrectable, every word in range, CRC_WRITTEN and the
CRC-32 of the rows equal to STAGE_CRC.

Planted faults for the context-store proofs (deliberate test bugs on scratch copies of ``rtl/``,
``FORMAL_RTL=<copy> make formal FORMAL_PROOFS=<proof>``); each proof fails on its fault:

===================================================  ==========================  ==============
fault (file)                                         proof                       result
===================================================  ==========================  ==============
CRC polynomial 0xEDB88321 (trl_ctx_check)            ctx_check_row               FAIL, 50 s
the same                                             ctx_check_step              UNKNOWN, 227 s
weight -32 not flagged (trl_ctx_check)               ctx_check                   FAIL, 19 s
rows taken in any order (trl_ctx_check)              ctx_check                   FAIL, 17 s
row-0 copy loaded from the register, not the         ctx_check_ref               FAIL, 65 s
load value (trl_ctx_check)
layer-2 view not gated by the target (trl_ctx)       ctx_view                    FAIL, 85 s
STAGE sets the target valid (trl_ctx_commit)         ctx_view                    FAIL, 77 s
the same                                             commit_progress_free        FAIL, 7 s
STAGE keeps CRC_WRITTEN (trl_ctx_commit)             commit_progress_free        FAIL, 67 s
RETURN at j + 6 (trl_ctx_commit)                     commit_progress_seq_free    FAIL, 43 s
staging zeroing from j + 16 (trl_ctx_commit)         commit_progress_bound_free  FAIL, 316 s
staging bank never free (trl_ctx_clear)              commit_progress_clear_free  FAIL, 9 s (on
                                                                                 its helper
                                                                                 clear_wait_ok)
===================================================  ==========================  ==============


Mutation
========

``make mutants``: the 30 rows of ``dv/mutants/mutants.tsv``, one-line RTL faults (deliberate test
bugs) on lines drawn once with shuf across the units, half in control logic; the table's header
holds the draw (seed text, shuf command, commits). Each fault is applied to a scratch copy, never
to ``rtl/``, and the row's test runs on it; the same test runs on the unchanged copy, and a kill
counts only where that run passes.

=================  ======================================================================
part               how
=================  ======================================================================
copy               one schema copy of the small top bench with every fault behind its own
                   select (``+MUTANT=n``, 0 is the design): one build for all rows, without
                   coverage, C++ at -O0; ``--x-initial unique`` kept, as M04 (unwritten ring
                   words no longer read as zero) shows only on a random start
order              each row's test first on the copy with no fault selected, then the eqy
                   proofs and the rows of every unit whose unmutated runs passed; a unit with
                   a failing one is listed as still to come and its rows have no verdict
verdict            killed: the test fails (result line, assertion, ``+MAX_ERRORS=1`` or the
                   bench's cycle watchdog); no verdict: build error, text not found, time-out,
                   crash or a failing unmutated run
survivor           needs an eqy proof run by the target (``dv/mutants/eqy/<id>.eqy``) or a
                   waiver with its reason, at most two; otherwise the target fails
=================  ======================================================================

Last complete run (``make mutants MUT_JOBS=2``, commit 051e10e, empty object cache, this machine
at load 21): 28 killed, 1 equivalent (M19, eqy), 1 waived (M08), 0 survived, 0 without a
verdict; 690 s wall, 884 s CPU (user + sys), of it the build 382 s; the table's result column
holds each row's verdict. The longest runs: i2c_config with one access (unmutated 71 s, M25 60 s,
to the first word written through the pins), M19 on ctx_ops (47 s, survives), ctx_ops unmutated
(46 s) and M19's proof (43 s). On 2 cores that is about 8 minutes (estimated from the CPU time,
not run on 2 cores), inside the 25-minute aim.

Rows whose test moved, text unchanged (the cheapest test of the small bench that kills them):
M11..M14 from the trl_pack unit bench (M12, M13 to smoke, M11, M14 to random_wide +XINGS=500, as
smoke and random 1 give no partial round they change), M23 and M25 from the trl_i2c unit bench
to i2c_config +I2C_ACCESSES=1 (smoke makes no I2C transfer; i2c_partial and i2c_spikes kill both
too but run over 100 s unmutated), M22 from secded to ctx_upset_staging. The complete run before
(clean-clone CI run of commit a57a52c, 8 jobs) gave the same verdicts in 867 s wall and 2,130 s
CPU, 1,090 s of it the trl_i2c unit-bench build. The earlier runs of the day, below, are kept for
their times.

Earlier results (small build, seed 1): ``make mutants MUT_JOBS=2 MUT_BUILDS=1`` built the
small schema copy of commit 9cf38c4 (925 s wall, 468 s CPU at -j2 on the loaded machine; front end
66 s CPU) and was stopped in the I2C unit-bench build (over 14 minutes) to rebuild for M20; the
top-level rows were run on that binary with the runner's command lines.

==========  =====  ======================================================================
result      rows   which
==========  =====  ======================================================================
killed      22     M25 (``make mutants MUT_IDS="M23 M25"``: a_wr_req_match), M01..M07, M09, M10, M15, M17, M18, M20..M22, M24, M26..M30 (and M16 on its old line
                   before main 0cdf8cb, since redrawn and not run); M20 by
                   ``make mutants MUT_IDS=M20`` on commit 9cf38c4 with the checker fix
                   (VOTER_MISMATCH_CNT 0 after the first flip; 401 s wall, 336 s CPU)
equivalent  1      M19 (survives ctx_ops): eqy proved all 1,531 partitions (336 s wall, 219 s
                   CPU, run with the runner's steps on the RTL of commit b5f467c)
waived      1      M08 (survives smoke): seg_lo of lanes 77..79 has no reader; its eqy run was
                   stopped in the partition step after 45 minutes, so a waiver, not a proof
not run     6      M11..M14 (``unit_pack_4``: schema build not reached); M23 (its line continues
                   on the next; mutate.py's schema form for it came after the runs); M16
                   (redrawn after the runs)
==========  =====  ======================================================================

Unchanged runs: every test of the table passed on the copy with ``+MUTANT=0`` except
clear_upset, which fired ``a_clear_fsm_done_zero`` in the context checker at its 56th flip (copy 0
of the clear state flipped in a module CLEAR's step cycle; the checker followed copy 0, now the
voted state). With the fix clear_upset passes (seed 1: 81 flips, VOTER_MISMATCH_CNT 81, 622
frames, 0 mismatches; seed 2 too), as do ctx_wdog_force, ctx_clear_scrub and ctx_clear_offset
(seed 1). 32 runs took 293 s CPU, the longest 58 s (secded).
