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
  localparam int unsigned DEC_LAT = 1;  // ring read to the decode stage
  localparam logic [PHASE_BITS-1:0] STAMP_PHASE = PHASE_BITS'(1);
  localparam logic [PHASE_BITS-1:0] ACT_VALID_PHASE = PHASE_BITS'(1);  // of crossing t + 2
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(CYCLES_PER_XING - 1);

  // ---------------------------------------------------------------- phase control
  logic                     beat_phase;  // phases 0..7 after lock: a ring read
  logic [   PHASE_BITS-1:0] wr_offset;  // phase - 1
  logic                     wr_en;
  logic [    SLOT_BITS-1:0] wr_slot;
  logic [BEAT_IDX_BITS-1:0] wr_beat;
  logic [    SLOT_BITS-1:0] rd_slot_base;
  logic [BEAT_IDX_BITS-1:0] rd_beat;
  logic [BEAT_IDX_BITS-1:0] dec_beat;
  logic [   PHASE_BITS-1:0] act_offset;  // phases since beat 0's activation load, mod 10
  logic                     act_en;
  logic [BEAT_IDX_BITS-1:0] act_beat;

  assign beat_phase = timing.locked && (timing.phase < PHASE_BITS'(NUM_BEATS));

  // Beat b arrives on (a, b) and is written on (a, b + 1) from the input register. Decoded on
  // the write cycle, since the lock shows from (0, 1): the beat of the locking cycle is beat 0.
  assign wr_offset = timing.phase - PHASE_BITS'(1);
  assign wr_en = timing.locked && (timing.phase != '0) && (wr_offset < PHASE_BITS'(NUM_BEATS));
  assign wr_slot = timing.xing_slot;
  assign wr_beat = wr_offset[BEAT_IDX_BITS-1:0];

  // Aligned crossing t is read during crossing t + 1, beat b on phase b.
  assign rd_slot_base = timing.xing_slot - SLOT_BITS'(1);
  assign rd_beat = timing.phase[BEAT_IDX_BITS-1:0];
  // Ring output of beat b on phase b + 1 (phases 1..8).
  assign dec_beat = timing.phase[BEAT_IDX_BITS-1:0] - BEAT_IDX_BITS'(DEC_LAT);
  // Activation registers of beat b load on phase b + 3; beat 7 on phase 0 of crossing t + 2.
  assign act_offset = (timing.phase >= PHASE_BITS'(ACT_LAT)) ?
      timing.phase - PHASE_BITS'(ACT_LAT) :
      timing.phase + PHASE_BITS'(CYCLES_PER_XING - ACT_LAT);
  assign act_en = act_offset < PHASE_BITS'(NUM_BEATS);
  assign act_beat = act_offset[BEAT_IDX_BITS-1:0];

  // Phase of the beat in the input registers (last cycle's; the locking cycle is phase 0). On a
  // forced phase it tells whether that beat belongs to the arrival the restart cuts.
  logic held_beat_q;  // a beat, phase 0..7
  logic held_first_q;  // beat 0
  logic cut_en;  // the restart cuts the held beat's arrival: judge its missing flag now

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_beat_q  <= 1'b0;
      held_first_q <= 1'b0;
    end else begin
      held_beat_q  <= timing.phase < PHASE_BITS'(NUM_BEATS);
      held_first_q <= timing.phase == '0;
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
        .cut_first_i   (held_first_q),
        .ring_clear_i  (!timing.locked),
        .rd_en_i       (beat_phase),
        .rd_slot_base_i(rd_slot_base),
        .rd_beat_i     (rd_beat),
        .dec_beat_i    (dec_beat),
        .test_i        (timing.evt.test),
        .act_en_i      (act_en),
        .act_beat_i    (act_beat),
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
  logic act_valid_q;

  // Registered: the valid fans out to every activation capture register of trl_mac.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
    end else begin
      act_valid_q <= timing.locked && stamp_q.locked &&
          (timing.phase == ACT_VALID_PHASE - PHASE_BITS'(1));
    end
  end

  assign act.valid = act_valid_q;
  assign act.xmeta = stamp_q.xmeta;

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
