// Properties of the formal proofs: packer guarantee and frame integrity, commit SWAP only after a
// passing check. Each checker computes its properties as flags; the SymbiYosys harnesses of
// dv/formal assert them as immediate assertions (FORMAL), the Verilator sims as concurrent SVA.

// Packer, bound to trl_pack: descriptors of aligned crossing t at (t+5, 1), lane frame in t+6.
module trl_formal_pack_props
  import trl_pkg::*;
#(
    parameter int unsigned LEVEL_BITS = 6  // D_m width of the build (Packer, deficit table)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          desc_valid_i,
    input  pkt_desc_t  [           NUM_MODULES-1:0]       desc_i,
    input  xing_meta_t                                    xmeta_i,
    input  logic       [             NUM_LANES-1:0][15:0] lane_data_i,
    input  logic                                          lane_sof_i,
    // the three copies of the deficits (Test access: u_alloc.u_level)
    input  logic       [NUM_MODULES*LEVEL_BITS-1:0]       level_c0_i,
    input  logic       [NUM_MODULES*LEVEL_BITS-1:0]       level_c1_i,
    input  logic       [NUM_MODULES*LEVEL_BITS-1:0]       level_c2_i,
    // the three copies of the rotating start s (u_alloc.u_start)
    input  logic       [       MODULE_IDX_BITS-1:0]       start_c0_i,
    input  logic       [       MODULE_IDX_BITS-1:0]       start_c1_i,
    input  logic       [       MODULE_IDX_BITS-1:0]       start_c2_i,
    output logic                                          sof_ok_o,       // (b) a frame per descriptor
    output logic                                          frame_check_o,  // a packet frame ends: check it
    output logic                                          train_check_o,  // a training frame ends
    output logic       [           NUM_MODULES-1:0]       fit_ok_o,       // (a) L <= G sent whole
    output logic       [           NUM_MODULES-1:0]       min_ok_o,       // (a) K latents at least
    output logic       [           NUM_MODULES-1:0]       once_ok_o,      // (b) header, order, content
    output logic                                          cap_ok_o,       // (b) sum <= C, zero fill
    output logic                                          train_ok_o,
    output logic                                          level_ok_o,     // (c) |D| < 1.5 S, sum 0
    output logic                                          start_ok_o      // s < N
);
  localparam int unsigned DESC_TO_SOF = 9;  // (t+5, 1) to (t+6, 0)
  localparam int unsigned BEATS = CYCLES_PER_XING;
  localparam int unsigned BEAT_BITS = 4;
  localparam int unsigned POS_BITS = 10;  // up to N x 100 bits, with room for a bad parse
  localparam int unsigned KEPT_BITS = 4;
  localparam int unsigned SUM_BITS = LEVEL_BITS + 4;
  // from the Builds table, not from the package, so a wrong package constant is caught
  localparam int unsigned SPEC_G = LINK_BITS / NUM_MODULES;
  localparam int unsigned SPEC_K = (SPEC_G - BASE_PKT_BITS) / LATENT_BITS;

  // S = lcm(1..N)
  function automatic int unsigned share_unit();
    int unsigned s;
    int unsigned a;
    int unsigned b;
    int unsigned t;
    s = 1;
    for (int unsigned i = 2; i <= NUM_MODULES; i++) begin
      a = s;
      b = i;
      while (b != 0) begin
        t = a % b;
        a = b;
        b = t;
      end
      s = s / a * i;
    end
    return s;
  endfunction
  localparam int unsigned LEVEL_LIMIT = share_unit() * 3 / 2;  // |D_m| < 1.5 S
  localparam logic signed [LEVEL_BITS-1:0] LEVEL_MAX = LEVEL_BITS'(LEVEL_LIMIT - 1);
  localparam logic signed [LEVEL_BITS-1:0] LEVEL_MIN = -LEVEL_MAX;

  // ---------------------------------------------------------------- frame capture
  logic real_desc;
  logic [DESC_TO_SOF-1:0] desc_sr_q;
  logic sched_sof;  // phase 0 of the crossing that must carry a frame
  pkt_desc_t [NUM_MODULES-1:0] desc_q;
  logic [8:0] bc_q;
  logic train_q;
  pkt_desc_t [NUM_MODULES-1:0] frame_desc_q;
  logic [8:0] frame_bc_q;
  logic frame_train_q;
  logic frame_on_q;
  logic [BEAT_BITS-1:0] beat_q;
  logic frame_done_q;  // words_q holds a whole frame
  logic [LINK_WORDS-1:0][LANE_BITS-1:0] words_q;

  assign real_desc = desc_valid_i && xmeta_i.valid;
  assign sched_sof = desc_sr_q[DESC_TO_SOF-1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_sr_q <= '0;
      frame_on_q <= 1'b0;
      beat_q <= '0;
      frame_done_q <= 1'b0;
    end else begin
      desc_sr_q <= {desc_sr_q[DESC_TO_SOF-2:0], real_desc};
      frame_done_q <= frame_on_q && beat_q == BEAT_BITS'(BEATS - 1);
      if (sched_sof) begin
        frame_on_q <= 1'b1;
        beat_q <= BEAT_BITS'(1);
      end else if (frame_on_q) begin
        frame_on_q <= beat_q != BEAT_BITS'(BEATS - 1);
        beat_q <= beat_q + BEAT_BITS'(1);
      end
    end
  end

  // Datapath capture: needs no reset (qualified by the control flops above).
  always_ff @(posedge clk_i) begin
    if (real_desc) begin
      desc_q <= desc_i;
      bc_q <= xmeta_i.bc[8:0];
      train_q <= xmeta_i.train;
    end
    if (sched_sof) begin
      frame_desc_q <= desc_q;
      frame_bc_q <= bc_q;
      frame_train_q <= train_q;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (sched_sof) words_q[l] <= lane_data_i[l];
      else if (frame_on_q) words_q[32'(beat_q)*NUM_LANES+l] <= lane_data_i[l];
    end
  end

  // ---------------------------------------------------------------- frame parse
  // frame bits MSB first: frame bit i at frame_bits[LINK_BITS-1-i]
  logic [LINK_BITS-1:0] frame_bits;
  logic [NUM_MODULES:0][POS_BITS-1:0] pos;  // packet m starts at frame bit pos[m]
  logic [POS_BITS-1:0] at;
  logic [NUM_MODULES-1:0][LINK_BITS-1:0] pkt;
  logic [NUM_MODULES-1:0][15:0] hdr;
  logic [NUM_MODULES-1:0][NUM_LATENTS-1:0] presence;
  logic [NUM_MODULES-1:0][KEPT_BITS-1:0] kept;
  logic [NUM_MODULES-1:0] pkt_q;
  logic [NUM_MODULES-1:0] pkt_t;
  logic [LINK_BITS-1:0] fill;
  logic [NUM_MODULES-1:0] hdr_ok;
  logic [NUM_MODULES-1:0] keep_ok;
  logic train_words_ok;
  logic [KEPT_BITS-1:0] slot;

  always_comb begin
    for (int unsigned w = 0; w < LINK_WORDS; w++) begin
      frame_bits[LINK_BITS-1-16*w-:16] = words_q[w];
    end
    at = '0;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      pos[m] = at;
      pkt[m] = frame_bits << at;
      hdr[m] = pkt[m][LINK_BITS-1-:HDR_BITS];
      presence[m] = pkt[m][LINK_BITS-1-HDR_BITS-:MAP_BITS];
      kept[m] = popcount12(presence[m]);
      pkt_q[m] = hdr[m][1];
      pkt_t[m] = hdr[m][2];
      at = at + (pkt_q[m] ? POS_BITS'(HDR_BITS) :
          POS_BITS'(BASE_PKT_BITS) + POS_BITS'(LATENT_BITS) * POS_BITS'(kept[m]));
    end
    pos[NUM_MODULES] = at;
    fill = frame_bits << at;
    cap_ok_o = pos[NUM_MODULES] <= POS_BITS'(LINK_BITS) && fill == '0;

    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      hdr_ok[m] = hdr[m][15:12] == MOD_BITS'(m) && hdr[m][11:3] == frame_bc_q &&
          pkt_q[m] == frame_desc_q[m].header_only && hdr[m][0] == frame_desc_q[m].c_flag &&
          !(pkt_q[m] && pkt_t[m]);
      // kept latents: present ones, the top-ranked, in index order with their values
      keep_ok[m] = 1'b1;
      slot = '0;
      if (!pkt_q[m]) begin
        if ((presence[m] & ~frame_desc_q[m].present) != '0) keep_ok[m] = 1'b0;
        if (pkt_t[m] != (presence[m] != frame_desc_q[m].present)) keep_ok[m] = 1'b0;
        for (int unsigned n = 0; n < NUM_LATENTS; n++) begin
          if (frame_desc_q[m].present[n] &&
              presence[m][n] != (frame_desc_q[m].rank[n] < RANK_BITS'(kept[m]))) begin
            keep_ok[m] = 1'b0;
          end
          if (presence[m][n]) begin
            if (pkt[m][LINK_BITS-1-BASE_PKT_BITS-LATENT_BITS*32'(slot)-:LATENT_BITS] !=
                frame_desc_q[m].latent[n]) begin
              keep_ok[m] = 1'b0;
            end
            slot = slot + KEPT_BITS'(1);
          end
        end
      end
      once_ok_o[m] = hdr_ok[m] && keep_ok[m];
      // guarantee: L <= G goes whole; an overloaded module keeps K latents
      fit_ok_o[m] = frame_desc_q[m].header_only || 32'(frame_desc_q[m].len) > SPEC_G ||
          (!pkt_q[m] && !pkt_t[m] && presence[m] == frame_desc_q[m].present);
      min_ok_o[m] = frame_desc_q[m].header_only || pkt_q[m] ||
          32'(kept[m]) >= ((32'(frame_desc_q[m].count) < SPEC_K) ?
          32'(frame_desc_q[m].count) : SPEC_K);
    end

    train_words_ok = 1'b1;
    for (int unsigned w = 0; w < LINK_WORDS; w++) begin
      if (words_q[w] != TRAIN_WORD) train_words_ok = 1'b0;
    end
  end

  assign sof_ok_o = lane_sof_i == sched_sof;
  assign frame_check_o = frame_done_q && !frame_train_q;
  assign train_check_o = frame_done_q && frame_train_q;
  assign train_ok_o = train_words_ok;

  // ---------------------------------------------------------------- deficits
  logic [NUM_MODULES*LEVEL_BITS-1:0] level_voted;
  logic signed [SUM_BITS-1:0] level_sum;
  logic level_in_range;
  logic signed [LEVEL_BITS-1:0] level_m;
  logic signed [SUM_BITS-1:0] level_ext;

  always_comb begin
    level_voted = (level_c0_i & level_c1_i) | (level_c0_i & level_c2_i) | (level_c1_i & level_c2_i);
    level_sum = '0;
    level_in_range = 1'b1;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      level_m = level_voted[LEVEL_BITS*m+:LEVEL_BITS];
      level_ext = SUM_BITS'(level_m);  // sign-extends
      level_sum = level_sum + level_ext;
      if (level_m > LEVEL_MAX || level_m < LEVEL_MIN) level_in_range = 1'b0;
    end
    level_ok_o = level_in_range && level_sum == '0;
  end

  logic [MODULE_IDX_BITS-1:0] start_voted;
  assign start_voted = (start_c0_i & start_c1_i) | (start_c0_i & start_c2_i) | (start_c1_i & start_c2_i);
  assign start_ok_o = 32'(start_voted) < NUM_MODULES;

`ifndef FORMAL
  a_pack_sof :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sof_ok_o)
  else $error("lane_sof %0d, frame due %0d", lane_sof_i, sched_sof);
  a_pack_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_check_o |-> &fit_ok_o)
  else $error("packet within the guarantee truncated, modules %b", ~fit_ok_o);
  a_pack_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_check_o |-> &min_ok_o)
  else $error("overloaded module below K latents, modules %b", ~min_ok_o);
  a_pack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_check_o |-> &once_ok_o)
  else $error("packet missing, out of order or unlike its descriptor, modules %b", ~once_ok_o);
  a_pack_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_check_o |-> cap_ok_o)
  else $error("packets end at bit %0d of %0d or fill not zero", pos[NUM_MODULES], LINK_BITS);
  a_pack_train :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_check_o |-> train_ok_o)
  else $error("training frame word not TRAIN_WORD");
  a_pack_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_ok_o)
  else $error("deficits %h out of +-1.5 S or not summing to 0", level_voted);
  a_pack_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_ok_o)
  else $error("rotating start %0d out of 0..N-1", start_voted);
`endif
endmodule

// Commit FSM, bound to trl_ctx_commit. Each rule is local in time, so the proof can close:
//   CHECKING only at the step of a committed COMMIT; ARMED only from CHECKING at a step with a
//   passing check; SWAP only from ARMED at a step with BC = 0; while ARMED, a pass since the last
//   COMMIT acceptance; an ABORT or QUARANTINE of the target takes CHECKING or ARMED to LOADING at
//   its step and blocks SWAP from acceptance to that step; an uncorrectable staging word seen in
//   ARMED aborts at the next step.
module trl_formal_commit_props
  import trl_pkg::*;
#(
    parameter bit SPEC_CHECK = 1'b1,  // also the check's own rules: CRC_WRITTEN, no uncorrectable word
    // sims: a state forced by backdoor (copies disagree) suspends the rules until IDLE or LOADING
    parameter bit FORCE_EXEMPT = 1'b0
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 step_i,
    input  logic                                 bc_zero_i,
    input  logic          [       DATA_BITS-1:0] cmd_req_i,
    input  logic                                 cmd_ok_i,
    input  logic                                 cmd_accept_i,
    input  logic                                 cmd_commit_i,
    input  logic          [       DATA_BITS-1:0] wr_data_i,
    input  commit_state_e                        state_i,
    input  logic                                 crc_written_i,
    input  logic          [       CTX_WORDS-1:0] stage_uncorr_i,
    input  logic                                 check_done_i,
    input  logic          [                 7:0] check_code_i,
    input  logic          [3*COMMIT_STATE_BITS-1:0] state_copies_i,  // u_state copies 2, 1, 0
    output logic                                 checking_ok_o,   // CHECKING only on a COMMIT step
    output logic                                 armed_ok_o,      // ARMED only on a passing check
    output logic                                 swap_ok_o,       // SWAP only from ARMED, BC = 0
    output logic                                 history_ok_o,    // pass since COMMIT, no kill pending
    output logic                                 kill_ok_o,       // ABORT / QUARANTINE applied at its step
    output logic                                 uncorr_ok_o,     // uncorrectable in ARMED aborts
    output logic                                 copies_ok_o      // the three copies agree
);
  localparam int unsigned AGE_BITS = 5;
  localparam int unsigned PASS_FIRST = 1;  // rows 0..9 at (k+1, 2)..(k+2, 1): cycles 1..10 of CHECKING
  localparam int unsigned PASS_LAST = 10;

  logic [CTX_OP_BITS-1:0] op;
  logic [CTX_ARG_BITS-1:0] arg;
  logic [CTX_OP_BITS-1:0] wr_op;
  logic [CTX_ARG_BITS-1:0] wr_arg;
  logic commit_acc;
  logic kill_acc;
  logic [CTX_ARG_BITS-1:0] target_q;
  commit_state_e prev_state_q;
  logic prev_step_q;
  logic prev_bc_zero_q;
  logic prev_pass_q;  // last cycle was a step with a passing check result
  logic passed_q;  // since the last COMMIT acceptance: ARMED entered on a passing check
  logic commit_wait_q;  // COMMIT accepted, its write not committed yet
  logic commit_due_q;  // COMMIT committed, its step not reached
  logic prev_commit_step_q;  // last cycle was the step of a COMMIT
  logic kill_wait_q;
  logic kill_due_q;
  logic kill_live;  // from the cycle after a kill's acceptance to its step
  logic prev_kill_live_q;
  logic kill_step_q;  // last cycle was the step of a kill in CHECKING or ARMED
  logic [AGE_BITS-1:0] check_age_q;  // cycles since CHECKING was entered, saturating
  logic uncorr_pass_q;  // uncorrectable staging word in the check pass
  logic uncorr_armed_q;  // uncorrectable staging word in ARMED since the last step
  logic uncorr_step_q;  // last cycle was a step in ARMED after such a word
  logic check_pass;
  logic checking_entry;
  logic armed_entry;
  logic swap_entry;
  logic kill_commit;
  logic copies_agree;
  logic forced_q;
  logic exempt;

  assign op = cmd_req_i[CTX_OP_BITS-1:0];
  assign arg = cmd_req_i[CTX_ARG_LSB+:CTX_ARG_BITS];
  assign wr_op = wr_data_i[CTX_OP_BITS-1:0];
  assign wr_arg = wr_data_i[CTX_ARG_LSB+:CTX_ARG_BITS];
  assign commit_acc = cmd_ok_i && cmd_accept_i && op == CTX_OP_COMMIT;
  assign kill_acc = cmd_ok_i && cmd_accept_i &&
      (op == CTX_OP_ABORT || (op == CTX_OP_QUARANTINE && arg == target_q));
  assign kill_commit = cmd_commit_i && kill_wait_q;
  assign kill_live = kill_wait_q || kill_due_q;
  assign check_pass = check_done_i && check_code_i == ERR_NONE && (!SPEC_CHECK || crc_written_i);
  assign checking_entry = state_i == CS_CHECKING && prev_state_q != CS_CHECKING;
  assign armed_entry = state_i == CS_ARMED && prev_state_q != CS_ARMED;
  assign swap_entry = state_i == CS_SWAP && prev_state_q != CS_SWAP;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      target_q <= '0;
      prev_state_q <= CS_IDLE;
      prev_step_q <= 1'b0;
      prev_bc_zero_q <= 1'b0;
      prev_pass_q <= 1'b0;
      passed_q <= 1'b0;
      commit_wait_q <= 1'b0;
      commit_due_q <= 1'b0;
      prev_commit_step_q <= 1'b0;
      kill_wait_q <= 1'b0;
      kill_due_q <= 1'b0;
      prev_kill_live_q <= 1'b0;
      kill_step_q <= 1'b0;
      check_age_q <= '0;
      uncorr_pass_q <= 1'b0;
      uncorr_armed_q <= 1'b0;
      uncorr_step_q <= 1'b0;
    end else begin
      prev_state_q <= state_i;
      prev_step_q <= step_i;
      prev_bc_zero_q <= bc_zero_i;
      prev_pass_q <= step_i && check_pass;
      prev_kill_live_q <= kill_live;
      if (commit_acc) target_q <= arg;
      if (commit_acc) passed_q <= 1'b0;
      else if (armed_entry && prev_state_q == CS_CHECKING && prev_pass_q) passed_q <= 1'b1;
      // a command write commits at the end of phase 9 and is applied at the next step
      if (commit_acc) commit_wait_q <= 1'b1;
      else if (cmd_commit_i) commit_wait_q <= 1'b0;
      if (cmd_commit_i && commit_wait_q) commit_due_q <= 1'b1;
      else if (step_i) commit_due_q <= 1'b0;
      prev_commit_step_q <= step_i && commit_due_q;
      if (kill_acc) kill_wait_q <= 1'b1;
      else if (cmd_commit_i) kill_wait_q <= 1'b0;
      if (kill_commit) kill_due_q <= 1'b1;
      else if (step_i) kill_due_q <= 1'b0;
      kill_step_q <= step_i && kill_due_q && (state_i == CS_CHECKING || state_i == CS_ARMED);
      if (checking_entry) begin
        check_age_q <= AGE_BITS'(1);
        uncorr_pass_q <= 1'b0;
      end else begin
        if (check_age_q != '1) check_age_q <= check_age_q + AGE_BITS'(1);
        if (state_i == CS_CHECKING && stage_uncorr_i != '0 &&
            check_age_q >= AGE_BITS'(PASS_FIRST) && check_age_q <= AGE_BITS'(PASS_LAST)) begin
          uncorr_pass_q <= 1'b1;
        end
      end
      // the step cycle's own row is left open: it may count for this step or the next
      if (step_i) uncorr_armed_q <= 1'b0;
      else if (state_i == CS_ARMED && stage_uncorr_i != '0) uncorr_armed_q <= 1'b1;
      uncorr_step_q <= step_i && state_i == CS_ARMED && uncorr_armed_q;
    end
  end

  assign copies_agree = state_copies_i[0+:COMMIT_STATE_BITS] ==
      state_copies_i[COMMIT_STATE_BITS+:COMMIT_STATE_BITS] &&
      state_copies_i[0+:COMMIT_STATE_BITS] == state_copies_i[2*COMMIT_STATE_BITS+:COMMIT_STATE_BITS];
  assign copies_ok_o = copies_agree;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) forced_q <= 1'b0;
    else if (FORCE_EXEMPT && !copies_agree) forced_q <= 1'b1;
    else if (state_i == CS_IDLE || state_i == CS_LOADING) forced_q <= 1'b0;
  end
  assign exempt = FORCE_EXEMPT && (forced_q || !copies_agree);

  assign checking_ok_o = exempt || !checking_entry || (prev_step_q && prev_commit_step_q);
  assign armed_ok_o = exempt || !armed_entry ||
      (prev_state_q == CS_CHECKING && prev_step_q && prev_pass_q && !(SPEC_CHECK && uncorr_pass_q));
  assign swap_ok_o = exempt || !swap_entry ||
      (prev_state_q == CS_ARMED && prev_step_q && prev_bc_zero_q);
  assign history_ok_o = exempt || ((state_i != CS_ARMED || armed_entry || passed_q) &&
      (!swap_entry || (passed_q && !prev_kill_live_q)));
  assign kill_ok_o = exempt || !kill_step_q || state_i == CS_LOADING;
  assign uncorr_ok_o = exempt || !uncorr_step_q || state_i == CS_LOADING;

`ifndef FORMAL
  a_commit_checking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checking_ok_o)
  else $error("CHECKING entered from %0d without the step of a COMMIT", prev_state_q);
  a_commit_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_ok_o)
  else $error("ARMED entered from %0d without a passing check at a step", prev_state_q);
  a_commit_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_ok_o)
  else $error("SWAP entered from %0d, step %0d, BC = 0 %0d", prev_state_q, prev_step_q, prev_bc_zero_q);
  a_commit_history :
  assert property (@(posedge clk_i) disable iff (!rst_ni) history_ok_o)
  else $error("ARMED or SWAP with pass %0d, kill pending %0d since COMMIT", passed_q, prev_kill_live_q);
  a_commit_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_ok_o)
  else $error("ABORT or QUARANTINE of the target at its step: state %0d, not LOADING", state_i);
  a_commit_uncorr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uncorr_ok_o)
  else $error("uncorrectable staging word in ARMED: state %0d after the step, not LOADING", state_i);
`endif
endmodule
