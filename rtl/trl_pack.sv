// Fair link packer (stages S5, S6): allocation, truncation, frame assembly, lane striping and
// training frames. Descriptors of aligned crossing t at (t+5, 1); lane words in crossing t+6.
//
//   phase   1        2       3    4       5         6       7        8        9    next 0..9
//   alloc   x, sums  R, S(l) q    level   partial   D, s
//   frame                                           trunc   offsets  packets
//   lane    every cycle: locate the words of phase p + 2, cut those of p + 1  words out
module trl_pack
  import trl_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  tmr_rst_t                                         rst_tmr_ni,   // one per TMR copy
           trl_timing_if.unit                                timing,
           trl_desc_if.dst                                   desc,
    output logic              [NUM_LANES-1:0][LANE_BITS-1:0] lane_data_o,
    output logic                                             lane_sof_o,
           trl_health_if.pack                                health
);
  localparam int unsigned PH_CAPTURE = 1;  // trl_desc_if.valid
  localparam int unsigned PH_UPDATE = 6;  // trl_pack_alloc's D and s update
  localparam int unsigned OFFSET_BITS = $clog2(LINK_BITS + 1);
  localparam int unsigned BC_FIELD_BITS = 9;
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(CYCLES_PER_XING - 1);

  // ---------------------------------------------------------------- phase control
  // One stage enable per phase; the schedule is fixed, validity travels with the data. ph[k] is
  // registered from the next cycle's (lock, phase), so the phase nets end in its flops and not
  // in the stage enables. Triplicated: the capture flags are triplicated state, where a missed or
  // extra load would persist. Where ph differs from the decode of its own cycle:
  //   unlocked   it does not: 0
  //   (0, 1)     ph[1] is 0 (the unlocked cycle before cannot tell a strobe): the capture there
  //              is of crossing -1, whose event is not valid, so the flags stay as the unlocked
  //              cycles cleared them; valid 0, nothing is sent and D and s do not move
  //   forced F   ph shows the phase due. The D and s update (phase_live) and the lane (send flags,
  //              lane_sof, the training count: ph_live) are 0 on F as the decode was; the other
  //              stages load registers of the cut crossing, which no valid frame reads before the
  //              new lock's captures reload them in order. A jump is a forced value too
  //              (trl_fc shows 15 on it)
  //   F + 1      it does not: 0
  logic [CYCLES_PER_XING-1:0] ph;
  logic [CYCLES_PER_XING-1:0] ph_next;
  logic [CYCLES_PER_XING-1:0] ph_live;  // ph on a phase in 0..9 only
  logic [     PHASE_BITS-1:0] next_phase;
  logic                       next_locked;
  logic                       phase_live;
  logic                       ph_mismatch;

  // A forced value (outside 0..9) drops the lock on the next cycle.
  assign next_locked = timing.locked && (timing.phase <= LAST_PHASE);
  assign next_phase  = (timing.phase == LAST_PHASE) ? '0 : timing.phase + PHASE_BITS'(1);

  always_comb begin
    for (int k = 0; k < CYCLES_PER_XING; k++) begin
      ph_next[k] = next_locked && (next_phase == PHASE_BITS'(k));
    end
  end

  trl_tmr_reg #(
      .WIDTH(CYCLES_PER_XING)
  ) u_ph (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (ph_next),
      .q_o       (ph),
      .mismatch_o(ph_mismatch)
  );

  assign phase_live = timing.phase <= LAST_PHASE;
  assign ph_live    = ph & {CYCLES_PER_XING{phase_live}};

  // ---------------------------------------------------------------- capture, held one crossing
  // The capture flags are triplicated: valid and RESYNC steer the start and the deficits.
  typedef struct packed {
    logic valid;   // a frame: descriptors came and xmeta.valid
    logic resync;
    logic train;
  } cap_flags_t;

  pkt_desc_t  [  NUM_MODULES-1:0] cap_desc_q;
  cap_flags_t                     cap_flags_d;
  cap_flags_t                     cap_flags_q;
  logic                           cap_mismatch;
  logic                           alloc_mismatch;
  logic       [BC_FIELD_BITS-1:0] cap_bc_q;

  // Cleared while unlocked: a frame cut by a phase restart is not sent after the new lock. No
  // frame is taken in the locking crossing (its event, of crossing -1, is not valid): aligned
  // crossing 0 comes at (5, 1), so a descriptor there is the one trl_mac handed over on a phase
  // forced on phase 9, and it must neither be sent nor move D and s.
  assign cap_flags_d.valid  = timing.locked && timing.evt.valid && desc.valid && desc.xmeta.valid;
  assign cap_flags_d.resync = timing.locked && desc.valid && desc.xmeta.resync;
  assign cap_flags_d.train  = timing.locked && desc.valid && desc.xmeta.train;

  trl_tmr_reg #(
      .WIDTH($bits(cap_flags_t))
  ) u_cap_flags (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (ph[PH_CAPTURE] || !timing.locked),
      .d_i       (cap_flags_d),
      .q_o       (cap_flags_q),
      .mismatch_o(cap_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (ph[PH_CAPTURE]) begin
      cap_desc_q <= desc.desc;
      cap_bc_q   <= desc.xmeta.bc[BC_FIELD_BITS-1:0];
    end
  end

  // ---------------------------------------------------------------- allocation
  // D and s update of the next cycle: phase 6 with the capture flag as it will be loaded. Each
  // module's D and the start s register their own copy of it in trl_pack_alloc.
  logic cap_valid_next;
  logic update_next;

  assign cap_valid_next = (ph[PH_CAPTURE] || !timing.locked) ? cap_flags_d.valid : cap_flags_q.valid;
  assign update_next = ph_next[PH_UPDATE] && cap_valid_next;

  logic [NUM_MODULES-1:0]                 overloaded;
  logic [NUM_MODULES-1:0][COUNT_BITS-1:0] want;
  logic [NUM_MODULES-1:0][COUNT_BITS-1:0] grant;

  trl_pack_alloc u_alloc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rst_tmr_ni   (rst_tmr_ni),
      .ph_i         (ph),
      .update_next_i(update_next),
      .phase_live_i (phase_live),
      .desc_i       (desc.desc),
      .valid_i      (cap_flags_q.valid),
      .resync_i     (cap_flags_q.resync),
      .overloaded_o (overloaded),
      .want_o       (want),
      .grant_o      (grant),
      .mismatch_o   (alloc_mismatch)
  );

  // ---------------------------------------------------------------- packets
  logic [NUM_MODULES-1:0][ OFFSET_BITS-1:0] offset;
  logic [OFFSET_BITS-1:0]                   total;
  logic [NUM_MODULES-1:0][MAX_PKT_BITS-1:0] packet;

  trl_pack_frame u_frame (
      .clk_i       (clk_i),
      .ph_i        (ph),
      .desc_i      (cap_desc_q),
      .bc_i        (cap_bc_q),
      .overloaded_i(overloaded),
      .want_i      (want),
      .grant_i     (grant),
      .offset_o    (offset),
      .total_o     (total),
      .packet_o    (packet)
  );

  // ---------------------------------------------------------------- lanes
  trl_pack_lane u_lane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ph_i         (ph_live),
      .phase_i      (timing.phase),
      .frame_valid_i(cap_flags_q.valid),
      .frame_train_i(cap_flags_q.train),
      .offset_i     (offset),
      .total_i      (total),
      .packet_i     (packet),
      .lane_data_o  (lane_data_o),
      .lane_sof_o   (lane_sof_o),
      .train_drop_o (health.train_drop)
  );

  assign health.mismatch_pack = alloc_mismatch || cap_mismatch || ph_mismatch;

  // the packer needs no TEST flag, CTRL bit or BC[11:9]
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_xmeta;
  assign unused_xmeta = ^{desc.xmeta.test, desc.xmeta.report_corrected, desc.xmeta.bc[BC_BITS-1:BC_FIELD_BITS]};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
