// Properties of the formal proofs: packer guarantee and frame integrity, commit SWAP only after a
// passing check. Each checker computes its properties as flags; the SymbiYosys harnesses of
// dv/formal assert them as immediate assertions (FORMAL), the Verilator sims as concurrent SVA.

// Packer, bound to trl_pack: descriptors of aligned crossing t at (t+5, 1), lane frame in t+6.
module trl_formal_pack_props
  import trl_pkg::*;
#(
    parameter int unsigned DEFICIT_BITS = 6  // D_m width of the build (Packer, deficit table)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          locked_i,
    input  logic       [            PHASE_BITS-1:0]       phase_i,
    input  logic                                          desc_valid_i,
    input  pkt_desc_t  [           NUM_MODULES-1:0]       desc_i,
    input  xing_meta_t                                    xmeta_i,
    input  logic       [             NUM_LANES-1:0][15:0] lane_data_i,
    input  logic                                          lane_sof_i,
    // the three copies of the deficits (Test access: u_alloc.u_deficit)
    input  logic       [NUM_MODULES*DEFICIT_BITS-1:0]       deficit_c0_i,
    input  logic       [NUM_MODULES*DEFICIT_BITS-1:0]       deficit_c1_i,
    input  logic       [NUM_MODULES*DEFICIT_BITS-1:0]       deficit_c2_i,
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
    output logic                                          deficit_ok_o,   // (c) bound, sum 0
    output logic                                          start_ok_o      // s < N
);
  localparam int unsigned DESC_TO_SOF = 9;  // (t+5, 1) to (t+6, 0)
  localparam int unsigned BEATS = CYCLES_PER_XING;
  localparam int unsigned BEAT_BITS = 4;
  localparam int unsigned POS_BITS = 10;  // up to N x 100 bits, with room for a bad parse
  localparam int unsigned KEPT_BITS = 4;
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
  localparam int unsigned DEFICIT_UNIT = share_unit();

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

  // Phase restart (simulation; the proofs keep the phase in 0..9): the frame being sent is cut;
  // frames are checked again from the new lock's descriptors of aligned crossing 0. The deficit
  // and start checks run on, as D and s are kept.
  logic paused;
`ifdef FORMAL
  assign paused = 1'b0;
  logic unused_timing;
  assign unused_timing = ^{locked_i, phase_i};
`else
  trl_sva_relock #(
      .RESUME_XING (5),
      .RESUME_PHASE(1)
  ) u_relock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .locked_i(locked_i),
      .phase_i (phase_i),
      .paused_o(paused)
  );
`endif

  always_ff @(posedge clk_i) begin
    if (!rst_ni || paused) begin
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

  assign sof_ok_o = paused || lane_sof_i == sched_sof;
  assign frame_check_o = !paused && frame_done_q && !frame_train_q;
  assign train_check_o = !paused && frame_done_q && frame_train_q;
  assign train_ok_o = train_words_ok;

  // ---------------------------------------------------------------- deficits
  // The proved bound (Packer, step 5): the j largest deficits sum to at most j (N - j) S / 2, and
  // all N to 0. The j largest are found by sorting the voted values.
  logic [NUM_MODULES*DEFICIT_BITS-1:0] deficit_voted;
  int deficit_sorted[NUM_MODULES];
  int deficit_top_sum;
  logic deficit_in_bound;

  always_comb begin
    int swap;
    swap = 0;
    deficit_voted = (deficit_c0_i & deficit_c1_i) | (deficit_c0_i & deficit_c2_i) |
        (deficit_c1_i & deficit_c2_i);
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      deficit_sorted[m] = int'($signed(deficit_voted[DEFICIT_BITS*m+:DEFICIT_BITS]));
    end
    for (int unsigned i = 0; i + 1 < NUM_MODULES; i++) begin  // descending
      for (int unsigned j = 0; j + 1 + i < NUM_MODULES; j++) begin
        if (deficit_sorted[j] < deficit_sorted[j+1]) begin
          swap = deficit_sorted[j];
          deficit_sorted[j] = deficit_sorted[j+1];
          deficit_sorted[j+1] = swap;
        end
      end
    end
    deficit_top_sum = 0;
    deficit_in_bound = 1'b1;
    for (int unsigned j = 1; j <= NUM_MODULES; j++) begin
      deficit_top_sum = deficit_top_sum + deficit_sorted[j-1];
      if (2 * deficit_top_sum > int'(j * (NUM_MODULES - j) * DEFICIT_UNIT)) deficit_in_bound = 1'b0;
    end
    deficit_ok_o = deficit_in_bound && deficit_top_sum == 0;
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
  a_pack_deficit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deficit_ok_o)
  else $error("deficits %h past the bound j (N - j) S / 2 or not summing to 0", deficit_voted);
  a_pack_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_ok_o)
  else $error("rotating start %0d out of 0..N-1", start_voted);
`endif
endmodule

// Packer in three stages, each checked on every crossing (bound to trl_pack): allocation (alloc_ok),
// packet building (content_ok, chain_ok), lane striping (lane_ok); hold_ok: the hand-over
// registers change only after their load phase. The formal tasks prove one stage and assume the
// others' guarantees on cut hand-over registers. Descriptors are captured here at the port.
module trl_formal_pack_stage_props
  import trl_pkg::*;
#(
    localparam int unsigned OFFSET_BITS = $clog2(LINK_BITS + 1)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           locked_i,
    input  logic       [       PHASE_BITS-1:0]             phase_i,
    input  logic                                           desc_valid_i,
    input  pkt_desc_t  [      NUM_MODULES-1:0]             desc_i,
    input  xing_meta_t                                     xmeta_i,
    // allocation to packet building
    input  logic       [      NUM_MODULES-1:0]             overloaded_i,
    input  logic       [      NUM_MODULES-1:0][COUNT_BITS-1:0] want_i,
    input  logic       [      NUM_MODULES-1:0][COUNT_BITS-1:0] grant_i,
    // packet building to lane striping
    input  logic       [      NUM_MODULES-1:0][OFFSET_BITS-1:0] offset_i,
    input  logic       [      OFFSET_BITS-1:0]             total_i,
    input  logic       [      NUM_MODULES-1:0][MAX_PKT_BITS-1:0] packet_i,
    input  logic       [        NUM_LANES-1:0][LANE_BITS-1:0] lane_data_i,
    input  logic                                           lane_sof_i,
    // one module and latent slot for the sliced packet check (formal: free constants)
    input  logic       [  MODULE_IDX_BITS-1:0]             pick_module_i,
    input  logic       [                  3:0]             pick_slot_i,
    output logic                                           alloc_ok_o,       // phase 6 of a frame
    output logic                                           alloc_hold_ok_o,
    output logic                                           content_ok_o,     // phase 9 of a frame
    output logic                                           chain_ok_o,       // phase 9 of a frame
    output logic                                           slice_ok_o,       // phase 9 of a frame
    output logic                                           offsets_ok_o,     // phase 9 of a frame
    output logic                                           guarantee_ok_o,   // phase 9 of a frame
    output logic                                           frame_hold_ok_o,
    output logic                                           lane_ok_o         // every cycle
);
  localparam int unsigned PH_CAPTURE = 1;
  localparam int unsigned PH_GROUP = 1;  // overloaded, want loaded
  localparam int unsigned PH_PARTIAL = 5;  // grant loaded
  localparam int unsigned PH_ALLOC_CHECK = 6;  // the cycle packet building reads the grants
  localparam int unsigned PH_OFFSET = 7;  // offsets, total loaded
  localparam int unsigned PH_PACKET = 8;  // packets loaded
  localparam int unsigned PH_FRAME_CHECK = 9;
  localparam int unsigned POS_BITS = 11;  // N x 100 bits and more
  // from the Builds table, not from the package, so a wrong package constant is caught
  localparam int unsigned SPEC_G = LINK_BITS / NUM_MODULES;
  localparam int unsigned SPEC_K = (SPEC_G - BASE_PKT_BITS) / LATENT_BITS;

  logic [CYCLES_PER_XING-1:0] ph;
  always_comb begin
    for (int unsigned k = 0; k < CYCLES_PER_XING; k++) ph[k] = locked_i && phase_i == PHASE_BITS'(k);
  end

  // Phase restart (simulation; the proofs keep the phase in 0..9): the stages' hand-overs in
  // flight are dropped, so every check waits for the new lock's descriptors of aligned crossing 0.
  logic paused;
`ifdef FORMAL
  assign paused = 1'b0;
`else
  trl_sva_relock #(
      .RESUME_XING (5),
      .RESUME_PHASE(PH_CAPTURE)
  ) u_relock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .locked_i(locked_i),
      .phase_i (phase_i),
      .paused_o(paused)
  );
`endif

  // ---------------------------------------------------------------- capture at the port
  logic frame_q;  // this crossing carries a frame
  logic train_q;
  pkt_desc_t [NUM_MODULES-1:0] desc_q;
  logic [8:0] bc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || paused) begin
      frame_q <= 1'b0;
      train_q <= 1'b0;
    end else if (ph[PH_CAPTURE]) begin
      frame_q <= desc_valid_i && xmeta_i.valid;
      train_q <= desc_valid_i && xmeta_i.train;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ph[PH_CAPTURE]) begin
      desc_q <= desc_i;
      bc_q <= xmeta_i.bc[8:0];
    end
  end

  // ---------------------------------------------------------------- allocation (Packer 1-3)
  logic alloc_rule;
  always_comb begin
    int used;
    int granted;
    logic short;
    used = 0;
    granted = 0;
    short = 1'b0;
    alloc_rule = 1'b1;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      logic ovl;
      int want;
      ovl = 32'(desc_q[m].len) > SPEC_G;
      want = ovl ? int'(desc_q[m].count) - int'(SPEC_K) : 0;
      if (overloaded_i[m] != ovl || int'(want_i[m]) != want || int'(grant_i[m]) > want) begin
        alloc_rule = 1'b0;
      end
      used = used + (ovl ? int'(BASE_PKT_BITS + LATENT_BITS * SPEC_K) : int'(desc_q[m].len));
      granted = granted + int'(grant_i[m]);
      if (int'(grant_i[m]) < want) short = 1'b1;
    end
    // the grants fit the remainder, and none is left while a module still wants
    if (used + LATENT_BITS * granted > int'(LINK_BITS)) alloc_rule = 1'b0;
    if (short && int'(LINK_BITS) - used - LATENT_BITS * granted >= int'(LATENT_BITS)) begin
      alloc_rule = 1'b0;
    end
  end
  assign alloc_ok_o = paused || !(ph[PH_ALLOC_CHECK] && frame_q) || alloc_rule;

  // ---------------------------------------------------------------- packet building (Packet, Packer 7)
  logic [NUM_MODULES-1:0][NUM_LATENTS-1:0] exp_kept;  // sent latents
  logic [NUM_MODULES-1:0] exp_trunc;
  logic [NUM_MODULES-1:0][LEN_BITS-1:0] exp_len;
  logic [NUM_MODULES-1:0][MAX_PKT_BITS-1:0] exp_packet;
  logic [NUM_MODULES-1:0] fit_rule;
  logic [NUM_MODULES-1:0] min_rule;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      logic ovl;
      int keep;
      ovl = 32'(desc_q[m].len) > SPEC_G;
      keep = int'(SPEC_K) + int'(grant_i[m]);
      for (int unsigned n = 0; n < NUM_LATENTS; n++) begin
        exp_kept[m][n] = desc_q[m].present[n] && !desc_q[m].header_only &&
            (!ovl || int'(desc_q[m].rank[n]) < keep);
      end
      exp_trunc[m] = !desc_q[m].header_only && (desc_q[m].present & ~exp_kept[m]) != '0;
      exp_len[m] = desc_q[m].header_only ? LEN_BITS'(HDR_BITS) :
          LEN_BITS'(BASE_PKT_BITS) + LEN_BITS'(LATENT_BITS) * LEN_BITS'(popcount12(exp_kept[m]));
      exp_packet[m] = '0;
      exp_packet[m][MAX_PKT_BITS-1-:HDR_BITS] = {
        MOD_BITS'(m), bc_q, exp_trunc[m], desc_q[m].header_only, desc_q[m].c_flag
      };
      if (!desc_q[m].header_only) begin
        exp_packet[m][MAX_PKT_BITS-1-HDR_BITS-:MAP_BITS] = exp_kept[m];
        // ascending index order: latent n goes to the slot after the kept latents below it
        for (int unsigned i = 0; i < NUM_LATENTS; i++) begin
          for (int unsigned n = i; n < NUM_LATENTS; n++) begin
            if (exp_kept[m][n] &&
                popcount12(exp_kept[m] & ((NUM_LATENTS'(1) << n) - 1'b1)) == COUNT_BITS'(i)) begin
              exp_packet[m][MAX_PKT_BITS-1-BASE_PKT_BITS-LATENT_BITS*i-:LATENT_BITS] =
                  desc_q[m].latent[n];
            end
          end
        end
      end
      // the guarantee read off the packet itself
      fit_rule[m] = desc_q[m].header_only || ovl ||
          (packet_i[m][MAX_PKT_BITS-1-HDR_BITS-:MAP_BITS] == desc_q[m].present &&
          !packet_i[m][MAX_PKT_BITS-HDR_BITS+2]);
      min_rule[m] = desc_q[m].header_only || !ovl ||
          32'(popcount12(packet_i[m][MAX_PKT_BITS-1-HDR_BITS-:MAP_BITS])) >=
          ((32'(desc_q[m].count) < SPEC_K) ? 32'(desc_q[m].count) : SPEC_K);
    end
  end

  // Chain: packets back to back from frame bit 0 by their own lengths, bits past a packet's
  // length zero, the frame within C.
  logic offsets_rule;
  logic tails_rule;
  logic chain_rule;
  always_comb begin
    logic [POS_BITS-1:0] at;
    offsets_rule = 1'b1;
    tails_rule = 1'b1;
    at = '0;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      logic [POS_BITS-1:0] len;
      len = packet_i[m][MAX_PKT_BITS-HDR_BITS+1] ? POS_BITS'(HDR_BITS) :
          POS_BITS'(BASE_PKT_BITS) + POS_BITS'(LATENT_BITS) *
          POS_BITS'(popcount12(packet_i[m][MAX_PKT_BITS-1-HDR_BITS-:MAP_BITS]));
      if (POS_BITS'(offset_i[m]) != at) offsets_rule = 1'b0;
      if ((packet_i[m] << len) != '0) tails_rule = 1'b0;
      at = at + len;
    end
    if (POS_BITS'(total_i) != at || at > POS_BITS'(LINK_BITS)) offsets_rule = 1'b0;
    chain_rule = offsets_rule && tails_rule;
  end

  // Sliced packet check: every header and presence map, and one latent slot of one module. Over
  // every choice it is the whole packet, and with the offsets it gives the chain (the expected
  // packet is zero past its length).
  logic slice_rule;
  always_comb begin
    slice_rule = 1'b1;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      if (packet_i[m][MAX_PKT_BITS-1-:BASE_PKT_BITS] != exp_packet[m][MAX_PKT_BITS-1-:BASE_PKT_BITS]) begin
        slice_rule = 1'b0;
      end
      if (MODULE_IDX_BITS'(m) == pick_module_i && pick_slot_i < 4'(NUM_LATENTS) &&
          packet_i[m][MAX_PKT_BITS-1-BASE_PKT_BITS-LATENT_BITS*32'(pick_slot_i)-:LATENT_BITS] !=
          exp_packet[m][MAX_PKT_BITS-1-BASE_PKT_BITS-LATENT_BITS*32'(pick_slot_i)-:LATENT_BITS]) begin
        slice_rule = 1'b0;
      end
    end
  end

  assign content_ok_o = paused || !(ph[PH_FRAME_CHECK] && frame_q) || packet_i == exp_packet;
  assign chain_ok_o = paused || !(ph[PH_FRAME_CHECK] && frame_q) || chain_rule;
  assign slice_ok_o = paused || !(ph[PH_FRAME_CHECK] && frame_q) || slice_rule;
  assign offsets_ok_o = paused || !(ph[PH_FRAME_CHECK] && frame_q) || offsets_rule;
  assign guarantee_ok_o = paused || !(ph[PH_FRAME_CHECK] && frame_q) || (&fit_rule && &min_rule);

  // ---------------------------------------------------------------- hand-over registers hold
  logic [NUM_MODULES-1:0] overloaded_past_q;
  logic [NUM_MODULES-1:0][COUNT_BITS-1:0] want_past_q;
  logic [NUM_MODULES-1:0][COUNT_BITS-1:0] grant_past_q;
  logic [NUM_MODULES-1:0][OFFSET_BITS-1:0] offset_past_q;
  logic [OFFSET_BITS-1:0] total_past_q;
  logic [NUM_MODULES-1:0][MAX_PKT_BITS-1:0] packet_past_q;
  logic past_valid_q;

  always_ff @(posedge clk_i) begin
    overloaded_past_q <= overloaded_i;
    want_past_q <= want_i;
    grant_past_q <= grant_i;
    offset_past_q <= offset_i;
    total_past_q <= total_i;
    packet_past_q <= packet_i;
    past_valid_q <= rst_ni;
  end

  // a register loaded at the end of phase k shows its new value on phase k + 1
  assign alloc_hold_ok_o = !past_valid_q || !rst_ni || paused ||
      ((ph[PH_GROUP+1] || (overloaded_i == overloaded_past_q && want_i == want_past_q)) &&
      (ph[PH_PARTIAL+1] || grant_i == grant_past_q));
  assign frame_hold_ok_o = !past_valid_q || !rst_ni || paused ||
      ((ph[PH_OFFSET+1] || (offset_i == offset_past_q && total_i == total_past_q)) &&
      (ph[PH_PACKET+1] || packet_i == packet_past_q));

  // ---------------------------------------------------------------- lane striping (Lane frame)
  // The frame expected from the packets and offsets on phase 9, sent in the next crossing.
  logic [LINK_BITS-1:0] exp_bits_d;  // frame bit i at exp_bits[LINK_BITS-1-i]
  logic [LINK_BITS-1:0] exp_bits_q;
  logic exp_armed_q;
  logic exp_frame_q;
  logic exp_train_q;

  always_comb begin
    exp_bits_d = '0;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      logic [MAX_PKT_BITS+LINK_BITS-1:0] placed;
      placed = {packet_i[m], LINK_BITS'(0)} >> offset_i[m];
      exp_bits_d = exp_bits_d | placed[MAX_PKT_BITS+LINK_BITS-1-:LINK_BITS];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || paused) begin
      exp_armed_q <= 1'b0;
      exp_frame_q <= 1'b0;
      exp_train_q <= 1'b0;
    end else if (ph[PH_FRAME_CHECK]) begin
      exp_armed_q <= 1'b1;
      exp_frame_q <= frame_q;
      exp_train_q <= train_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ph[PH_FRAME_CHECK]) exp_bits_q <= exp_bits_d;
  end

  logic lane_rule;
  always_comb begin
    lane_rule = lane_sof_i == (ph[0] && exp_frame_q);
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      logic [LANE_BITS-1:0] word;
      word = exp_bits_q[LINK_BITS-1-LANE_BITS*(32'(phase_i)*NUM_LANES+l)-:LANE_BITS];
      if (!exp_frame_q) word = '0;
      else if (exp_train_q) word = TRAIN_WORD;
      if (lane_data_i[l] != word) lane_rule = 1'b0;
    end
  end
  assign lane_ok_o = paused || !(locked_i && exp_armed_q) || lane_rule;

`ifndef FORMAL
  a_pack_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_ok_o)
  else $error("allocation: overload, want or grants off the rule (grants %h)", grant_i);
  a_pack_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_hold_ok_o)
  else $error("allocation outputs changed outside their load phase");
  a_pack_content :
  assert property (@(posedge clk_i) disable iff (!rst_ni) content_ok_o)
  else $error("packet unlike its descriptor and grant");
  a_pack_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_ok_o)
  else $error("packets not back to back by their lengths, or past C (total %0d)", total_i);
  a_pack_guarantee :
  assert property (@(posedge clk_i) disable iff (!rst_ni) guarantee_ok_o)
  else $error("packet within G cut, or an overloaded module below min(n, K)");
  a_pack_frame_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_hold_ok_o)
  else $error("packets or offsets changed outside their load phase");
  a_pack_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_ok_o)
  else $error("lane word or lane_sof unlike the frame of the packets, phase %0d", phase_i);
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
