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
 *   ERR_CODE at once.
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

/* Fast command strobed on phase 0 of crossing xing (the first call is the lock, xing 0).
 * Codes outside the table are counted and ignored. */
void trl_model_fc(int xing, int code);
/* Strobe off phase 0 after the lock: counted only. */
void trl_model_fc_offphase(int xing);

/* Arrival of module m in crossing xing: codes[48] as driven (beats with a low valid bit are
 * replaced by zero codes inside the model), valid_mask bit b = in_valid_i on phase b. */
void trl_model_input(int xing, int module, const int *codes, int valid_mask);

/* Register bus access requested on (xing, phase). Returns rsp_err (0 = accepted / defined read);
 * *rdata gets the read value. Writes in force per "Register writes and state changes". */
int trl_model_reg_write(int xing, int phase, int addr, unsigned int data);
int trl_model_reg_read(int xing, int phase, int addr, unsigned int *rdata);

/* Test access: bank b (0..N-1 own, N staging) holds these 180 data words from now on
 * (codewords as the SECDED encoder gives them). "Now" is the newest crossing given to the model
 * (before the lock: from crossing 0); use trl_model_bank_load_at for an exact crossing. */
void trl_model_bank_load(int bank, const unsigned int *data);
/* Test access: flip codeword bits of bank b, word index 18 r + w, from aligned crossing xing on
 * (bit 0..38 of {check, data}); used for upset tests. */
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

/* The packer alone, for the trl_pack unit test: one crossing from packet descriptors, with its
 * own start s and level bits kept between calls (trl_model_pack_reset clears them).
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

/* Bank b holds these 180 data words for frames of aligned crossing xing on; earlier flips of
 * the bank are overwritten. */
void trl_model_bank_load_at(int xing, int bank, const unsigned int *data);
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

#ifdef __cplusplus
}
#endif
#endif
