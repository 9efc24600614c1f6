=====================================
Trelleborg-AE interface specification
=====================================

What is seen at the ports and registers of ``trl_top``, complete enough to verify from.
Items marked *(not yet built)* are specified here and listed in the README's known issues.

.. contents::
   :local:
   :depth: 1

Builds
======

One package parameter, ``trl_pkg::NUM_MODULES`` (N), selects the build; everything else derives
from it. The small build is compiled with ``+define+TRL_BUILD_SMALL``.

================================================  =======  =======  ==============
item                                              large    small    formal packer
================================================  =======  =======  ==============
modules N                                         12       4        3
MAC lanes (144 per module)                        1,728    576      --
output lanes L, 16 bits per cycle                 4        2        1
link capacity C = 160 L, bits per crossing        640      320      160
guarantee G = floor(C / N)                        53       80       53
latents that always fit K = floor((G - 28) / 6)   4        8        4
context banks (N active + 1 staging)              13       5        --
================================================  =======  =======  ==============

Ports
=====

All inputs are sampled on the rising edge of ``clk_i``; all outputs are driven from flops.

==================  =====  ===========  =====================================================
port                dir    width        meaning
==================  =====  ===========  =====================================================
``clk_i``           in     1            400 MHz, ten cycles per 40 MHz bunch crossing
``rst_ni``          in     1            active low; through three reset synchronizers and a
                                        2-of-3 voter per triplicated copy (one upset resets
                                        no control state), so the internal reset follows
                                        ``rst_ni`` by 2 cycles. Hold low for at least 4 cycles.
                                        With cycle 0 the first whose closing edge samples
                                        ``rst_ni`` high, strobes on cycles 0 and 1 are ignored;
                                        one on cycle 2 or later can lock.
``in_valid_i``      in     N            beat valid, per module
``in_data_i``       in     N x 54       beat: code j of the beat at bits [9j+8 : 9j], j = 0..5
``fc_strobe_i``     in     1            fast-command strobe, one per crossing on phase 0
``fc_code_i``       in     8            fast-command code, valid with the strobe
``lane_data_o``     out    L x 16       lane frame words, lane l at bits [16l+15 : 16l]
``lane_sof_o``      out    1            high on phase 0 of every crossing that carries a frame
``i2c_scl_i``       in     1            I2C clock, asynchronous (Slow control)
``i2c_sda_i``       in     1            I2C data, asynchronous
``i2c_sda_oe_o``    out    1            1 pulls SDA low (open drain)
``i2c_addr_i``      in     7            I2C target address, static strap
``alarm_o``         out    1            OR of the ERR_STATUS sticky bits
==================  =====  ===========  =====================================================

Timing
======

Phase and crossings
-------------------

After reset the block is *unlocked*: inputs are ignored, ``lane_data_o`` is 0 and ``lane_sof_o``
is 0. The first cycle with ``fc_strobe_i`` high and a code of the table (Fast commands; after
reset: Ports, ``rst_ni``) locks the phase (a strobe with another code is ignored and not counted while unlocked): that cycle is phase 0 of
**crossing 0**, its code is acted on, and from then on the phase counts 0..9 and the crossing
number by one at every phase 0. Cycle (k, p) below means phase p of crossing k: the clock period whose closing edge samples the
inputs of that phase. The lock holds until the next reset or a phase restart (below).
``lane_data_o`` and ``lane_sof_o`` stay 0 until crossing 6 of the first lock, as after a relock.

``fc_strobe_i`` and ``fc_code_i`` go into an input register (triplicated) and the lock and phase
flops of trl_fc only; every unit sees the lock from (0, 1). The one effect at the ports: a
context write (CTX_CMD, STAGE_CRC, STAGE_WIN) requested on the locking cycle is refused as one
before the lock.

Module m's frame of **aligned crossing** t is the one that arrived in crossing
t - ALIGN_DELAY[m]. Every module's packet of aligned crossing t leaves in the lane frame sent
during crossing **t + 6**, always: no stage waits, stalls or queues. The block has no
backpressure.

Hand-over schedule
------------------

Frame of aligned crossing t (arrival a = t - ALIGN_DELAY[m]):

===================  ===================  ==================================================
cycle                unit                 work
===================  ===================  ==================================================
(a, 0..7)            port                 beat b on phase b, ``in_valid_i[m]`` high
(a, b+1)             trl_in               beat b written into ring slot a mod 16
(t+1, 1)             trl_in               frame metadata stamped (fast-command event, module
                                          state, CTRL)
(t+1, b)             trl_in               beat b read from slot (t - ALIGN_DELAY[m]) mod 16
(t+2, 1)             trl_in -> trl_mac    48 activations per module (``trl_act_if.valid``)
(t+2, 2)..(t+3, 1)   trl_mac              layer 1: context rows 0..9 on the layer-1 view
(t+3, 5)..(t+4, 4)   trl_mac              layer 2: rows 3..9, 0, 1, 2 on the layer-2 view;
                                          threshold read with row 9 at (t+4, 1)
(t+4, 9)             trl_mac -> trl_fmt   latents and threshold (``trl_lat_if.valid``)
(t+5, 1)             trl_fmt -> trl_pack  packet descriptors (``trl_desc_if.valid``)
(t+6, 0..9)          port                 lane frame words, ``lane_sof_o`` on phase 0
===================  ===================  ==================================================

At ALIGN_DELAY 15 the slot read in crossing t+1 is rewritten in the same crossing; every beat is
read at phase b before its overwrite at phase b+1.

Register writes and state changes
---------------------------------

A register write whose request cycle is on phases 0..8 of crossing j is in force from aligned
crossing j on; one requested on phase 9, from aligned crossing j+1 on. "In force from aligned
crossing j" means: every frame, BC value and fast command of aligned crossing k >= j uses the new
value, every one of k < j the old. (Internally, writes commit at the end of phase 9 and each
aligned crossing k is processed with the values in force during crossing k+1.)

The module state (quarantined, staging select) of frame t is the state at phase 1 of crossing t+1.

A read returns the value in force the cycle after its request: a read requested on phases 0..8
of the crossing of a write returns the old value, one requested on phase 9 the new one. Only one write may be pending: a write requested while an earlier accepted write has not
yet committed is refused with WRITE_BUSY. Clears of ERR_STATUS, ERR_CODE and the counters are
not configuration: they act at once, and the next read sees them. Writes requested before the
lock commit at once.

Status registers (ERR_STATUS, ERR_CODE, the counters) are read at crossing resolution: a read
sees every event, capture and clear of earlier crossings; what it sees of those in its own
crossing is not specified.

Phase restart
-------------

The phase counter is triplicated, and a triplicated shadow (``u_fc.u_phase_due``) loads the phase
due after its own voted value every cycle (its own next-value logic, so a transient there or in
the counter's shows as a jump). A voted phase outside 0..9, or one that differs from the voted shadow (two
copies of either register upset or forced, Test access, to another value: a **phase jump**), is
a *forced value*; so is the 15 that four off-phase strobes on one phase set (Fast commands). The
units see 15 on the cycle of a forced value, whatever the copies hold; that cycle the phase
watchdog trips (Watchdogs, id 4) and the lock drops: from the next cycle the block is unlocked as
after reset, and the next strobe with a code of the table locks it again as crossing 0 of a new
count (a strobe on the
cycle of the forced value is ignored and not counted). No phase other than the one due is ever
acted on, so a jump inside a clear, a COPY or a check pass cuts that work as the table below
gives.

A sender whose strobes move to another phase (or a restart that relocked on a stray strobe)
leaves every later strobe off phase: the fourth in a row on one phase with a code of the table
restarts the block as above, and the strobe after it relocks it: the fifth strobe after the
move (four crossings after the first off-phase one, with a strobe every crossing); a sender
that strobes only for commands waits as many strobes, and none come without strobes. For a run
that restarts the block, from its first off-phase strobe to the relocking one FRAME_ERR_CNT,
ERR_STATUS.FRAME, TRAIN_DROP_CNT and the packer's deficits D and start s are not specified (D
and s are kept at the relock as that window left them), and the commit and clear FSMs step on
the block's own crossings; the outputs are not specified from its first strobe to 3 cycles
after the forced value, then 0 until crossing 6 of the new lock (Outputs until the bound). An
off-phase strobe that belongs to no such run changes nothing but FC_PHASE_ERR_CNT and
ERR_STATUS.FC. BC follows the sender again from the first BCR after a relock. After any restart no
crossing is an orbit boundary until the first BCR is applied, so an ARMED commit swaps at the
first orbit boundary after it, or its watchdog returns it to LOADING (Watchdogs).

======================  ========================================================================
at the new lock         state
======================  ========================================================================
restarted               crossing number; ring (a slot reads as zero codes until written after
                        the lock, no count); BC (BC(0) = 0 unless a BCR); training window;
                        frames in flight are dropped, aligned crossing 0 is the first frame sent
kept                    configuration; a pending register write (commits on the next cycle, as
                        before the lock); banks and module state; commit and clear FSMs (no
                        step while unlocked, step 0 of the new lock is the next; cut work
                        below); counters and status; packer deficits D and start s, as
                        updated by every frame whose allocation (phase 6 of crossing t + 5)
                        came before the forced value
TRAIN_DROP_CNT          counts the training frame being sent at the forced value (whose crossing
                        t + 6 has begun) and those before it, none of the frames in flight behind
                        it
======================  ========================================================================

Work cut by the forced value. The edges from the forced cycle to the relocking strobe make no
step, and nothing of this work runs on them:

=============================  =================================================================
at the forced value            after the relock
=============================  =================================================================
arrival of the cut crossing    beats before the forced cycle as usual (a missing one counts the
                               arrival once in FRAME_ERR_CNT); the forced cycle's beat and later
                               ones are not seen
commit FSM in any state, a     the steps go on: each entry of the Commit timing table, and a
module clear's wait            module clear's start s >= u + 4, comes its number of steps after
                               the last, counting only steps made (a cut check pass: next row)
CHECKING, before the pass's    the pass again in crossing 0: rows 1..9 presented (0, 3)..(1, 1)
last row                       after row 0 as last presented before (0, 3) (the rows presented
                               on (0, 1) and (0, 2) were read unlocked); result at step 1
CHECKING, on the cycle of its  the pass is complete (every row was read): its result at step 1
last row (k+2, 1)
COPY, on or before its last    the copy again from crossing 0: staging rows presented
row's write                    (0, 1)..(1, 2), each written a cycle later (the rows presented
                               on (0, 1) and (0, 2) were read unlocked; rows 9 and 0 come
                               round on (1, 1) and (1, 2))
a clear with rows written and  all ten rows again in crossing 0, row r at the end of (0, r);
not done (CLEAR b, the STAGE   CLEAR_BUSY until then, CLEAR_DONE from (1, 0)
or RETURN zeroing)
a CTX_CMD accepted and its     applied at step 0 of the new lock; a CTX_CMD requested in
step cut                       crossing 0 of the new lock while it waits for step 0 is refused
                               (CMD_REFUSED); otherwise one is checked as usual
a STAGE_WIN write accepted     stored at step 0 of the new lock; a STAGE_WIN write requested
and its step cut               in crossing 0 of the new lock is refused (STAGE_CLOSED)
=============================  =================================================================

Outputs until the bound: the lane frame being sent is cut; ``lane_data_o`` and ``lane_sof_o`` are
not specified on the cycle of the forced value and the 3 after it (for a run of off-phase
strobes, from its first strobe: Phase restart), then 0 until crossing 6 of the
new lock. **Bound**: from crossing 6 of the new lock every lane frame follows the rules
above with the kept state, that is 6 crossings after the relocking strobe (7 crossings after the
forced value when a strobe comes every crossing). No reset is needed.

Input
=====

A beat is 6 nine-bit codes; cell c = 6b + j is code j of beat b. A beat with ``in_valid_i[m]``
low on phase b (0..7) is stored as six zero codes, and the arrival is counted once in
FRAME_ERR_CNT[m]: its missing beats are one event at (a, 9), when the arrival is judged, not at
the beat. ``in_valid_i`` on phases 8 and 9 is ignored. A ring slot not written since
reset reads as zero codes (no count); a slot counts as written once beat 7 of its arrival is
written, at (a, 8). Inputs before the lock are ignored; the beat on the locking cycle is beat 0
of crossing 0. A crossing with no beats at all is an arrival with eight missing beats.

When a TEST command is in force for aligned crossing t, every module's frame t uses the 48 codes
of TEST_PATTERN instead of the ring contents.

Arithmetic
==========

Code and activation
-------------------

Code c: e = c[8:5], m = c[4:0]; value v = m if e = 0, else (32 + m) << (e - 1) (20 bits).

Activation of cell c of module m, with ped, gain = CAL[m][c] and s = 9 + SHIFT_IN[m]:

    d = max(v - ped, 0);  p = d * gain;  act = min((p + 2^(s-1)) >> s, 255)

Map
---

Cells fill three 4 x 4 quadrants of the 8 x 8 map; the quadrant of rows 4..7, columns 4..7 is zero.
With q = c div 16, k = c mod 16: row = k div 4 + 4 [q = 2], column = k mod 4 + 4 [q = 1].

=====  ============  ============
row    col 0..3      col 4..7
=====  ============  ============
0..3   cells 0..15   cells 16..31
4..7   cells 32..47  zero
=====  ============  ============

(cell 0 at (0, 0), cell 3 at (0, 3), cell 4 at (1, 0), cell 16 at (0, 4), cell 32 at (4, 0).)

Neuron arithmetic
-----------------

Every neuron: pre = bias + sum of (8-bit unsigned input x 6-bit signed weight), a 20-bit signed
sum that cannot overflow under the commit range check. Then ReLU, round half up and shift in
unsigned arithmetic, saturate:

    a = max(pre, 0);  y = a if sh = 0, else (a + 2^(sh-1)) >> sh

Layer 1 output is min(y, 255) with sh = SHIFT_L1; a latent is min(y, 63) with sh = SHIFT_L2.

Layer 1: filter f (0..3), output position (oy, ox) (0..3 each), tap r = 3 dy + dx (0..8):
input map position (2 oy + dy, 2 ox + dx); a position with row or column 8 is zero ('same'
padding, stride 2). Output index i = 16 f + 4 oy + ox.

    pre1[i] = bias[f] + sum over r of w1[r][f] * map[2 oy + dy][2 ox + dx]

Layer 2: latent n (0..11): pre2[n] = bias[4 + n] + sum over i = 0..63 of w2[n][i] * out1[i].

Double-precision path (model only): the same network on reals with no rounding: act = min(d *
gain / 2^s, 255), out1 = min(max(pre1, 0) / 2^SHIFT_L1, 255), latent = min(max(pre2, 0) /
2^SHIFT_L2, 63). The accuracy figure (Test plan, Tests: accuracy) is measured with the SIGNED
context rule of the test plan's generator rules, threshold 0, and the accuracy test's
calibration.

Context bank and image
======================

A bank is 10 rows x 18 words; a word is 32 data bits and 7 check bits. The context image is the
180 data words in row-major order (word index 18 r + w), 720 bytes, each word little-endian. Its
CRC-32 is that of IEEE 802.3 as zlib computes it (reflected polynomial 0xEDB88320, initial and
final XOR 0xFFFFFFFF) over the 720 bytes.

=========  ======================================================================
word w     contents of row r
=========  ======================================================================
0          layer-1 weights of tap r: slot f = w1[r][f], f = 0..3; slot 4 zero;
           row 9 all zero
1..16      layer-2 weights of phase r, one per layer-2 lane: lane j = 5 (w - 1) + s
           in slot s
17         parameter word r (below)
=========  ======================================================================

Weight slot s (0..4) of a word is bits [6s+5 : 6s], two's complement; bits [31:30] are reserved.

Layer-2 lane schedule (the constant table of trl_mac): MAC k = 10 j + r runs on lane j at row r;
for k < 768 it is neuron n = k div 64, input i = k mod 64. So w2[n][i] is stored at row
(64 n + i) mod 10, word 1 + (64 n + i) div 50, slot ((64 n + i) div 10) mod 5. Slots with
k >= 768 (lane 76 at rows 8 and 9, lanes 77..79 at every row) are unused and zero. A lane's ten
MACs cover at most two neurons.

=========  ============================================================
param r    contents
=========  ============================================================
0..7       [15:0] bias[2r], [31:16] bias[2r+1], 16-bit two's complement;
           bias[0..3] layer-1 filters, bias[4..15] latents 0..11
8          [3:0] SHIFT_L1, [7:4] SHIFT_L2, [31:8] reserved
9          [5:0] THRESHOLD, [31:6] reserved
=========  ============================================================

The commit range check (Context store operations, Commit) limits every field.

SECDED code
-----------

Codeword = {check[6:0], data[31:0]}. Column h_i of data bit i is the i-th 7-bit value of
weight 3 in ascending order: 7, 11, 13, 14, 19, 21, 22, 25, 26, 28, 35, 37, 38, 41, 42, 44, 49,
50, 52, 56, 67, 69, 70, 73, 74, 76, 81, 82, 84, 88, 97, 98. Check bit j is the XOR of the data
bits i whose h_i has bit j set. The all-zero codeword is valid. Decoding, with syndrome S =
stored check XOR check of stored data: S = 0 clean; S of weight 1 a check-bit error (data
correct, counted as corrected); S = h_i data bit i flipped and corrected; any other S
uncorrectable.

Streams and selects
-------------------

Every bank streams row (phase - 2) mod 10 through its decoders on every cycle. A frame reads
its own bank, or the staging bank when its metadata select is set **and** the triplicated commit
state names its module as target. Frame t reads:

* layer-1 view, cycles (t+2, 2)..(t+3, 1): word 0 of every row, parameter words of rows 0, 1, 8;
* layer-2 view, cycles (t+3, 5)..(t+4, 4): words 1..16 of every row, parameter words of rows
  2..9.

The frame is *poisoned* if any word it reads is uncorrectable and *corrected* if any is
corrected. A poisoned frame's packet is header only with Q set.

Reset and module state
----------------------

After reset every bank is written with zero codewords (one row per cycle over all banks, done
12 cycles after the internal reset ends) and every module is quarantined. Until then the stream's
flags are masked, write-backs are off and health events do not count. A quarantined frame's
packet is header only with Q set.

Context store operations
========================

Timing terms
------------

*Step k* is the clock edge that ends phase 0 of crossing k + 1. At step k the context store
applies the CTX_CMD in force from aligned crossing k (see "Register writes and state changes"),
then its own transition for crossing k; the module state it leaves (quarantined, staging select)
is that of frame k, stamped at (k+1, 1). At most one command is applied per step. BC(k) is the
bunch counter of aligned crossing k.

Commands
--------

CTX_CMD = {[11:8] arg, [3:0] op}; other bits ignored. A command is accepted or refused when
requested (CMD_REFUSED, the refused write changes nothing) and, if accepted, applied at the step
of the aligned crossing it is in force from.

======  ================  ==============================================  ===========================================
op      name              accepted when                                   effect at its step k
======  ================  ==============================================  ===========================================
1       STAGE m           m < N; STATE IDLE or LOADING; no clear busy     TARGET = m, STATE = LOADING; STAGE_CRC = 0,
                                                                          CRC_WRITTEN = 0; staging zeroed during
                                                                          crossing k + 1 (CLEAR_BUSY meanwhile)
2       COMMIT m          STATE LOADING; m = TARGET; no clear busy        STATE = CHECKING
3       ABORT             STATE LOADING, CHECKING or ARMED                from LOADING: STATE = IDLE; from CHECKING
                                                                          or ARMED: STATE = LOADING, RESULT =
                                                                          ABORT_CMD
4       QUARANTINE m      m < N                                           m quarantined from frame k; a commit to m
                                                                          in CHECKING or ARMED is aborted: STATE =
                                                                          LOADING, RESULT = ABORT_QUAR
5       CLEAR b           b = N (staging): STATE IDLE or LOADING; b < N:  bank b zeroed (below); CLEAR_BANK = b,
                          m = b quarantined, no commit to it (STATE       CLEAR_DONE = 0 until done
                          CHECKING .. RETURN with TARGET = b); no clear
                          busy
other                     never
======  ================  ==============================================  ===========================================

A command is checked against the state when it is requested. From the cycle an ABORT or a
QUARANTINE of the target is accepted until its step, the commit cannot enter SWAP; an ABORT
accepted in CHECKING or ARMED returns to LOADING even if a check failure came first.

Commit
------

::

  IDLE -STAGE-> LOADING -COMMIT-> CHECKING -pass-> ARMED -BC = 0-> SWAP -> COPY -> RETURN -> IDLE
                   ^                 | fail (code)     | ABORT, QUARANTINE of m, uncorrectable (code)
                   +-----------------+-----------------+

COMMIT m applied at step k:

* **CHECKING**: staging is read in one pass, rows 0..9 presented (k+1, 2) .. (k+2, 1). It fails
  with CHECK_UNCORR if any staging word is uncorrectable, CHECK_CRC if CRC_WRITTEN is 0 or the
  CRC-32 of the corrected image differs from STAGE_CRC, CHECK_RANGE if the image breaks the range
  check (below); when several apply, the lowest code. The result is applied at step k + 2: fail
  gives STATE = LOADING with RESULT = the code; pass gives ARMED.
* **ARMED**: at the first step j >= k + 3 with BC(j) = 0 (an orbit boundary), SWAP: from frame
  j on, m's frames select staging and m is no longer quarantined (if it was).
* **SWAP, COPY, RETURN**: once the last frame of m with the old select has left S4, staging is
  copied into m's bank in one crossing (the stored codeword, corrected data re-encoded where
  corrected); from a later frame m selects its own bank again; once the last staging-select
  frame has left S4, staging is zeroed, STATE = IDLE and RESULT = COMMITTED (or POISON_SWAPPED,
  below). STATE is IDLE within 16 crossings of the SWAP. The copy is equal to staging, so output
  does not change at COPY or RETURN.
* An uncorrectable staging word seen at any time from CHECKING to RETURN: in CHECKING it fails
  the check if the pass reads it, and seen after the pass (from (k+2, 2)) it aborts at step k + 3
  (ABORT_UNCORR); in ARMED it aborts at the next step (ABORT_UNCORR, STATE = LOADING); from SWAP
  on it records POISON_SWAPPED when seen (RESULT, ERR_CODE) and, as staging is the bank m's newest
  frames select, quarantines m
  (below); the commit runs to IDLE.
* The commit target (the triplicated state that lets m's frames read staging) names m from SWAP
  until RETURN ends. A frame reads staging only when its select is set and the target names its
  module.

Commit timing, SWAP at step j (m the target; output does not depend on the steps after j):

=================  ==============  ======================================================
step               state           effect
=================  ==============  ======================================================
k                  CHECKING        COMMIT applied; check rows presented (k+1, 2)..(k+2, 1)
k + 2              ARMED           check result applied (or LOADING with its code)
j                  SWAP            first step >= k + 3 with BC(j) = 0: frames j.. of m read
                                   staging, m released, target names m
j + 3              COPY            frame j - 1 has left S4; staging rows presented
                                   (j+4, 1)..(j+5, 0) written into m's bank one cycle later
j + 5              RETURN          frames j + 5.. of m read the own bank again
j + 8              RETURN          frame j + 4 has left S4: staging zeroing starts, rows at the
                                   ends of (j+9, 0)..(j+9, 9) (later if a module clear holds
                                   the clear engine)
j + 9              IDLE            first step with the zeroing done; target names none; RESULT
=================  ==============  ======================================================

A command requested on phase 0 of crossing k+1 (the cycle of step k) is checked with the command
of step k applied; whether it sees the FSM's own transition of step k (check result, SWAP,
RETURN, clear end, watchdog) is not specified. No context write (CTX_CMD, STAGE_CRC, STAGE_WIN)
is accepted before the lock, on the locking cycle, while unlocked after a phase restart, or
before the post-reset clear is done (CMD_REFUSED, STAGE_CLOSED). ALIGN_DELAY[m] requested on
that phase 0 after a COMMIT m is refused (ALIGN_ACTIVE). ALIGN_DELAY is accepted before the lock
under its own rule (m quarantined) and commits at once, as every write then.

Range check: every weight slot in [-31, 31] (the value -32 fails), every bias in [-16384,
16383], bits [31:30] of words 0..16, bits [31:8] of parameter word 8 and [31:6] of word 9 zero,
slot 4 of word 0 and row 9 word 0 zero, the unused layer-2 slots zero (lane 76 at rows 8 and 9,
lanes 77..79 at every row).

STAGE_CRC and CRC_WRITTEN change only at a STAGE (cleared) and a STAGE_CRC write. Staging is
zeroed at every STAGE and before RETURN ends, and STAGE_CRC must be written after the STAGE: an image left from an earlier commit can never be committed to another module.

Clear
-----

CLEAR b writes zero codewords into the ten rows of bank b, one row per cycle, and sets CLEAR_DONE
after the last row; until then CLEAR_BUSY is 1 (from the command's step). A clear starting at
step s writes row r at the end of (s+1, r), r = 0..9 (row 0 at the step edge itself);
CLEAR_DONE = 1 and CLEAR_BUSY = 0 from (s+2, 0). Staging clears (CLEAR N, STAGE, RETURN) start at
the command's step; a module clear of bank b at the first step s >= the command's step with
s >= u + 4, u the last frame of b stamped unquarantined. Write-backs to b are off from the command's step until done (during a module clear's wait too). Staging
is cleared in the crossing after the step; a module bank once no unquarantined frame of the
module reads it (frames stamped before the QUARANTINE have left S4), within 6 crossings of the
step: CLEAR_DONE = 1 from (k+2, 0) for CLEAR N and from (k+5, 0) at the latest for a module bank, k
the command's step. Every word of the bank reads zero once CLEAR_DONE is 1, and CLEAR_DONE is never 1 before the
last row is written. Only one clear runs at a time (STAGE and RETURN zero staging the same way,
without touching CLEAR_DONE or CLEAR_BANK).

Scrub and upsets
----------------

Row r of every bank is read at the end of phase r and presented (decoded) on phase (r + 2) mod
10, so every word is read every 10 cycles; before the lock and while unlocked the rows are read
in turn, one a cycle, so the scrub goes on. A corrected word is written back, re-encoded, at the
end of the cycle after its presentation, unless the bank is written in that cycle (clear, copy,
staging write) or the word was written since its read; then the next read retries. An
uncorrectable word is never rewritten except by a clear, a copy or a staging write.

A frame reading a corrected word has C set if CTRL.REPORT_CORRECTED (so a single-bit upset marks
exactly the frame whose view presents it before its write-back); one reading an uncorrectable
word is poisoned (header only, Q).

**Automatic quarantine**: an uncorrectable word presented in crossing c in the bank that frame c
of module m selects (its own bank, or staging when m's frames select it) quarantines m from frame
c (applied at step c); no other module changes state. Frames already stamped are poisoned if
they read the word. An uncorrectable word in a bank no newest frame selects (a quarantined
module's own bank after a SWAP away from it, staging before SWAP) quarantines nothing.

Health events (counted once the post-reset clear is done):

* CORR_CNT[b] (b = 0..N-1 own banks, b = N staging): one count per write-back.
* UNCORR_CNT[b]: one count per row found holding an uncorrectable word, once until that row is
  next written; ERR_STATUS.UNCORR with it.

Watchdogs
---------

A watchdog counts crossings in each hardware-paced state and returns the FSM to a safe state,
with ERR_CODE WATCHDOG (address 0x02D4), ERR_STATUS.WDOG, a count in WDOG_TRIP_CNT and the FSM
id in WDOG_LAST:

======  ==============  ===========================================  ==================================
id      FSM             bound                                        safe state
======  ==============  ===========================================  ==================================
1       commit          CHECKING 4, ARMED ORBIT_LEN + 16, SWAP to    CHECKING, ARMED: LOADING; SWAP..
                        RETURN together 24 crossings                 RETURN: IDLE, target quarantined,
                                                                     own select; RESULT WATCHDOG
2       clear           32 crossings from its step                   clear abandoned, CLEAR_BUSY 0,
                                                                     CLEAR_DONE 0
3       training        TRAIN_LEN + 1 crossings, TRAIN_LEN of the    training off: frames k .. k +
                        window's start k                             TRAIN_LEN train, none after
4       phase           phase counter outside 0..9 or not the phase  unlocked until the next strobe
                        due (a jump), or four off-phase strobes in   (Phase restart)
                        a row on one phase (Fast commands)
5       I2C target      2^20 cycles without SCL edge in a transfer   idle, SDA released
======  ==============  ===========================================  ==================================

The ARMED bound trips at the step ORBIT_LEN + 16 after the step that entered ARMED. LOADING and
IDLE have none. A test forces a stuck state by writing two copies of a triplicated
state register (Test access); that cycle is a voter mismatch like an upset (VOTER_MISMATCH_CNT,
ERR_STATUS.VOTER).

Commit results and errors
-------------------------

A check failure or abort (codes 0x10 .. 0x16) is recorded in CTX_STATUS.RESULT; all of them
except ABORT_CMD also set ERR_STATUS.COMMIT and, if ERR_CODE is 0, capture the code with address
0x0080. RESULT is 0x00 after reset and 0x01 (COMMITTED) after a commit that ran to IDLE cleanly.

Context registers and windows
-----------------------------

=======================  ========================================================================
register                 contents
=======================  ========================================================================
CTX_CMD (WO)             command, above; reads 0
CTX_STATUS (RO)          [2:0] STATE (0 IDLE, 1 LOADING, 2 CHECKING, 3 ARMED, 4 SWAP, 5 COPY,
                         6 RETURN), [7:4] TARGET (0 in IDLE), [8] CRC_WRITTEN, [9] CLEAR_BUSY,
                         [10] CLEAR_DONE, [15:12] CLEAR_BANK, [23:16] RESULT
STAGE_CRC (RW)           CRC-32 of the staged image; written only in LOADING (else STAGE_CLOSED);
                         sets CRC_WRITTEN
CTX_WIN b, word w        own bank b < N, image word w = 18 r + w' (0..179): read only; a write is
                         refused with BANK_ACTIVE (own banks change only by copy, clear and
                         scrub)
STAGE_WIN word w         staging word w: read; written in LOADING while no clear is busy (else
                         STAGE_CLOSED), encoded and stored at the step of its crossing
=======================  ========================================================================

A window read returns the corrected data of the word (the data bits as stored where
uncorrectable), as presented within 10 cycles of the request. Word indices 180..255 are
reserved. Context registers are read at crossing resolution.

Fast commands and bunch counter
===============================

One code per crossing with ``fc_strobe_i`` on phase 0. The sender is to strobe every crossing
(IDLE when it has no command): the restart bounds (Phase restart) and the off-phase rule below
count on it. No strobe still means IDLE, but a sender that strobes only for commands gets no
bound after a restart and no guard against noise strobes in step with the crossing.

A strobe on another phase after the lock is counted in FC_PHASE_ERR_CNT and ignored. Four such
strobes in a row on one phase p, each with a code of the table below and no other such strobe
between them, mean the block has lost the sender's phase: the phase counter shows 15 on the
second cycle after the fourth one's (all three copies of it and of its shadow, so no voter
mismatch), and the block restarts as from a forced value and relocks on the next strobe with a
code of the table (Phase restart). A strobe with a code outside the table (noise) neither counts
in a run nor ends one; any strobe with a code of the table on phase 0 ends it. A trip or unlock
before that cycle cancels the 15 and ends the run. A code outside the table on phase 0 is
counted in FC_CODE_ERR_CNT and ignored (codes are at least Hamming distance 4 apart). No strobe
means IDLE. A command arriving in crossing k acts on aligned crossing k.

==============  =======  ======================================================================
command         code     effect on aligned crossing k
==============  =======  ======================================================================
IDLE            0xA5     none
BCR             0xAA     BC(k) = BCR_VALUE
RESYNC          0x96     packer start s = 0 for crossing k; the deficits D are kept
TEST            0xF0     every module's frame k uses TEST_PATTERN
LINK_RESET      0x55     lane frames of aligned crossings k .. k + TRAIN_LEN - 1 carry
                         TRAIN_WORD, TRAIN_LEN as in force for aligned crossing k (a write
                         inside the window acts from the next LINK_RESET); a LINK_RESET inside
                         the window restarts it; TRAIN_LEN 0 gives none
==============  =======  ======================================================================

BC (12 bits): BC(0) = 0 unless a BCR arrives in crossing 0; BC(k+1) = 0 if BC(k) + 1 >=
ORBIT_LEN, else BC(k) + 1; a BCR overrides. An **orbit boundary** is a crossing with BC = 0
(none after a phase restart until the first BCR: Phase restart).

Packets and lane frame
======================

Packet
------

Per module and frame: n latents survive zero suppression (latent > THRESHOLD); their rank is the
position in value-descending order, lower index first on ties.

==========  =======  =================================================================
field       bits     contents, sent MSB first
==========  =======  =================================================================
header      16       [15:12] module, [11:3] BC[8:0], [2] T truncated, [1] Q quarantined
                     or poisoned, [0] C corrected
presence    12       bit n set when latent n is sent (absent when Q)
latents     6 each   kept latents in ascending index order (absent when Q)
==========  =======  =================================================================

Length L = 16 when Q, else 28 + 6 n (at most 100). T = 0 when Q. C = CTRL.REPORT_CORRECTED and
the frame was corrected, in header-only packets too; with REPORT_CORRECTED clear, single-bit
upsets change no output bit. Every word of the bank counts for the flags, unused slots and row 9
word 0 included; an uncorrectable word is used as read, so a poisoned frame's latents mean
nothing, but only its header is sent.

Packer
------

Per crossing, for each module m:

1. L_m <= G: sent whole, used_m = L_m, x_m = 0. Otherwise m is *overloaded*: used_m = 28 + 6 K,
   and it wants x_m = n_m - K more latents.
2. R = C - sum used_m; q = floor(R / 6) quanta of one latent each.
3. Full rounds: the largest level l with sum over m of min(x_m, l) <= q; every module gets
   min(x_m, l) quanta. p = q - that sum quanta are left (p < ``|P|``). P = the modules with
   x_m > l (still wanting).
4. Partial round (when P is not empty): the p quanta go to the p modules of P with the largest
   deficit D_m, ties in rotated order s, s+1, ..., N-1, 0, ..., s-1.
5. Deficit update: every module of P adds the share p S / ``|P|`` to D_m and every winner subtracts
   S; modules outside P keep D_m. S = lcm(1..N), so the share is an integer:

   ==========================================  =========  =======  ==============
   item                                        large      small    formal packer
   ==========================================  =========  =======  ==============
   S                                           27,720     12       6
   bound B = (N - 1) S / 2 on ``|D_m|``        152,460    18       6
   D_m, two's complement, 2^(w-1) >= N S       20 bits    7 bits   6 bits
   range 2^(w-1) - 1 over B                    3.4        3.5      5.2
   ==========================================  =========  =======  ==============

   D_m is m's fair share of partial quanta (p / ``|P|`` in each partial round it is in) minus the
   quanta it won, in units of 1/S quantum; the deficits sum to 0. D_m saturates at its range, a
   guard that no load reaches (bound below). (A one-bit level served a module that re-enters the
   partial round first every time, and could starve one that is in every round.)

   *Bound.* For every set A of j modules, sum over A of D_m <= B_j = j (N - j) S / 2; j = 1
   and, with the zero sum, j = N - 1 give ``|D_m|`` <= B. By induction over crossings, for any p
   and any tie order: it holds at D = 0. In a partial round let A hold a modules of P, w of them
   winners, so u = a - w losers X of P are in A and y = p - w winners Y are outside it. A loser
   never has a larger deficit than a winner (step 4), so sum over X <= (u / y) sum over Y, and
   the bounds on A \\ X (j - u modules) and A + Y (j + y modules) give sum over A <= B_j -
   u y S / 2 before the round (B_j is concave: its chord from j - u to j + y is u y S / 2 below
   it at j). The round adds a p S / ``|P|`` - w S to A, which is at most u y S / 2 since
   ``|P|`` >= w + u + y and ``|P|`` >= 2 (and at most 0 when u = 0 or y = 0). With one winner per
   round this is the greedy rule of the carpool problem ("Fairness in scheduling", Ajtai,
   Aspnes, Naor, Rabani, Schulman and Waarts; only its summary was read here, and the argument
   above stands without it). Loads reach 2.10 S at N = 12 (the harmonic pattern: all 12 in P with p = 2, then
   those not yet served with p = 1) and 3.13 S in an adversarial search; the formal packer's
   proof ``pack_deficit`` (``make formal``) checks the set bounds for N = 3, unbounded.
6. s advances by one (mod N) every crossing. RESYNC on crossing k makes s = 0 before crossing k
   is allocated and keeps every D_m: the deficits still sum to 0, so a RESYNC forgives no module
   its debt and the fairness figure holds whatever the RESYNC rate. After reset s = 0 and D = 0
   for aligned crossing 0.
7. A module granted g quanta sends its K + g highest-ranked latents; if that drops any, T is set.

The packer runs on every aligned crossing, training ones included.

*Fairness measure.* The requirement's spread of the bits above the guarantee is taken over the
modules that are truncated (over their share) in every crossing of the window; the tests use this
reading. Read with "continuously overloaded" as L > G, no rule can meet it: a module that wants
less than its share is sent whole while the others are cut (loads 12, 5, 4, ..., 4, 1: module 1
gets its whole want of 1 quantum, module 0 four, 73,728 bits apart over 4,096 crossings).

Lane frame
----------

The frame is the packets in module order 0..N-1, concatenated from frame bit 0, zero-filled to
C bits. Frame word w is frame bits 16 w .. 16 w + 15, frame bit 16 w in word bit 15. In crossing
t + 6, lane l carries word p L + l on phase p. A training frame carries TRAIN_WORD (0xC35A) in
every word and its packets are dropped (TRAIN_DROP_CNT counts one per training frame, as its
crossing t + 6 begins).

Registers
=========

32-bit registers at word-aligned 16-bit byte addresses, little-endian over I2C. Reserved bits read 0 and are ignored on write. All configuration is in triplicated,
self-correcting registers.

======================  ==================  ====  ===============================================  =================
address                 name                acc.  fields                                           reset
======================  ==================  ====  ===============================================  =================
0x0000                  ID                  RO    0x54524C31                                       --
0x0004                  BUILD               RO    [7:0] N, [11:8] L, [31:16] C                     --
0x0008                  CTRL                RW    [0] REPORT_CORRECTED                             0
0x000C                  ORBIT_LEN           RW    [11:0]                                           3564
0x0010                  BCR_VALUE           RW    [11:0]                                           0
0x0014                  TRAIN_LEN           RW    [7:0]                                            16
0x0018                  ERR_STATUS          W1C   sticky bits, below                               0
0x001C                  ERR_CODE            RC    [7:0] first error code, [31:16] its address      0
0x0020                  FC_STATUS           RO    [0] locked                                       0
0x0024                  MOD_STATE           RO    [N-1:0] quarantined, [N+15:16] staging select    quarantined all 1
0x0040 + 4k, k = 0..15  TEST_PATTERN        RW    codes 3k, 3k+1, 3k+2 at [8:0], [17:9], [26:18]   0
0x0080                  CTX_CMD             WO    {[11:8] arg, [3:0] op}: Context store ops.       --
0x0084                  CTX_STATUS          RO    state, target, clear, result (same section)      0
0x0088                  STAGE_CRC           RW    [31:0], written only in LOADING                  0
0x0100 + 4m             ALIGN_DELAY         RW    [3:0]; written only while m is quarantined,      0
                                                  no commit to m in CHECKING or ARMED
0x0140 + 4m             SHIFT_IN            RW    [3:0]                                            0
0x0200 + 4m             FRAME_ERR_CNT       RC    [15:0]                                           0
0x0240 + 4b, b = 0..N   CORR_CNT            RC    [15:0], write-backs of bank b (N staging)        0
0x0280 + 4b, b = 0..N   UNCORR_CNT          RC    [15:0], rows found uncorrectable in bank b       0
0x02C0                  FC_CODE_ERR_CNT     RC    [15:0]                                           0
0x02C4                  FC_PHASE_ERR_CNT    RC    [15:0]                                           0
0x02C8                  TRAIN_DROP_CNT      RC    [15:0], training frames                          0
0x02CC                  VOTER_MISMATCH_CNT  RC    [15:0], cycles with a mismatch                   0
0x02D0                  WDOG_TRIP_CNT       RC    [15:0], watchdog trips                           0
0x02D4                  WDOG_LAST           RO    [3:0] FSM id of the last trip                    0
0x1000 + 0x100 m + 4c   CAL                 RW    [9:0] PEDESTAL, [25:16] GAIN (512 = 1.0)         ped 0, gain 512
0x4000 + 0x400 b + 4w   CTX_WIN             RO    own bank b < N, word w < 180; write BANK_ACTIVE  --
0x7C00 + 4w             STAGE_WIN           RW    staging word w < 180, written only in LOADING    --
======================  ==================  ====  ===============================================  =================

RO: write refused (READ_ONLY), except CTX_WIN, whose writes give BANK_ACTIVE. W1C: write 1
to clear a bit. RC: any write clears. Counters are 16-bit, saturating, triplicated. VOTER_MISMATCH_CNT counts the cycles in which the copies of
any triplicated register differ: one per single-copy upset (the voter rewrites the copy on the
next edge) and per two-copy write (Test access); upsets in one cycle count once, upsets in
different cycles once each, whichever units they are in. An address not in the table, or marked
*(not yet built)*, is reserved: a write is refused (RESERVED_ADDR), a read returns 0, answers
``rsp_ok`` = 0 with READ_RESERVED and records it as a refusal does (ERR_STATUS.REG, ERR_CODE). Unaligned addresses and per-module registers
of modules N and above are reserved. When several refusals apply, the lowest code is given.

Refusals
--------

A refused write changes nothing, answers ``rsp_ok`` = 0 with its code (NACK on I2C), sets
ERR_STATUS.REG and, if ERR_CODE is 0, captures code and address in ERR_CODE. Codes:

======  =====================  ===========================================================
code    name                   cause
======  =====================  ===========================================================
0x01    RESERVED_ADDR          write to a reserved address
0x02    READ_ONLY              write to a read-only register (CTX_WIN: BANK_ACTIVE)
0x03    ALIGN_ACTIVE           ALIGN_DELAY write to a module not quarantined, or with a commit to it in CHECKING or ARMED
0x04    WRITE_BUSY             a write requested while an earlier accepted write has not committed
0x05    PARTIAL_STOP           partial word at STOP (ERR_STATUS.I2C, not REG)
0x06    PARTIAL_RSTART         partial word at repeated START (ERR_STATUS.I2C, not REG)
0x07    BANK_ACTIVE            write to an own (active) context bank
0x08    STAGE_CLOSED           staging word or STAGE_CRC write outside LOADING or while a clear is busy
0x09    CMD_REFUSED            CTX_CMD not allowed in the present state
0x0A    READ_RESERVED          read of a reserved address (returns 0)
0x10    CHECK_UNCORR           commit check: uncorrectable staging word
0x11    CHECK_CRC              commit check: CRC-32 differs from STAGE_CRC, or STAGE_CRC not written
0x12    CHECK_RANGE            commit check: range
0x13    ABORT_CMD              commit aborted by ABORT (CTX_STATUS.RESULT only)
0x14    ABORT_QUAR             commit aborted by QUARANTINE of its target
0x15    ABORT_UNCORR           armed commit aborted: uncorrectable staging word
0x16    POISON_SWAPPED         uncorrectable staging word after SWAP: target quarantined
0x20    WATCHDOG               an FSM watchdog tripped (WDOG_LAST has its id)
0x21    I2C_TIMEOUT            I2C transfer held beyond its bound (ERR_STATUS.I2C and WDOG, not REG)
======  =====================  ===========================================================

ERR_STATUS bits: [0] REG refusal, [1] FC invalid or off-phase command, [2] FRAME missing beat,
[3] VOTER mismatch, [4] UNCORR, [5] COMMIT, [6] WDOG, [7] I2C partial word or time-out.
``alarm_o`` is their OR. Events before the post-reset clear is done raise nothing. When
ERR_CODE is 0 and several errors arrive in one cycle, it takes the first of: register-bus
refusal, refused context read, I2C target report, commit or watchdog code; the others set only
their ERR_STATUS bits.

Slow control
------------

Fast-mode Plus I2C target, 7-bit address ``i2c_addr_i``; general call and other addresses get no
ACK. No clock stretching. Line conditioning (cycles of the core clock; a level below is the
filtered one):

* SCL and SDA pass the two-flop synchronizer and a filter that takes a new level after 24 equal
  samples (60 ns; a 50 ns spike is rejected); SDA is seen 4 cycles behind SCL.
* Out of reset each filter takes its line's first level, once it has 24 equal samples, with no
  edge. A transfer under way when reset ends is not joined: the target waits for a START (one
  whose SDA edge comes within about 60 ns of the end of reset is not seen).
* An SDA edge while SCL is high is a START (SDA falls) or a STOP (SDA rises) only if SCL stays
  high for the next 48 cycles; it takes effect on the 48th. An SCL fall within them makes it a
  data change. A second SDA edge within them makes the first take effect at once; the second
  waits its own 48.
* At the pins: an SDA change is data when SCL is low at the pin within about 130 ns after it,
  a ringing fall counted from its last pulse (each under 60 ns); this is the target's internal
  SDA hold. A START, repeated START or STOP needs SCL high at the pin for about 130 ns after its
  SDA edge. An SDA change 50 ns (tSU;DAT) before an SCL rise, SDA then steady, is sampled by it.

Transfers:

* Write: [address W] [pointer hi] [pointer lo] [d0] [d1] ...; the 16-bit byte pointer is loaded
  with its low byte. Bytes 0..2 of a word are ACKed; byte 3 sends the word {d3, d2, d1, d0} as
  one register-bus write and is ACKed with its answer (NACK when refused, with the refusal's
  code). The pointer moves on by 4 either way.
* Read: [address R] returns the words from the pointer, each snapshot by one register-bus read
  just before its byte 0 is sent (a refused read sends 0); after [address W] [pointer hi]
  [pointer lo] a repeated START with R reads from that pointer.
* A transfer ending inside a word leaves the pointer at that word: 1..3 bytes of a write at STOP
  record PARTIAL_STOP, at a repeated START PARTIAL_RSTART, with the word's address, and nothing
  is written. A byte counts once its ACK slot opens (the SCL fall that ends its bit 0; for byte 3
  the word is then sent): a byte cut by STOP or START before that is dropped, so a cut inside
  byte 0 records nothing and one inside byte 3, its 8 bits in or not, is a partial word. An
  unaligned pointer addresses reserved words.
* Timing at the pins: a write's register-bus request follows by 25..26 cycles the SCL fall that
  ends bit 0 of byte 3 (the start of its ACK slot); a read's, the SCL fall that ends the ACK
  slot before the word's byte 0. The answer drives SDA 2 cycles after ``rsp_valid``. A word is
  read when its byte 0 is due, so a controller that ACKs its last byte before STOP (instead of
  NACK) has caused one more read.
* A context write (CTX_CMD, STAGE_CRC, STAGE_WIN, ALIGN_DELAY) whose request falls on phase 0 of
  a step's crossing may get either answer (Context store operations); the answer given is final.
* The shift register, held bytes and read snapshot are single copies with a parity bit per
  byte: a parity failure at byte 3 NACKs the word with no request and no code; at the pointer's
  low byte the rest of the transfer is NACKed. Either is counted in VOTER_MISMATCH_CNT.
* Watchdog (id 5): 2^20 cycles without an SCL edge inside a transfer to this target (from the
  ACK of a matching address to STOP or the next START) release SDA,
  return the target to idle and record I2C_TIMEOUT with the word's address (WDOG_TRIP_CNT,
  WDOG_LAST 5, ERR_STATUS.WDOG and I2C).

Register bus
------------

Inside ``trl_i2c`` the bus engine drives the register file through ``trl_reg_if`` (instance
``reg_bus``): a request (``req_valid`` one cycle, ``req_write``, ``req_addr``, ``req_wdata``)
gets one response (``rsp_valid`` one cycle, ``rsp_ok``, ``rsp_err``, ``rsp_rdata``) within 16
cycles (writes and configuration reads within 4; context registers and windows take longer); the
next request waits for it. A read returns the value in force.

Test access
===========

Tests reach the block by these hierarchical names (a backdoor; each test that uses it says why):

* register bus: force ``trl_top.u_i2c.reg_bus.req_*`` for one cycle, read ``rsp_*``;
* bank b (0..N-1 own banks, N staging), row r, word w: ``trl_top.u_ctx.g_bank[b].u_bank.mem_q[18 r + w]``,
  a 39-bit codeword {check, data};
* module state: ``trl_top.u_ctx.u_quarantine.copy_q[i]`` and ``trl_top.u_ctx.u_sel_staging.copy_q[i]``,
  i = 0..2, N bits each, bit m for module m; write all three copies;
* a bank load is seen by the frames in flight: tests quarantine the module, wait 6 crossings,
  load, and release it no earlier than the next crossing;
* a bank load or flip is a deposit into the array, not a write: a scrub write-back already under
  way (its row read before the deposit) writes its corrected old word over the deposited one, at
  the end of the cycle after the word's presentation;
* commit target: ``trl_top.u_ctx.u_commit_target.copy_q[i]``, i = 0..2, {valid, module}; write
  all three copies. The commit FSM loads the target and the module-state registers only when it
  changes them (commands, SWAP, RETURN, automatic quarantine), so a backdoor value stands until
  then; tests that set them by backdoor keep the commit FSM in IDLE;
* commit FSM state: ``trl_top.u_ctx.u_commit.u_state.copy_q[i]``, STATE encoding of CTX_STATUS;
  clear FSM: ``trl_top.u_ctx.u_clear.u_state.copy_q[i]``; writing two copies forces a state
  (watchdog tests);
* triplicated registers (three copies ``copy_q[0..2]`` each), for upset tests:
  ``u_fc.u_fc_in`` ({strobe, code[7:0], phase[3:0]} of the previous cycle, phase 0 while
  unlocked), ``u_fc.u_run`` (off-phase run {length[2:0], phase[3:0]}), ``u_fc.u_phase``, ``u_fc.u_phase_due``,
  ``u_fc.u_bc_synced`` (a BCR applied since the last restart),
  ``u_fc.u_evt``, ``u_mac.g_xmeta[i].u_xmeta`` (i = 0..3),
  ``u_fmt.u_s1_xmeta``, ``u_fmt.u_s2_xmeta``, ``u_pack.u_cap_flags``,
  ``u_pack.u_alloc.u_start``, ``u_pack.u_alloc.u_deficit`` (the deficits D_m, w bits each at
  [w m + w - 1 : w m]), the allocation's P, p, order, winners and share ``u_pack.u_alloc.u_wanting``,
  ``u_spare``, ``u_order`` (bit m (m - 1) / 2 + j set when j < m is served before m), ``u_win``,
  ``u_share``, ``u_i2c.u_regfile.u_ctrl.u_reg``,
  ``u_i2c.u_regfile.u_orbit_len.u_reg``, ``u_i2c.u_regfile.g_module[m].g_cell[c].u_cal.u_reg``,
  ``u_health.g_cnt[i].u_cnt``, all under ``trl_top``; flip one bit of one copy;
* the rest of the slow-control and health state, for upset tests (``copy_q[0..2]`` each):
  under ``trl_top.u_i2c.u_regfile`` ``u_was_locked``, ``u_err_code``, ``u_pend``,
  ``u_cmd_commit``, ``u_ctx_rd``, ``u_stage_valid``, ``u_bcr_value.u_reg``,
  ``u_train_len.u_reg``, ``g_test_pattern[k].u_reg.u_reg``, ``g_module[m].u_align_delay.u_reg``,
  ``g_module[m].u_shift_in.u_reg``; under ``trl_top.u_i2c.u_target`` ``u_ctl``, ``u_wdog``,
  ``u_err``, ``u_scl.u_filt``, ``u_sda.u_filt``; under ``trl_top.u_health`` ``u_async``,
  ``u_wdog_last``, ``u_err_status``, ``g_cnt[i].u_cnt`` for i = 0..3N+6 (one per counter of the register
  map); the clear FSM ``trl_top.u_ctx.u_clear``: ``u_state``,
  ``u_job``, ``u_report``, ``u_row``, ``u_wdog``, ``u_drain``;
* the I2C target's held bytes of the word being received (single copy, a parity bit per byte,
  Slow control): ``trl_top.u_i2c.u_target.held_q[l]``, l = 0..2; flip one bit;
* watchdog forcing (write two copies): ``u_fc.u_train_left`` (training crossings left);
* a two-copy write (a forced state, the training counter, a phase restart) of a value the third
  copy does not hold is one cycle of voter mismatch, counted as an upset is (Registers);
* phase restart: write ``trl_top.u_fc.u_phase.copy_q[0]`` and ``copy_q[1]`` (or the same two
  copies of ``u_fc.u_phase_due``) with one value other than the phase due, in 0..15, between two
  clock edges; the voted ``q_o`` shows it until the next edge (the cycle of the forced value),
  when the copies reload from the design. Timing, Phase restart, gives the outputs and the bound;
  no reset afterwards;
* reset tree (upset tests): synchronizer k = 0..2 ``trl_top.g_rst[k].u_sync.sync_q``, its 2-of-3
  voter (the reset of TMR copy k) ``trl_top.g_rst[k].u_vote.rst_no``, the single-copy reset
  voter ``trl_top.u_rst_vote``;
* reset clear done: ``trl_top.u_ctx.clear_done``, high from 12 cycles after the internal reset
  ends (10 row writes and the 2-cycle stream); load banks after it.
