// Fast-command decoder and timing: input register, phase lock and counters, BC and the orbit
// boundary, training window, the event of aligned crossing k (computed in crossing k+1), the
// training and phase watchdogs, and the phase restart.
module trl_fc
  import trl_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input tmr_rst_t              rst_tmr_ni,   // one per TMR copy
    input logic                  fc_strobe_i,
    input logic            [7:0] fc_code_i,
          trl_cfg_if.fc          cfg,
          trl_timing_if.fc       timing,
          trl_health_if.fc       health
);
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(CYCLES_PER_XING - 1);
  localparam logic [PHASE_BITS-1:0] RESTART_PHASE = '1;  // 15, as a forced value shows
  localparam int unsigned RUN_BITS = $clog2(PHASE_RELOCK_RUN + 1);
  localparam logic [RUN_BITS-1:0] RUN_FULL = RUN_BITS'(PHASE_RELOCK_RUN);

  // Decoded command of one crossing, kept until its event is computed one crossing later.
  typedef struct packed {
    logic bcr;
    logic test;
    logic resync;
    logic link_reset;
  } fc_cmd_t;

  localparam int unsigned CMD_BITS = $bits(fc_cmd_t);
  localparam int unsigned EVT_BITS = $bits(xing_meta_t);
  // The strobe of port phase 0 is decoded from the input register on phase 1.
  localparam logic [PHASE_BITS-1:0] DECODE_PHASE = PHASE_BITS'(1);

  typedef struct packed {
    logic                  strobe;
    logic [7:0]            code;
    logic [PHASE_BITS-1:0] phase;   // port cycle's (0 while unlocked), kept past a forced phase
  } fc_in_t;

  fc_in_t fc_in_d;
  fc_in_t fc_in_q;  // port values of the previous cycle
  logic   mm_in;

  // Run of off-phase strobes on one phase, no other strobe of a known code between them.
  typedef struct packed {
    logic [RUN_BITS-1:0]   len;
    logic [PHASE_BITS-1:0] phase;
  } run_t;

  run_t run_d;
  run_t run_q;
  logic run_en;
  logic offphase_now;  // off-phase strobe of any code (FC_PHASE_ERR_CNT)
  logic run_count;  // off-phase strobe with a code of the table
  logic run_same;
  logic relock_now;
  logic strobe_phase0;  // registered strobe was on phase 0, or the locking one

  logic locked_q;
  logic [PHASE_BITS-1:0] phase_voted;  // u_phase
  logic [PHASE_BITS-1:0] phase_due;  // u_phase_due, the shadow
  logic phase_jump;
  logic [PHASE_BITS-1:0] phase_q;  // as every unit sees it: 15 on a forced value
  logic [SLOT_BITS-1:0] slot_q;
  fc_cmd_t cmd_q;
  xing_meta_t evt_q;
  logic [TRAIN_LEN_BITS-1:0] train_left_q;  // training crossings still due after the last event
  logic [TRAIN_LEN_BITS-1:0] train_wdog_q;  // training crossings still allowed by the watchdog

  logic locked_d;
  logic port_code_known;  // fc_code_i is a code of the table
  logic lock_strobe;  // a strobe that may lock: the table's codes only
  logic [PHASE_BITS-1:0] phase_d;  // u_phase's next value, from its own voted value
  logic [PHASE_BITS-1:0] phase_due_d;  // u_phase_due's, from the shadow's own voted value
  logic phase_wrap;
  logic bc_synced_q;  // BC follows the sender: from reset, or from the first BCR after a restart
  logic bc_synced_d;
  logic orbit_boundary;
  logic [SLOT_BITS-1:0] slot_d;
  logic decode_now;
  logic code_known;
  fc_cmd_t cmd_d;
  logic evt_en;
  logic evt_load;
  xing_meta_t evt_d;
  logic [TRAIN_LEN_BITS-1:0] train_left_d;
  logic [TRAIN_LEN_BITS-1:0] train_wdog_d;
  logic train_trip;
  logic phase_trip;
  logic [BC_BITS:0] bc_inc;
  logic bc_wraps;

  logic mm_locked;
  logic mm_phase;
  logic mm_phase_due;
  logic mm_bc_synced;
  logic mm_slot;
  logic mm_cmd;
  logic mm_evt;
  logic mm_train;
  logic mm_train_wdog;
  logic mm_trip;
  logic mm_run;

  // ---------------------------------------------------------------- input register
  // The ports drive only this register and the lock and phase flops below; every other load,
  // and every unit, sees registered timing.
  assign fc_in_d = '{strobe: fc_strobe_i, code: fc_code_i, phase: locked_q ? phase_q : '0};

  trl_tmr_reg #(
      .WIDTH($bits(fc_in_t))
  ) u_fc_in (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (fc_in_d),
      .q_o       (fc_in_q),
      .mismatch_o(mm_in)
  );

  // ---------------------------------------------------------------- phase lock and counters
  // Phase watchdog: a voted phase outside 0..9 (two copies forced, or the run's 15) or other than
  // the shadow's (two copies of either upset or forced: a jump) is a forced value. The units see
  // 15 on it, so none acts on a phase other than the one due, and the lock drops: the next strobe
  // with a code of the table restarts the crossing count on the sender's phase.
  assign phase_jump = phase_voted != phase_due;
  assign phase_trip = phase_jump || (phase_voted > LAST_PHASE);
  // 15 is all ones, so the select is an OR per bit: with the compare, the only logic between the
  // voters and the units.
  assign phase_q    = phase_trip ? RESTART_PHASE : phase_voted;
  assign phase_wrap = phase_q == LAST_PHASE;
  // Lock only on a code of the table, so noise in step with the crossing never relocks the block.
  // Port to lock and phase flops, about 5 gate levels (2 before): each compare a NAND4 of its one
  // bits and an OR4 of its zero bits into a NOR2, the OR of five with the strobe in two, then the
  // flop's AOI or mux.
  assign port_code_known = fc_code_i inside {FC_IDLE, FC_BCR, FC_RESYNC, FC_TEST, FC_LINK_RESET};
  assign lock_strobe = fc_strobe_i && port_code_known;
  // The locking cycle is phase 0 of crossing 0: the units see the lock from its phase 1. The
  // cycle of a trip unlocks for at least one cycle, so a strobe on it is ignored.
  assign locked_d = !phase_trip && (locked_q || lock_strobe);
  // Each register steps from its own voted value through its own mux and increment, so a
  // transient in either next-value logic loads one register only and shows as a jump. Only the
  // selects (trip, lock, run) are shared; a transient on one of them restarts or unlocks both.
  // The strobe enters only the unlocked leg, last: a short port-to-flop path.
  always_comb begin
    if (phase_trip) begin
      phase_d = '0;
    end else if (!locked_q) begin
      phase_d = PHASE_BITS'(lock_strobe);  // a strobe now is phase 0
    end else if (relock_now) begin
      phase_d = RESTART_PHASE;  // shows on the second cycle after the fourth strobe's port cycle
    end else if (phase_voted == LAST_PHASE) begin
      phase_d = '0;
    end else begin
      phase_d = phase_voted + PHASE_BITS'(1);
    end
  end

  always_comb begin
    if (phase_trip) begin
      phase_due_d = '0;
    end else if (!locked_q) begin
      phase_due_d = PHASE_BITS'(lock_strobe);
    end else if (relock_now) begin
      phase_due_d = RESTART_PHASE;
    end else if (phase_due == LAST_PHASE) begin
      phase_due_d = '0;
    end else begin
      phase_due_d = phase_due + PHASE_BITS'(1);
    end
  end

  // Crossing 0 is the locking crossing, after reset or after a phase trip.
  assign slot_d = locked_q ? slot_q + SLOT_BITS'(1) : '0;

  trl_tmr_reg #(
      .WIDTH(1)
  ) u_locked (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (locked_d),
      .q_o       (locked_q),
      .mismatch_o(mm_locked)
  );

  trl_tmr_reg #(
      .WIDTH(PHASE_BITS)
  ) u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (phase_d),
      .q_o       (phase_voted),
      .mismatch_o(mm_phase)
  );

  // Two copies of either register upset to another value show as a jump.
  trl_tmr_reg #(
      .WIDTH(PHASE_BITS)
  ) u_phase_due (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (phase_due_d),
      .q_o       (phase_due),
      .mismatch_o(mm_phase_due)
  );

  trl_tmr_reg #(
      .WIDTH(SLOT_BITS)
  ) u_slot (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (!locked_q || phase_wrap),
      .d_i       (slot_d),
      .q_o       (slot_q),
      .mismatch_o(mm_slot)
  );

  // ---------------------------------------------------------------- off-phase run
  // Decoded from the input register, so the run logic and the code test stay off the port-to-
  // phase path. Only strobes with a code of the table count: noise neither extends nor ends a
  // run. One on phase 0 ends it, one on another phase starts a new one; trip and unlock clear it.
  assign offphase_now = fc_in_q.strobe && locked_q && !strobe_phase0;
  assign run_count    = offphase_now && code_known;
  assign run_same     = (run_q.len != '0) && (run_q.phase == fc_in_q.phase);
  assign relock_now   = run_count && run_same && (run_q.len >= RUN_FULL - RUN_BITS'(1));
  assign run_en       = !locked_q || phase_trip || (fc_in_q.strobe && code_known);

  always_comb begin
    run_d = '0;
    if (run_count && !phase_trip) begin
      run_d.phase = fc_in_q.phase;
      run_d.len   = run_same ? run_q.len + RUN_BITS'(1) : RUN_BITS'(1);
      if (relock_now) run_d.len = RUN_FULL;  // held at 4 if a forced phase overrides the 15
    end
  end

  trl_tmr_reg #(
      .WIDTH($bits(run_t))
  ) u_run (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (run_en),
      .d_i       (run_d),
      .q_o       (run_q),
      .mismatch_o(mm_run)
  );

  // ---------------------------------------------------------------- command decode
  // The strobe's own phase travels with it, so one shown on a forced phase (a restart on phase 1)
  // is still a phase-0 strobe. The locking strobe (phase 0 while unlocked) is decoded the same way.
  assign strobe_phase0 = fc_in_q.phase == '0;
  assign decode_now = fc_in_q.strobe && strobe_phase0 && locked_q;
  assign code_known = (fc_in_q.code == FC_IDLE) || (fc_in_q.code == FC_BCR)
      || (fc_in_q.code == FC_RESYNC) || (fc_in_q.code == FC_TEST)
      || (fc_in_q.code == FC_LINK_RESET);

  always_comb begin
    cmd_d            = '0;  // no strobe on phase 0 means IDLE
    cmd_d.bcr        = decode_now && (fc_in_q.code == FC_BCR);
    cmd_d.test       = decode_now && (fc_in_q.code == FC_TEST);
    cmd_d.resync     = decode_now && (fc_in_q.code == FC_RESYNC);
    cmd_d.link_reset = decode_now && (fc_in_q.code == FC_LINK_RESET);
  end

  trl_tmr_reg #(
      .WIDTH(CMD_BITS)
  ) u_cmd (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (!locked_q || (phase_q == DECODE_PHASE)),  // cleared while unlocked
      .d_i       (cmd_d),
      .q_o       (cmd_q),
      .mismatch_o(mm_cmd)
  );

  // ---------------------------------------------------------------- event of aligned crossing k
  // Computed on (k+1, 0) from the command of crossing k and the configuration in force then,
  // held from (k+1, 1) to (k+2, 0). Cleared while unlocked: crossing 0 of a lock has BC 0 and no
  // training window, and frame -1 is not valid.
  assign evt_en   = locked_q && (phase_q == '0);
  assign evt_load = evt_en || !locked_q;
  assign bc_inc   = {1'b0, evt_q.bc} + (BC_BITS + 1)'(1);
  assign bc_wraps = !evt_q.valid || (bc_inc >= {1'b0, cfg.orbit_len});

  always_comb begin
    evt_d                  = '0;
    evt_d.valid            = 1'b1;
    evt_d.test             = cmd_q.test;
    evt_d.resync           = cmd_q.resync;
    evt_d.report_corrected = 1'b0;  // filled from CTRL by trl_in

    if (cmd_q.bcr) begin
      evt_d.bc = cfg.bcr_value;
    end else if (bc_wraps) begin
      evt_d.bc = '0;  // crossing 0, or the orbit wraps
    end else begin
      evt_d.bc = bc_inc[BC_BITS-1:0];
    end

    // The window length is taken at the LINK_RESET; a LINK_RESET restarts it. The watchdog allows
    // TRAIN_LEN crossings after the LINK_RESET's own (TRAIN_LEN + 1 in all, one more than the
    // window), so only a forced train_left_q outlives it; then training is switched off.
    train_trip = 1'b0;
    if (!locked_q) begin
      evt_d        = '0;
      train_left_d = '0;
      train_wdog_d = '0;
    end else if (cmd_q.link_reset) begin
      evt_d.train  = cfg.train_len != '0;
      train_left_d = (cfg.train_len != '0) ? cfg.train_len - TRAIN_LEN_BITS'(1) : '0;
      train_wdog_d = cfg.train_len;
    end else if (train_left_q == '0) begin
      evt_d.train  = 1'b0;
      train_left_d = '0;
      train_wdog_d = '0;  // no window open: training without a LINK_RESET trips at once
    end else if (train_wdog_q == '0) begin
      evt_d.train  = 1'b0;
      train_left_d = '0;
      train_wdog_d = '0;
      train_trip   = 1'b1;
    end else begin
      evt_d.train  = 1'b1;
      train_left_d = train_left_q - TRAIN_LEN_BITS'(1);
      train_wdog_d = train_wdog_q - TRAIN_LEN_BITS'(1);
    end
  end

  trl_tmr_reg #(
      .WIDTH(EVT_BITS)
  ) u_evt (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (evt_load),
      .d_i       (evt_d),
      .q_o       (evt_q),
      .mismatch_o(mm_evt)
  );

  trl_tmr_reg #(
      .WIDTH(TRAIN_LEN_BITS)
  ) u_train_left (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (evt_load),
      .d_i       (train_left_d),
      .q_o       (train_left_q),
      .mismatch_o(mm_train)
  );

  trl_tmr_reg #(
      .WIDTH(TRAIN_LEN_BITS)
  ) u_train_wdog (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (evt_load),
      .d_i       (train_wdog_d),
      .q_o       (train_wdog_q),
      .mismatch_o(mm_train_wdog)
  );

  // ---------------------------------------------------------------- outputs
  // All from flops (phase through the jump compare): locked is high from (0, 1), so no unit sees
  // the locking cycle as locked.
  assign timing.locked = locked_q;
  assign timing.phase = phase_q;
  assign timing.xing_start = locked_q && (phase_q == '0);
  assign timing.xing_slot = slot_q;
  assign timing.evt = evt_q;
  assign timing.bc_zero_next = orbit_boundary;

  // Aligned crossing k is an orbit boundary, flagged in the cycle its event is computed, (k+1, 0):
  // BC(k) == 0, taken from the BC mux selects rather than the mux output (no zero test of
  // evt_d.bc on the path), and BC following the sender. A BCR synchronizes its own crossing, the
  // relocking strobe's too; the frame header's BC keeps the block's count either way.
  assign orbit_boundary = evt_en && (cmd_q.bcr ? (cfg.bcr_value == '0) : (bc_synced_q && bc_wraps));

  // Set from reset, so the first lock after reset counts as synchronized; a restart clears it.
  assign bc_synced_d = !phase_trip && (bc_synced_q || (evt_en && cmd_q.bcr));

  trl_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_bc_synced (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (bc_synced_d),
      .q_o       (bc_synced_q),
      .mismatch_o(mm_bc_synced)
  );

  // Watchdog trips, registered in triplicate: a single-flop upset here must not fake a trip. The
  // two never coincide (training trips on phase 0, the phase watchdog off 0..9).
  typedef struct packed {
    logic                    trip;
    logic [WDOG_ID_BITS-1:0] fsm;
  } wdog_trip_t;

  wdog_trip_t trip_d;
  wdog_trip_t trip_q;

  always_comb begin
    trip_d = '0;
    if (phase_trip) begin
      trip_d.trip = 1'b1;
      trip_d.fsm  = WDOG_PHASE;
    end else if (evt_en && train_trip) begin
      trip_d.trip = 1'b1;
      trip_d.fsm  = WDOG_TRAINING;
    end
  end

  trl_tmr_reg #(
      .WIDTH($bits(wdog_trip_t))
  ) u_trip (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (trip_d),
      .q_o       (trip_q),
      .mismatch_o(mm_trip)
  );

  assign health.wdog_trip_fc = trip_q.trip;
  assign health.wdog_fsm_fc  = trip_q.fsm;

  // Event pulses and the mismatch flag are registered; an upset here costs one count at most.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      health.fc_code_err  <= 1'b0;
      health.fc_phase_err <= 1'b0;
      health.mismatch_fc  <= 1'b0;
    end else begin
      health.fc_code_err <= decode_now && !code_known;
      // Off-phase by the port cycle's phase, not the phase shown now (which may be forced).
      health.fc_phase_err <= offphase_now;
      health.mismatch_fc  <= mm_in || mm_locked || mm_phase || mm_phase_due || mm_slot || mm_cmd
          || mm_evt || mm_train || mm_train_wdog || mm_trip || mm_run || mm_bc_synced;
    end
  end

endmodule
