/* Trelleborg-AE transaction-level reference model, called from the testbench over DPI-C.
 * Written from the interface specification only. Crossing numbers count from the locking strobe
 * (crossing 0). */

/* Timing the model assumes (calls in simulation time order; x = the crossing of a call):
 * - inputs, strobes and register accesses of crossing x are given during crossing x, or at the
 *   latest within 32 crossings; trl_model_frame/latents/grants(t) are asked from crossing t+1 on
 *   (normally t+6, when the frame leaves); module state and bank events are given before the
 *   frames they affect are asked for. An arrival with no trl_model_input call is an arrival
 *   with every beat invalid (counted in FRAME_ERR_CNT, zero codes).
 * - events are counted at crossing resolution: a missing beat of arrival a and an invalid or
 *   off-phase strobe of crossing a by the end of crossing a; a training frame of aligned
 *   crossing t by the end of crossing t+5. A counter or ERR_STATUS read (or trl_model_alarm) in
 *   crossing x sees the events counted by the end of crossing x-1. The hardware may count a few
 *   cycles either side: read counters and ERR_STATUS only where no event falls in crossings
 *   x-1..x (for training frames, t+1..t+7).
 * - a register write requested on phases 0..8 of crossing j (phase 9: j+1) commits at the end
 *   of that crossing: reads return the old value until then, and a counter or status clear
 *   wipes what was counted up to that crossing. WRITE_BUSY: a second write requested in the crossing
 *   of an accepted one (a refused write does not count; a phase-9 write and one of the next
 *   crossing are both accepted, both in force from the next crossing, applied in request
 *   order). Writes before the lock commit at once, are in force from crossing 0, never busy. A refusal sets ERR_STATUS.REG and
 *   ERR_CODE at once, and their clears (ERR_CODE, ERR_STATUS.REG) act at once: a refusal
 *   requested after a clear is captured, in the same crossing too.
 * - module state given for aligned crossing t counts as set at phase 2 of crossing t: MOD_STATE
 *   reads and the ALIGN_DELAY check on (j, p) use the state of aligned crossing j for p >= 2,
 *   j-1 for p < 2, and before the lock that of aligned crossing 0.
 * - the lock comes after the post-reset bank clear is done. */
#ifndef TRL_MODEL_H
#define TRL_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Forget everything: the state right after reset (all banks zero, all modules quarantined,
 * registers at reset values, unlocked). num_modules is 12, 4 or 3. */
void trl_model_reset(int num_modules);

/* Fast command strobed on phase 0 of crossing xing (the first call with a code of the table is
 * the lock, xing 0). Codes outside the table are counted and ignored after the lock; before it
 * (and while unlocked after a restart) they are ignored and not counted, and do not lock. */
void trl_model_fc(int xing, int code);
/* Strobe with code on phase 1..9 of crossing xing after the lock: counted only. Strobes are
 * given in time order (a crossing's phase-0 strobe first). Four in a row on one phase with a code
 * of the table, no other such strobe between (crossings without a strobe and strobes with a code
 * outside the table, on any phase, do not break the run; a phase-0 strobe with a code of the
 * table does), restart the block on the second cycle after the fourth (Fast commands): as
 * trl_model_phase_restart on that cycle, without the voter mismatch. The restart is applied by
 * the first call given for that cycle or later, and by the next trl_model_fc of the new count
 * (the relock); a strobe on that cycle is ignored. */
void trl_model_fc_offphase(int xing, int phase, int code);
/* 1 while such a restart is due: *xing, *phase get its cycle in the present count. */
int trl_model_restart_due(int *xing, int *phase);

/* Arrival of module m in crossing xing: codes[48] as driven (beats with a low valid bit are
 * replaced by zero codes inside the model), valid_mask bit b = in_valid_i on phase b. */
void trl_model_input(int xing, int module, const int *codes, int valid_mask);

/* Register bus access requested on (xing, phase). Returns rsp_err (0 = accepted / defined read);
 * *rdata gets the read value. Writes in force per "Register writes and state changes". */
int trl_model_reg_write(int xing, int phase, int addr, unsigned int data);
int trl_model_reg_read(int xing, int phase, int addr, unsigned int *rdata);

/* Slow control: an event of the I2C target itself, in cycles (xing, phase) .. + slack:
 * PARTIAL_STOP / PARTIAL_RSTART (a write transfer ending 1..3 bytes into the word at addr) or
 * I2C_TIMEOUT (watchdog id 5 while the word at addr was due). ERR_STATUS.I2C (time-out: and
 * WDOG, WDOG_TRIP_CNT + 1, WDOG_LAST 5), ERR_CODE {addr, code} if it is 0; reads whose crossing
 * window meets the slack are masked by trl_model_read_care. Only after the lock. */
void trl_model_i2c_event(int xing, int phase, int slack, int code, int addr);

/* Test access: bank b (0..N-1 own, N staging) holds these 180 data words from now on
 * (codewords as the SECDED encoder gives them): trl_model_bank_load_at(newest crossing given,
 * phase 0), before the lock part of the state at crossing 0. */
void trl_model_bank_load(int bank, const unsigned int *data);
/* Test access: flip codeword bits of bank b, word index 18 r + w (bit 0..38 of {check, data}),
 * at crossing resolution: the same as trl_model_bank_flip_at(xing, 0, ...) (if the model has
 * already passed (xing, 0), at its next cycle). The scrub rules apply: a single flip is written
 * back within a crossing, so its C flag falls on one frame of the few in flight. */
void trl_model_bank_flip(int xing, int bank, int word, unsigned long long mask39);
/* Test access: module state for frames of aligned crossing xing on. */
void trl_model_module_state(int xing, int module, int quarantined, int sel_staging);

/* Expected lane frame of aligned crossing xing (sent in crossing xing + 6): words[LINK_WORDS]
 * 16-bit values in frame order (word w goes on lane w mod L, phase w div L). Returns 1 when the
 * frame is a training frame. All inputs up to crossing xing must have been given. */
int trl_model_frame(int xing, unsigned int *words);

/* Per module of aligned crossing xing: the 12 hardware latents and the double-precision ones. */
void trl_model_latents(int xing, int module, int *latents, double *reals);

/* Packer decisions of aligned crossing xing: per module, the packet length sent (bits), whether
 * it was overloaded (L > G), and the quanta granted above the guarantee. Training frames report
 * the decisions of the dropped packets. */
void trl_model_grants(int xing, int *length, int *overloaded, int *granted);

/* Deficits D_m (in 1/S quantum) after aligned crossing xing is allocated; 0 for a crossing the
 * model has not processed. */
void trl_model_deficits(int xing, int *deficit);

/* The packer alone, for the trl_pack unit test: one crossing from packet descriptors, with its
 * own start s and deficits D kept between calls (trl_model_pack_reset clears them).
 * Per module m: latents[12 m + n], present[12 m + n] (0/1, latent > threshold), header_only[m],
 * c_flag[m]. Fills words[LINK_WORDS]; returns 1 for a training frame (then every word is
 * TRAIN_WORD). granted[m] gets the quanta above the guarantee. */
void trl_model_pack_reset(int num_modules);
int trl_model_pack_frame(int resync, int train, int bc, const int *latents, const int *present,
                         const int *header_only, const int *c_flag, unsigned int *words,
                         int *granted);

/* SECDED encoder of the specification: the 7 check bits of data. */
int trl_model_secded_check(unsigned int data);
/* CRC-32 of a 180-word image as the specification defines it. */
unsigned int trl_model_image_crc(const unsigned int *data);

/* ---- additions (not used by the first testbench) ---- */

/* Bank b holds these 180 data words from cycle (xing, phase) on, a backdoor deposit seen by the
 * read at the end of that cycle, like a flip: earlier flips of the bank are overwritten, and a
 * scrub write-back already under way (its row read before the deposit) writes its word over it. */
void trl_model_bank_load_at(int xing, int phase, int bank, const unsigned int *data);
/* Module named as target by the commit state from aligned crossing xing on; -1 (after reset)
 * names none, so no frame reads the staging bank until a test sets it. */
void trl_model_commit_target(int xing, int module);
/* alarm_o as seen in crossing xing after the register accesses given so far (OR of ERR_STATUS,
 * same timing as an ERR_STATUS read in that crossing). */
int trl_model_alarm(int xing);
/* SECDED decoder: *data gets the corrected data; returns 0 clean, 1 corrected, 2 uncorrectable. */
int trl_model_secded_decode(unsigned long long codeword39, unsigned int *data);
/* CRC-32 (IEEE 802.3, zlib) of count bytes. */
unsigned int trl_model_crc32(const unsigned char *bytes, int count);
/* Code value (20 bits) and activation of one cell. */
int trl_model_code_value(int code);
int trl_model_activation(int code, int pedestal, int gain, int shift_in);

/* ---- context store operations (spec "Context store operations") ----
 *
 * Time: cycle (x, p) = phase p of crossing x, counted t = 10 x + p. Step k = the edge ending
 * (k+1, 0). The context store (banks, scrub, commit and clear FSMs, module state) is simulated
 * cycle by cycle, lazily, never past the newest time given (register accesses, flips, fast
 * commands, inputs) except when a frame is asked for: trl_model_frame(t) and friends run it on to
 * (t+4, 4). Deposits and backdoor state must be given before the model has passed their time
 * (late ones are applied at its next cycle or step, with a warning).
 *
 * Through trl_model_reg_write / trl_model_reg_read (no new call):
 * - CTX_CMD, STAGE_CRC, STAGE_WIN, ALIGN_DELAY writes are checked against the context state as a
 *   read requested on the same cycle sees it; the accepted ones are in force by the register
 *   rule: STAGE_CRC is stored when the write commits (end of phase 9, so a phase-9 read sees it);
 *   STAGE_WIN (stored at the end of the step cycle) and CTX_CMD are applied at the step of the
 *   crossing they are in force from, the command before the FSM's own transition. A request on
 *   (k+1, 0), the cycle of step k, sees step k's command (so ALIGN_DELAY[m] after COMMIT m is
 *   ALIGN_ACTIVE); the model also lets it see the FSM's own transition of step k (check result,
 *   SWAP, RETURN, watchdog, automatic quarantine); the spec leaves that part open
 *   (write_settled 0 where it changes the answer). No context write is
 *   accepted before the lock (CTX_CMD CMD_REFUSED, STAGE_WIN / STAGE_CRC STAGE_CLOSED; the lock
 *   comes after the post-reset clear). Refusal codes: lowest of RESERVED_ADDR, READ_ONLY,
 *   ALIGN_ACTIVE, WRITE_BUSY, BANK_ACTIVE, STAGE_CLOSED, CMD_REFUSED.
 * - CTX_STATUS, STAGE_CRC, windows: the value at the request; CLEAR_BUSY and CLEAR_DONE fixed
 *   from the cycle after their edge, the other CTX_STATUS fields at crossing resolution (a step k
 *   change open for reads in crossing k+1); CORR_CNT, UNCORR_CNT, WDOG_TRIP_CNT, WDOG_LAST,
 *   ERR_STATUS bits 4..6 at crossing resolution. Mask the compare with trl_model_read_care.
 * - commit, by the commit timing table: CHECKING checks the staging rows presented
 *   (k+1,2)..(k+2,1); result at step k+2 (lowest of CHECK_UNCORR, CHECK_CRC, CHECK_RANGE).
 *   ARMED: an uncorrectable staging word presented in crossing j aborts at step j (ABORT_UNCORR,
 *   before a SWAP); otherwise SWAP at the first step j >= k+3 with BC(j) = 0 unless an ABORT or
 *   a QUARANTINE of the target was accepted by then and is not yet applied. COPY at step j+3:
 *   staging rows presented (j+4,1)..(j+5,0) written into m's bank a cycle later (corrected data
 *   re-encoded, the raw codeword where uncorrectable); RETURN at j+5 (frames j+5.. read the own
 *   bank); staging zeroing from step j+8, rows at the ends of (j+9, 0)..(j+9, 9) (or from the first
 *   step after j+8 with the clear engine free); IDLE at the first step with the zeroing done,
 *   j+9 (RESULT COMMITTED, or POISON_SWAPPED if an uncorrectable staging word was presented in
 *   crossings j+1..IDLE).
 * - clear engine: a clear starting at step s writes row r at the end of (s+1, r) (row 0 at the
 *   step edge itself); CLEAR_BUSY from the command's step, 0 (and CLEAR_DONE 1 for CLEAR) from
 *   (s+2, 0). STAGE, CLEAR N, RETURN: s = the command's (transition's) step. CLEAR b < N: the
 *   first step s >= the command's step with s >= u + 4, u the last frame of b stamped
 *   unquarantined. Write-backs to the bank are off while CLEAR_BUSY (a module clear's wait
 *   included: left open).
 * - scrub: row r of every bank read at the end of phase r (a flip deposited during that cycle is
 *   seen, a hardware write at that edge is not), shown on (r+2) mod 10; the corrected words of
 *   a row written back in one row write at the end of the next cycle unless the bank is written
 *   in that cycle or the word was written since its read (the next read retries). Frame t reads
 *   word (r, w) in its layer-1 view at the read (t+2, r) [w = 0; w = 17 of rows 0, 1, 8], in its
 *   layer-2 view at (t+3, r) for r >= 3, (t+4, r) for r <= 2 [all other words]; data and C /
 *   poison come from those reads.
 * - automatic quarantine: an uncorrectable word presented in crossing c in the bank that m's
 *   frame c reads (state after step c's command and transition) quarantines m at step c.
 * - counts: CORR_CNT[b] one per row write-back; UNCORR_CNT[b] and ERR_STATUS.UNCORR once per row
 *   found uncorrectable, at its presentation, until a clear, copy or staging write writes that
 *   row (a presentation of a read older than that write does not count; write-backs and
 *   backdoor loads do not re-arm the row; a write in the cycle the row is found leaves the count
 *   open).
 * - commit watchdog: trips at the step where the state's class (CHECKING; ARMED; SWAP..RETURN)
 *   has been held 4, ORBIT_LEN + 16 (in force for that step's crossing), 24 steps since it was
 *   entered; CHECKING, ARMED to LOADING with RESULT WATCHDOG; SWAP..RETURN to IDLE, target
 *   quarantined, own select; ERR_CODE 0x20 at 0x02D4, ERR_STATUS.WDOG, WDOG_TRIP_CNT + 1,
 *   WDOG_LAST 1 (reads and writes open one step either side). Reached only with a forced state
 *   (trl_model_commit_force) or, for ARMED, with BC kept off 0.
 * - left open (read_care / write_settled): a write-back due while a module clear waits (the word
 *   and CORR_CNT of that bank); staging words and counts, CTX_STATUS and STAGE / CLEAR
 *   commands while RETURN's zeroing waits for a module clear; STAGE_CRC and CRC_WRITTEN from SWAP
 *   until the next STAGE. Frames cannot be masked: tests keep flips out of a bank whose module
 *   clear is waiting.
 * - async errors (commit codes except ABORT_CMD at 0x0080, WATCHDOG at 0x02D4) set their
 *   ERR_STATUS bit and are captured in ERR_CODE at the step if ERR_CODE is 0. */

/* Backdoor flip of codeword bits of bank b (0..N-1 own, N staging), word 18 r + w, deposited
 * during cycle (xing, phase): seen by the read at the end of that cycle and later (a write-back
 * of the word already under way overwrites it). */
void trl_model_bank_flip_at(int xing, int phase, int bank, int word, unsigned long long mask39);

/* Bits of the value trl_model_reg_read gave for a read requested on (xing, phase) of addr that
 * the spec fixes (1 = compare, 0 = either value allowed). Call it once the model has been given
 * time up to 13 cycles after the request (e.g. at the response or a crossing later); earlier
 * calls treat events not yet given as none. All ones for registers with no open window. */
unsigned int trl_model_read_care(int xing, int phase, int addr);

/* 1 when the answer (accepted, or which refusal; for ABORT also whether from LOADING or from
 * CHECKING / ARMED) to this write requested on (xing, phase) is fixed by the spec and the
 * model's; 0 inside a window it leaves open: on phase 0 of crossing k+1 where step k's own
 * transition changes the answer (a QUARANTINE of the target on the cycle of a SWAP
 * step too), around a watchdog trip, while RETURN's zeroing waits for a module clear, on the
 * cycle of a forced commit state and the next. Call it before trl_model_reg_write for the same
 * request; no side effect. */
int trl_model_write_settled(int xing, int phase, int addr, unsigned int data);

/* Frame of aligned crossing xing, module m, as the model sees it: info[0] quarantined (state
 * stamped at (xing+1, 1)), info[1] bank read (m or N for staging), info[2] corrected (any word
 * of its views corrected), info[3] poisoned (any uncorrectable). */
void trl_model_frame_info(int xing, int module, int *info);

/* CTX_STATUS as the model leaves it at step k (its own choice inside open windows). Steps up to
 * the newest time given. */
unsigned int trl_model_ctx_status_at(int step);

/* Aligned crossing j of the newest SWAP (m's frames read staging from frame j), -1 if none;
 * *module gets m. */
int trl_model_last_swap(int *module);

/* Test access: two copies of u_commit.u_state written to state (CTX_STATUS STATE encoding, 0..7)
 * during cycle (xing, phase), the same convention as trl_model_bank_flip_at: the edge ending that
 * cycle and later see it. The first step that sees it counts as the first in the state. IDLE and
 * LOADING behave as usual; any other value does not progress (no check, SWAP, copy, abort on an
 * uncorrectable word or POISON_SWAPPED record) and waits for its watchdog: CHECKING 4 steps,
 * ARMED ORBIT_LEN + 16, SWAP..RETURN and 7 24, i.e. trips at the step where that many steps have
 * seen it. Commands still act on it (ABORT, QUARANTINE of the target). A state other than the
 * present one is a cycle of voter mismatch (trl_model_voter_mismatch). Not predicted: RESULT
 * after a SWAP..RETURN trip (the table names WATCHDOG only for CHECKING and ARMED). */
void trl_model_commit_force(int xing, int phase, int state);

/* Test access, phase restart: two copies of the phase counter forced outside 0..9 (or a jump,
 * trl_model_phase_upset) on cycle (xing, phase), given right after that cycle is driven and
 * before any call of a later cycle.
 * Restarted: crossing count (the next trl_model_fc is crossing 0 of the new lock), ring (arrivals
 * of the old count read as zero codes), BC, training window; frames whose allocation (phase 6
 * of crossing t + 5) is not before the forced cycle are dropped. Kept: configuration (a pending
 * write commits at once), banks, module state, commit and clear FSMs (no step from the forced
 * cycle's edge to the relocking strobe's; their step counts hold), counters and status,
 * packer D and s. The trip: WDOG_LAST 4, WDOG_TRIP_CNT + 1, ERR_STATUS.WDOG, ERR_CODE WATCHDOG
 * at 0x02D4 if 0; the forced copies: a cycle of voter mismatch. A strobe on the
 * forced cycle is ignored and crossing xing's beats from phase on are not seen (no count); an
 * off-phase strobe must not be given on that cycle. Cut work as the specification's table: the
 * commit FSM's steps and a module clear's wait go on in steps made; a check pass, copy or
 * clear's rows cut before its last row runs again in crossing 0 of the new lock (a check pass cut
 * on its last row's cycle is complete: its result at step 1); a CTX_CMD accepted before the
 * forced value whose step it cut is applied at step 0 of the new lock, and a CTX_CMD requested
 * in crossing 0 of the new lock meanwhile is refused (CMD_REFUSED); so is a STAGE_WIN write
 * (stored at step 0; one requested in crossing 0 STAGE_CLOSED). A cut COPY reads staging rows
 * presented (0, 1)..(1, 2), rows 9 and 0 twice (their first reads were unlocked). The unlocked
 * cycles are the rest of the forced crossing here, so scrub write-backs and flips in them are
 * not cycle-exact. TRAIN_DROP_CNT counts the training frames whose crossing t + 6 began by the
 * forced cycle (the frame being sent, cut, and those before), not a frame allocated after the
 * last of those. */
void trl_model_phase_restart(int xing, int phase);
/* Test access, phase jump: two copies of the phase counter or of its shadow u_phase_due written
 * to value (0..15, other than the phase due) on cycle (xing, phase): a forced value, exactly
 * trl_model_phase_restart(xing, phase). */
void trl_model_phase_upset(int xing, int phase, int value);
/* Test access: two copies of u_fc.u_train_left written to left during cycle (xing, phase), phase
 * 2..9 (the training decision of crossing xing is taken by then): training goes on from aligned
 * crossing xing + 1 with left crossings (0 ends it). The training watchdog (id 3) allows TRAIN_LEN
 * + 1 crossings per window (TRAIN_LEN as at the window's start, a later write acts from the next
 * LINK_RESET): frames k .. k + TRAIN_LEN train and TRAIN_DROP_CNT counts each; at the trip, crossing
 * k + TRAIN_LEN + 1, ERR_CODE WATCHDOG at 0x02D4, ERR_STATUS.WDOG, WDOG_TRIP_CNT + 1, WDOG_LAST 3
 * (reads open two crossings either side). A value other than the model's crossings left is a
 * cycle of voter mismatch (trl_model_voter_mismatch). */
void trl_model_train_force(int xing, int phase, int left);

/* Second round of the phase rule. After any phase restart no crossing is an orbit boundary until
 * a BCR is applied (the relocking strobe's own BCR counts); the first lock after reset counts as
 * synchronized. */
/* A flip of word in bank (0..N) given while unlocked after a restart, long enough for the scrub
 * (rows read in turn while unlocked) to visit its row: corrected (one CORR_CNT count) or found
 * uncorrectable (one UNCORR_CNT count) as while locked. At most one flip per bank and row per
 * unlocked span (the model puts them all on one cycle). */
void trl_model_bank_flip_unlocked(int bank, int word, unsigned long long mask39);

/* Copies of a triplicated register differ on cycle (xing, phase): a single-copy upset given
 * right after that cycle is driven. VOTER_MISMATCH_CNT counts one per such cycle, whichever
 * units; a cycle given twice counts once (the last 8 cycles are remembered). ERR_STATUS.VOTER
 * with it; reads of the count and the bit are open up to two crossings after. Only after the
 * lock. */
void trl_model_voter_mismatch(int xing, int phase);

#ifdef __cplusplus
}
#endif
#endif
