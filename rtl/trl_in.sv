// Input unit: per-module alignment ring and requantization (trl_in_module), the shared phase
// control, and the frame stamp handed to trl_mac with the 48 activations of every module.
module trl_in
  import trl_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input tmr_rst_t                                             rst_tmr_ni,  // one per TMR copy
    input logic                [NUM_MODULES-1:0]                in_valid_i,
    input logic                [NUM_MODULES-1:0][BEAT_BITS-1:0] in_data_i,
          trl_timing_if.unit                                    timing,
          trl_cfg_if.in                                         cfg,
          trl_ctx_stream_if.in                                  ctx_state,
          trl_act_if.src                                        act,
          trl_health_if.in                                      health
);
  localparam int unsigned BEAT_IDX_BITS = $clog2(NUM_BEATS);
  // Cycles from a beat's ring read to its activation register load: RAM, decode, gain.
  localparam int unsigned ACT_LAT = 3;
  localparam logic [PHASE_BITS-1:0] STAMP_PHASE = PHASE_BITS'(1);
  localparam logic [PHASE_BITS-1:0] ACT_VALID_PHASE = PHASE_BITS'(1);  // of crossing t + 2
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(CYCLES_PER_XING - 1);

  // ---------------------------------------------------------------- phase control
  // Decoded for the next cycle and registered in every module, so these nets end in the modules'
  // copy flops and in no module logic (trl_in_module says where a copy differs from the decode
  // of its own cycle's phase, and why that result is not used).
  logic [   PHASE_BITS-1:0] next_phase;
  logic                     wr_en;  // the beat arriving now is written next cycle
  logic [    SLOT_BITS-1:0] wr_slot;
  logic [BEAT_IDX_BITS-1:0] wr_beat;
  logic                     ring_clear;  // next cycle unlocked
  logic                     rd_en;
  logic [    SLOT_BITS-1:0] rd_slot_base;  // crossing - 1, mod 16
  logic [BEAT_IDX_BITS-1:0] rd_beat;
  logic [   PHASE_BITS-1:0] act_offset;  // phases since beat 0's activation load, mod 10
  logic                     act_en;
  logic [BEAT_IDX_BITS-1:0] act_beat;
  logic                     dec_test;  // decode TEST_PATTERN instead of the ring output
  logic                     act_pattern;  // load beat 0's activations from the pattern pass

  // Unlocked (phase 0): 1, as after a locking strobe now. Forced outside 0..9: 0, as unlocked.
  assign next_phase = (timing.phase >= LAST_PHASE) ? '0 : timing.phase + PHASE_BITS'(1);

  // Beat b arrives on (a, b) and is written on (a, b + 1) from the input register. The locking
  // cycle's beat is beat 0 of crossing 0, written on (0, 1): the module writes slot 0, beat 0 on
  // every cycle of its ring-clear copy, the last of them (0, 1).
  assign wr_en = timing.locked && (timing.phase < PHASE_BITS'(NUM_BEATS));
  assign ring_clear = !timing.locked || (timing.phase > LAST_PHASE);
  assign wr_slot = ring_clear ? '0 : timing.xing_slot;
  assign wr_beat = ring_clear ? '0 : timing.phase[BEAT_IDX_BITS-1:0];

  // Aligned crossing t is read during crossing t + 1, beat b on phase b.
  assign rd_en = !ring_clear && (next_phase < PHASE_BITS'(NUM_BEATS));
  assign rd_slot_base = timing.xing_slot - SLOT_BITS'(timing.phase != LAST_PHASE);
  // Beat 0 on phases 8 and 9 too, so the decode stage's beat on phase 0 is beat 0.
  assign rd_beat = (next_phase < PHASE_BITS'(NUM_BEATS)) ? next_phase[BEAT_IDX_BITS-1:0] : '0;

  // Activation registers of beat b load on phase b + 3; beat 7 on phase 0 of crossing t + 2.
  assign act_offset = (next_phase >= PHASE_BITS'(ACT_LAT)) ?
      next_phase - PHASE_BITS'(ACT_LAT) :
      next_phase + PHASE_BITS'(CYCLES_PER_XING - ACT_LAT);
  assign act_beat = act_offset[BEAT_IDX_BITS-1:0];

  // TEST of frame t is on the event from (t + 1, 1), the cycle beat 0 is decoded: too late for a
  // registered select. So the idle decode slot (t + 1, 0) always decodes the pattern's beat 0, and
  // a TEST frame loads beat 0 from it on (t + 1, 2) instead of from the ring on (t + 1, 3). The
  // select of beats 1..7 (phases 2..8) is the event of the cycle before.
  assign dec_test = (next_phase == '0) || ((next_phase != PHASE_BITS'(1)) && timing.evt.test);
  assign act_pattern = (next_phase == PHASE_BITS'(ACT_LAT - 1)) && timing.evt.test;
  assign act_en = (act_offset < PHASE_BITS'(NUM_BEATS)) && !((act_offset == '0) && timing.evt.test);

  // Last cycle's phase held a beat (0..7): on a forced phase that beat's arrival is cut, and the
  // module counts it on the next cycle.
  logic held_beat_q;
  logic cut_en;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_beat_q <= 1'b0;
    end else begin
      held_beat_q <= timing.phase < PHASE_BITS'(NUM_BEATS);
    end
  end

  assign cut_en = timing.locked && (timing.phase > LAST_PHASE) && held_beat_q;

  // ---------------------------------------------------------------- modules
  logic [NUM_MODULES-1:0] module_mismatch;
  logic [NUM_MODULES-1:0] frame_err;

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_module
    trl_in_module u_module (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .rst_tmr_ni    (rst_tmr_ni),
        .in_valid_i    (in_valid_i[m]),
        .in_data_i     (in_data_i[m]),
        .wr_en_i       (wr_en),
        .wr_slot_i     (wr_slot),
        .wr_beat_i     (wr_beat),
        .cut_en_i      (cut_en),
        .ring_clear_i  (ring_clear),
        .rd_en_i       (rd_en),
        .rd_slot_base_i(rd_slot_base),
        .rd_beat_i     (rd_beat),
        .dec_test_i    (dec_test),
        .act_en_i      (act_en),
        .act_beat_i    (act_beat),
        .act_pattern_i (act_pattern),
        .align_delay_i (cfg.align_delay[m]),
        .shift_in_i    (cfg.shift_in[m]),
        .pedestal_i    (cfg.pedestal[m]),
        .gain_i        (cfg.gain[m]),
        .test_pattern_i(cfg.test_pattern),
        .act_o         (act.act[m]),
        .frame_err_o   (frame_err[m]),
        .mismatch_o    (module_mismatch[m])
    );
  end

  assign health.frame_err = frame_err;

  // ---------------------------------------------------------------- frame stamp at (t + 1, 1)
  typedef struct packed {
    logic                   locked;       // stamped after lock: the frame is handed over
    xing_meta_t             xmeta;
    logic [NUM_MODULES-1:0] quarantined;
    logic [NUM_MODULES-1:0] sel_staging;
  } stamp_t;

  localparam stamp_t STAMP_RESET = '{locked: 1'b0, xmeta: '0, quarantined: '1, sel_staging: '0};

  stamp_t stamp_d;
  stamp_t stamp_q;
  logic   stamp_en;
  logic   stamp_mismatch;

  always_comb begin
    stamp_d                        = STAMP_RESET;
    stamp_d.locked                 = timing.locked;
    stamp_d.xmeta                  = timing.evt;
    stamp_d.xmeta.report_corrected = cfg.report_corrected;
    stamp_d.quarantined            = ctx_state.quarantined;
    stamp_d.sel_staging            = ctx_state.sel_staging;
  end

  assign stamp_en = (timing.phase == STAMP_PHASE);

  // The stamp holds the quarantine of the frame: triplicated like the state it copies.
  trl_tmr_reg #(
      .WIDTH      ($bits(stamp_t)),
      .RESET_VALUE(STAMP_RESET)
  ) u_stamp (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (stamp_en),
      .d_i       (stamp_d),
      .q_o       (stamp_q),
      .mismatch_o(stamp_mismatch)
  );

  // ---------------------------------------------------------------- hand-over to trl_mac at (t + 2, 1)
  logic act_valid_next;
  logic act_valid_q;

  // act.valid drives trl_mac's frame control; each module's map capture in trl_mac registers its
  // own copy from act.valid_next, so neither net reaches the 48 x 8 capture flops of every module.
  assign act_valid_next = timing.locked && stamp_q.locked &&
      (timing.phase == ACT_VALID_PHASE - PHASE_BITS'(1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
    end else begin
      act_valid_q <= act_valid_next;
    end
  end

  assign act.valid      = act_valid_q;
  assign act.valid_next = act_valid_next;
  assign act.xmeta      = stamp_q.xmeta;

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_fmeta
    assign act.fmeta[m] = '{
            quarantined: stamp_q.quarantined[m],
            sel_staging: stamp_q.sel_staging[m],
            poison: 1'b0,
            corrected: 1'b0
        };
  end

  // ---------------------------------------------------------------- health
  logic mismatch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mismatch_q <= 1'b0;
    end else begin
      mismatch_q <= stamp_mismatch || (|module_mismatch);
    end
  end

  assign health.mismatch_in = mismatch_q;

endmodule
