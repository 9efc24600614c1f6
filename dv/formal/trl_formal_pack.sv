// Formal harness of trl_pack (build TRL_BUILD_FORMAL3): free descriptors on the hand-over
// schedule, free timing event; the packer properties of trl_formal_pack_props and
// trl_formal_pack_stage_props as immediate asserts, one set per task (trl_pack.sby).
module trl_formal_pack
  import trl_pkg::*;
(
    input logic                              clk_i,
    input logic                              lock_i,       // first strobe: phase 0 of crossing 0
    input logic                              run_i,        // early strobes (xmeta.valid 0) start
    input logic                              frames_i,     // aligned crossing 0 starts (crossing 5 latest)
    input pkt_desc_t  [NUM_MODULES-1:0]      desc_i,       // free in every cycle
    input xing_meta_t                        xmeta_i,
    input xing_meta_t                        evt_i,
    input logic                              bc_zero_i,
    input logic       [MODULE_IDX_BITS-1:0]  pick_module_i,  // held after reset: a free constant
    input logic       [3:0]                  pick_slot_i
);
  localparam int unsigned DEFICIT_BITS = 6;  // D_m of the formal packer build
  localparam int unsigned DESC_PHASE = 1;
  localparam int unsigned EVT_PHASE = 1;
  localparam int unsigned FIRST_DESC_XING = 5;  // aligned crossing 0 at (5, 1)
  localparam int unsigned XING_CNT_BITS = 3;

  // ---------------------------------------------------------------- reset, timing
  logic [1:0] rst_cnt_q = '0;  // formal initial state: reset for the first cycles
  logic rst_n;
  logic locked_q;
  logic [PHASE_BITS-1:0] phase_q;
  logic [SLOT_BITS-1:0] slot_q;
  logic [XING_CNT_BITS-1:0] xing_cnt_q;  // crossings since the lock, saturating
  logic running_q;
  logic frames_q;
  logic running;
  logic frames;
  xing_meta_t evt_q;

  assign rst_n = rst_cnt_q == 2'd3;

  always_ff @(posedge clk_i) begin
    if (!rst_n) rst_cnt_q <= rst_cnt_q + 2'd1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      phase_q <= '0;
      slot_q <= '0;
      xing_cnt_q <= '0;
      running_q <= 1'b0;
      frames_q <= 1'b0;
      evt_q <= '0;
    end else begin
      if (!locked_q) begin
        locked_q <= lock_i;
      end else begin
        phase_q <= (phase_q == PHASE_BITS'(CYCLES_PER_XING - 1)) ? '0 : phase_q + PHASE_BITS'(1);
        if (phase_q == PHASE_BITS'(CYCLES_PER_XING - 1)) begin
          slot_q <= slot_q + SLOT_BITS'(1);
          if (xing_cnt_q != '1) xing_cnt_q <= xing_cnt_q + XING_CNT_BITS'(1);
        end
        // event of the crossing before, held from phase 1 to the next phase 0
        if (phase_q == PHASE_BITS'(EVT_PHASE - 1)) begin
          evt_q <= evt_i;
          evt_q.valid <= xing_cnt_q != '0;
        end
        // early strobes (xmeta.valid 0) from a free crossing, as trl_fmt may send them
        if (phase_q == PHASE_BITS'(DESC_PHASE - 1) && run_i) running_q <= 1'b1;
        if (phase_q == PHASE_BITS'(DESC_PHASE - 1) && frames_i && xing_cnt_q != '0) frames_q <= 1'b1;
      end
    end
  end

  // descriptors of aligned crossings 0, 1, ... every crossing from (5, 1) on; the proofs let them
  // start earlier (from crossing 1), which shortens the traces and covers the schedule
  assign frames = frames_q || xing_cnt_q > XING_CNT_BITS'(FIRST_DESC_XING) ||
      (xing_cnt_q == XING_CNT_BITS'(FIRST_DESC_XING) && phase_q >= PHASE_BITS'(DESC_PHASE));
  assign running = running_q || frames;

  trl_timing_if timing ();
  trl_desc_if desc ();
  trl_health_if health ();

  assign timing.locked = locked_q;  // from its first cycle: phase 0 of crossing 0
  assign timing.phase = phase_q;
  assign timing.xing_start = locked_q && phase_q == '0;
  assign timing.xing_slot = slot_q;
  assign timing.evt = evt_q;
  assign timing.bc_zero_next = bc_zero_i;

  always_comb begin
    desc.valid = locked_q && running && phase_q == PHASE_BITS'(DESC_PHASE);
    desc.desc = desc_i;
    desc.xmeta = xmeta_i;
    desc.xmeta.valid = frames;
  end

  // ---------------------------------------------------------------- descriptor rules
  // What trl_fmt guarantees (Packets and lane frame, Packet): n = popcount, L = 16 or 28 + 6 n, the
  // ranks of the present latents 0..n-1 once each. Their value order is not assumed: the packer
  // keeps by rank only, so the proof holds for any ranking.
  logic [NUM_MODULES-1:0] desc_legal;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      desc_legal[m] = desc_i[m].count == popcount12(desc_i[m].present) &&
          desc_i[m].len == (desc_i[m].header_only ? LEN_BITS'(HDR_BITS) :
          LEN_BITS'(BASE_PKT_BITS) + LEN_BITS'(LATENT_BITS) * LEN_BITS'(desc_i[m].count));
      for (int unsigned n = 0; n < NUM_LATENTS; n++) begin
        if (desc_i[m].present[n]) begin
          if (desc_i[m].rank[n] >= desc_i[m].count) desc_legal[m] = 1'b0;
          for (int unsigned j = n + 1; j < NUM_LATENTS; j++) begin
            if (desc_i[m].present[j] && desc_i[m].rank[n] == desc_i[m].rank[j]) desc_legal[m] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (desc.valid && frames) assume (&desc_legal);
  end

  // Counting fact of legal ranks: the present ranks are 0..n-1, so min(k, n) of them are below k.
  // It follows from desc_legal (rank_lemma task); the frame proofs assume it of the checked
  // frame's descriptors, since the solver cannot derive this pigeonhole argument in time.
  function automatic logic rank_count_ok(input pkt_desc_t d);
    logic [NUM_LATENTS-1:0] below;
    rank_count_ok = 1'b1;
    for (int unsigned k = 0; k <= NUM_LATENTS; k++) begin
      for (int unsigned n = 0; n < NUM_LATENTS; n++) below[n] = d.rank[n] < RANK_BITS'(k);
      if (popcount12(d.present & below) !=
          ((COUNT_BITS'(k) < d.count) ? COUNT_BITS'(k) : d.count)) begin
        rank_count_ok = 1'b0;
      end
    end
  endfunction

`ifdef PROVE_LEMMA
  always_comb begin
    // one descriptor is enough: the three are free and checked by the same loop body
    if (desc_legal[0]) assert (rank_count_ok(desc_i[0]));
  end
`endif

`ifdef RANK_LEMMA_PORT  // the stage tasks: on every legal descriptor at the port
  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      if (desc.valid && frames) assume (rank_count_ok(desc_i[m]));
    end
  end
`endif

  // ---------------------------------------------------------------- design and properties
  logic [NUM_LANES-1:0][LANE_BITS-1:0] lane_data;
  logic lane_sof;

  trl_pack u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .rst_tmr_ni ({TMR_COPIES{rst_n}}),
      .timing     (timing),
      .desc       (desc),
      .lane_data_o(lane_data),
      .lane_sof_o (lane_sof),
      .health     (health)
  );

  logic sof_ok;
  logic frame_check;
  logic train_check;
  logic [NUM_MODULES-1:0] fit_ok;
  logic [NUM_MODULES-1:0] min_ok;
  logic [NUM_MODULES-1:0] once_ok;
  logic cap_ok;
  logic train_ok;
  logic deficit_ok;
  logic start_ok;

  trl_formal_pack_props #(
      .DEFICIT_BITS(DEFICIT_BITS)
  ) u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .locked_i     (timing.locked),
      .phase_i      (timing.phase),
      .desc_valid_i (desc.valid),
      .desc_i       (desc.desc),
      .xmeta_i      (desc.xmeta),
      .lane_data_i  (lane_data),
      .lane_sof_i   (lane_sof),
      .deficit_c0_i (u_dut.u_alloc.u_deficit.copy_q[0]),
      .deficit_c1_i (u_dut.u_alloc.u_deficit.copy_q[1]),
      .deficit_c2_i (u_dut.u_alloc.u_deficit.copy_q[2]),
      .start_c0_i   (u_dut.u_alloc.u_start.copy_q[0]),
      .start_c1_i   (u_dut.u_alloc.u_start.copy_q[1]),
      .start_c2_i   (u_dut.u_alloc.u_start.copy_q[2]),
      .sof_ok_o     (sof_ok),
      .frame_check_o(frame_check),
      .train_check_o(train_check),
      .fit_ok_o     (fit_ok),
      .min_ok_o     (min_ok),
      .once_ok_o    (once_ok),
      .cap_ok_o     (cap_ok),
      .train_ok_o   (train_ok),
      .deficit_ok_o (deficit_ok),
      .start_ok_o   (start_ok)
  );

  logic alloc_ok;
  logic alloc_hold_ok;
  logic content_ok;
  logic chain_ok;
  logic slice_ok;
  logic offsets_ok;
  logic [MODULE_IDX_BITS-1:0] pick_module_q;
  logic [3:0] pick_slot_q;

  always_ff @(posedge clk_i) begin
    pick_module_q <= pick_module_i;
    pick_slot_q <= pick_slot_i;
  end

  always_comb begin
    if (rst_n) assume (pick_module_i == pick_module_q && pick_slot_i == pick_slot_q);
  end
  logic guarantee_ok;
  logic frame_hold_ok;
  logic lane_ok;

  trl_formal_pack_stage_props u_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .locked_i       (timing.locked),
      .phase_i        (timing.phase),
      .desc_valid_i   (desc.valid),
      .desc_i         (desc.desc),
      .xmeta_i        (desc.xmeta),
      .overloaded_i   (u_dut.overloaded),
      .want_i         (u_dut.want),
      .grant_i        (u_dut.grant),
      .offset_i       (u_dut.offset),
      .total_i        (u_dut.total),
      .packet_i       (u_dut.packet),
      .lane_data_i    (lane_data),
      .lane_sof_i     (lane_sof),
      .pick_module_i  (pick_module_i),
      .pick_slot_i    (pick_slot_i),
      .alloc_ok_o     (alloc_ok),
      .alloc_hold_ok_o(alloc_hold_ok),
      .content_ok_o   (content_ok),
      .chain_ok_o     (chain_ok),
      .slice_ok_o     (slice_ok),
      .offsets_ok_o   (offsets_ok),
      .guarantee_ok_o (guarantee_ok),
      .frame_hold_ok_o(frame_hold_ok),
      .lane_ok_o      (lane_ok)
  );

  // the stage tasks' checks start with the first capture on phase 1 after the lock
  logic cap_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) cap_seen_q <= 1'b0;
    else if (locked_q && phase_q == PHASE_BITS'(1)) cap_seen_q <= 1'b1;
  end

`ifdef STAGE_TASK
  always_comb begin
    if (rst_n) begin
      assert (cap_seen_q == (locked_q && (phase_q >= PHASE_BITS'(2) || xing_cnt_q != '0)));
    end
  end
`endif

  always_comb begin
    // the harness's own timing state, for the induction
    if (rst_n) begin
      assert (phase_q < PHASE_BITS'(CYCLES_PER_XING));
      assert (locked_q || phase_q == '0);
      assert (locked_q || (!running_q && !frames_q && xing_cnt_q == '0));
      // the event is valid from crossing 1 of the lock; the packer takes no frame before it
      assert (evt_q.valid == (locked_q && (phase_q == '0 ? xing_cnt_q > XING_CNT_BITS'(1) :
          xing_cnt_q != '0)));
      assert (!frames_q || xing_cnt_q != '0);
      assert (!u_props.frame_on_q || u_props.beat_q < 4'(CYCLES_PER_XING));
`ifndef STAGE_TASK  // the stage tasks check lane_sof in lane_ok, with their own lemmas
      assert (sof_ok);  // ties the packer's frame state to the schedule
`endif
    end
    if (rst_n) begin
`ifdef PROVE_GUARANTEE
      if (frame_check) assert (&fit_ok);
      if (frame_check) assert (&min_ok);
`endif
`ifdef PROVE_FRAME
      if (frame_check) assert (&once_ok);
      if (frame_check) assert (cap_ok);
      if (train_check) assert (train_ok);
`endif
`ifdef PROVE_FRAME_ONCE  // frame_free split in two: packets, then length and fill
      if (frame_check) assert (&once_ok);
`endif
`ifdef PROVE_FRAME_CAP
      if (frame_check) assert (cap_ok);
      if (train_check) assert (train_ok);
`endif
`ifdef PROVE_DEFICIT
      assert (deficit_ok);
      assert (start_ok);
`endif
`ifdef PROVE_ALLOC  // stage 1, every crossing
      assert (alloc_ok);
      assert (alloc_hold_ok);
`endif
`ifdef PROVE_BUILD  // stage 2, every crossing, on stage 1's guarantee; sliced (content_ok, chain_ok)
      assume (alloc_ok);
      assume (alloc_hold_ok);
      assert (slice_ok);
      assert (offsets_ok);
      assert (guarantee_ok);
      assert (frame_hold_ok);
`endif
`ifdef PROVE_LANE  // stage 3, every crossing, on stage 2's guarantee
      assume (chain_ok);
      assume (frame_hold_ok);
      assert (lane_ok);
`endif
    end
  end

`ifdef PROVE_BUILD
  // Induction lemmas: each packet-building register holds the values of the crossing the
  // checker captured, from its load until the next load (phases after the load, through phase 1).
  localparam int unsigned OFFSET_BITS = $clog2(LINK_BITS + 1);
  logic [NUM_MODULES-1:0][OFFSET_BITS-1:0] exp_offset;
  logic [OFFSET_BITS+1:0] exp_total;
  logic [NUM_MODULES-1:0][NUM_LATENTS-1:0][4:0] exp_slot;
  logic after_trunc;
  logic after_offset;
  logic after_packet;

  always_comb begin
    exp_total = '0;
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      exp_offset[m] = OFFSET_BITS'(exp_total);
      exp_total = exp_total + (OFFSET_BITS + 2)'(u_stage.exp_len[m]);
      for (int unsigned n = 0; n < NUM_LATENTS; n++) begin
        exp_slot[m][n] = 5'(popcount12(u_stage.exp_kept[m] & ((NUM_LATENTS'(1) << n) - 1'b1)));
      end
    end
  end

  // trl_pack_frame's phase-6 lengths, registered here as its bound checker keeps them (the RTL
  // holds no register that only an assertion reads)
  logic [NUM_MODULES-1:0][LEN_BITS-1:0] frame_len_q;

  always_ff @(posedge clk_i) begin
    if (u_dut.u_frame.ph_i[6]) frame_len_q <= u_dut.u_frame.len_d;
  end

  assign after_trunc = locked_q && (phase_q >= PHASE_BITS'(7) || phase_q <= PHASE_BITS'(1));
  assign after_offset = locked_q && (phase_q >= PHASE_BITS'(8) || phase_q <= PHASE_BITS'(1));
  assign after_packet = locked_q && (phase_q >= PHASE_BITS'(9) || phase_q <= PHASE_BITS'(1));

  always_comb begin
    if (rst_n) assert (!u_stage.frame_q || cap_seen_q);
    if (rst_n && cap_seen_q) begin
      assert (u_dut.cap_desc_q == u_stage.desc_q && u_dut.cap_bc_q == u_stage.bc_q);
    end
    if (rst_n && u_stage.frame_q) begin
      for (int unsigned m = 0; m < NUM_MODULES; m++) begin  // the captured descriptors' rules
        assert (u_stage.desc_q[m].count == popcount12(u_stage.desc_q[m].present) &&
                u_stage.desc_q[m].len == (u_stage.desc_q[m].header_only ? LEN_BITS'(HDR_BITS) :
                LEN_BITS'(BASE_PKT_BITS) + LEN_BITS'(LATENT_BITS) * LEN_BITS'(u_stage.desc_q[m].count)));
        assert (rank_count_ok(u_stage.desc_q[m]));
      end
      // the allocation assumed on phase 6 holds until its registers reload
      if (locked_q && (phase_q >= PHASE_BITS'(6) || phase_q <= PHASE_BITS'(1))) begin
        assert (u_stage.alloc_rule);
      end
      if (after_trunc) begin
        assert (u_dut.u_frame.kept_q == u_stage.exp_kept);
        assert (u_dut.u_frame.trunc_q == u_stage.exp_trunc);
        assert (frame_len_q == u_stage.exp_len);
        // one group of four in the formal build: in-group offsets are the frame offsets
        assert (u_dut.u_frame.local_q == exp_offset);
        assert (32'(u_dut.u_frame.group_len_q[0]) == 32'(exp_total));
      end
      if (after_offset) begin
        assert (u_dut.u_frame.offset_q == exp_offset);
        assert (32'(u_dut.u_frame.total_q) == 32'(exp_total));
        assert (u_dut.u_frame.slot_q == exp_slot);
      end
      if (after_packet) assert (u_stage.slice_rule);
    end
  end
`endif

`ifdef PROVE_LANE
  // Induction lemmas: the packer's frame flags and send flags hold the captured crossing's, and
  // the expected frame is the one of the packets and offsets still held (phases 0..7).
  always_comb begin
    if (rst_n) assert (!u_stage.exp_armed_q || cap_seen_q);
    if (rst_n && cap_seen_q) begin
      assert (u_dut.cap_flags_q.valid == u_stage.frame_q && u_dut.cap_flags_q.train == u_stage.train_q);
    end
    if (rst_n && locked_q && u_stage.exp_armed_q && phase_q != PHASE_BITS'(9)) begin
      assert (u_dut.u_lane.send_valid_q == u_stage.exp_frame_q);
      assert (u_dut.u_lane.send_train_q == u_stage.exp_train_q);
    end
    if (rst_n && locked_q && cap_seen_q && phase_q == PHASE_BITS'(9)) begin
      assert (u_dut.u_lane.send_valid_q == u_stage.frame_q);
      assert (u_dut.u_lane.send_train_q == u_stage.train_q);
    end
    if (rst_n && locked_q && u_stage.exp_armed_q && phase_q <= PHASE_BITS'(7)) begin
      assert (u_stage.exp_bits_q == u_stage.exp_bits_d);
      if (u_stage.exp_frame_q) assert (u_stage.chain_rule);  // the chain assumed on phase 9, held
    end
  end
`endif

`ifdef RANK_LEMMA
  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      if (frame_check) assume (rank_count_ok(u_props.frame_desc_q[m]));
    end
  end
`endif

`ifdef FREE_STATE
  // Assume-guarantee split: the sby script cuts the deficits and the start free (cutpoint on
  // u_deficit, u_start); they keep the bound the deficit task proves (j largest voted D_m sum to
  // at most j (N - j) S / 2, all to 0, s < N), copies equal, and change only where the register
  // loads (deficit_en, en_i).
  logic [NUM_MODULES*DEFICIT_BITS-1:0] deficit_past_q;
  logic [MODULE_IDX_BITS-1:0] start_past_q;
  logic deficit_hold_q;
  logic start_hold_q;

  always_ff @(posedge clk_i) begin
    deficit_past_q <= u_dut.u_alloc.u_deficit.copy_q[0];
    start_past_q <= u_dut.u_alloc.u_start.copy_q[0];
    deficit_hold_q <= rst_n && !(|u_dut.u_alloc.deficit_en);
    start_hold_q <= rst_n && !u_dut.u_alloc.u_start.en_i;
  end

  always_comb begin
    assume (deficit_ok && start_ok);
    assume (u_dut.u_alloc.u_deficit.copy_q[1] == u_dut.u_alloc.u_deficit.copy_q[0] &&
            u_dut.u_alloc.u_deficit.copy_q[2] == u_dut.u_alloc.u_deficit.copy_q[0]);
    assume (u_dut.u_alloc.u_start.copy_q[1] == u_dut.u_alloc.u_start.copy_q[0] &&
            u_dut.u_alloc.u_start.copy_q[2] == u_dut.u_alloc.u_start.copy_q[0]);
    if (deficit_hold_q && rst_n) assume (u_dut.u_alloc.u_deficit.copy_q[0] == deficit_past_q);
    if (start_hold_q && rst_n) assume (u_dut.u_alloc.u_start.copy_q[0] == start_past_q);
  end
`endif

`ifdef COVER
  always_comb begin
    if (rst_n) begin
      cover (frame_check && u_props.pkt_t != '0);  // a checked frame with a truncated packet
    end
  end
`endif
endmodule
