// Assertions of trl_fc, bound to it: lock on a code of the table, phase counter and jump, orbit
// boundary, training watchdog, and the restart after four off-phase strobes of known code.
module trl_fc_sva
  import trl_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      fc_strobe_i,
    input logic [               7:0] fc_code_i,
    input logic                      locked_i,        // u_locked
    input logic [    PHASE_BITS-1:0] phase_i,         // as the units see it (timing.phase)
    input logic [    PHASE_BITS-1:0] phase_voted_i,   // u_phase
    input logic [    PHASE_BITS-1:0] phase_due_i,     // u_phase_due
    input logic                      due_mismatch_i,  // u_phase_due copies disagree
    input logic                      mismatch_fc_i,   // registered voter-mismatch flag
    input logic [    PHASE_BITS-1:0] phase_d_i,       // u_phase's next value
    input logic [    PHASE_BITS-1:0] phase_due_d_i,   // u_phase_due's next value
    input logic                      fc_code_err_i,   // FC_CODE_ERR_CNT pulse
    input logic                      fc_phase_err_i,  // FC_PHASE_ERR_CNT pulse
    input logic [               2:0] run_len_i,       // u_run
    input logic                      phase_trip_i,
    input logic                      wdog_trip_i,
    input logic [  WDOG_ID_BITS-1:0] wdog_fsm_i,
    input logic                      bc_zero_next_i,
    input logic                      evt_en_i,
    input logic [       BC_BITS-1:0] evt_bc_d_i,
    input logic                      evt_train_d_i,
    input logic                      link_reset_i,    // command of the crossing being evaluated
    input logic [TRAIN_LEN_BITS-1:0] train_left_i,
    input logic [TRAIN_LEN_BITS-1:0] train_wdog_i,
    input logic                      train_trip_i
);
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(CYCLES_PER_XING - 1);
  localparam logic [PHASE_BITS-1:0] RESTART_PHASE = PHASE_BITS'(15);
  localparam logic [2:0] RUN_FULL = 3'(PHASE_RELOCK_RUN);

  // Off-phase run by the port cycle's phase, strobes with a code of the table only (noise neither
  // counts nor ends it): one on phase 0 (or the locking one) ends it, one on another phase starts
  // a new one; cleared while unlocked or on a phase outside 0..9.
  logic [2:0] run_len_q;
  logic [PHASE_BITS-1:0] run_phase_q;
  logic code_known;
  logic noise_strobe;
  logic offphase_strobe;
  logic fourth_strobe;
  logic [PHASE_BITS-1:0] phase_loaded_q;  // the value u_phase loaded
  logic [PHASE_BITS-1:0] due_loaded_q;  // the value u_phase_due loaded
  logic phase_forced;  // the shown phase is not the value loaded: a jump or copies written
  logic both_written;  // two copies of each register written (Test access), the vote not loaded
  logic was_out_of_reset_q;
  logic bcr_due_q;  // the crossing whose event comes next had a BCR strobe
  logic bc_synced_q;  // BC follows the sender: from reset, or from the first BCR after a restart

  assign code_known = fc_code_i inside {FC_IDLE, FC_BCR, FC_RESYNC, FC_TEST, FC_LINK_RESET};
  assign noise_strobe = fc_strobe_i && !code_known;
  assign offphase_strobe = fc_strobe_i && code_known && locked_i && (phase_i != '0)
      && (phase_i <= LAST_PHASE);
  assign fourth_strobe = offphase_strobe && (run_len_q >= RUN_FULL - 3'(1))
      && (run_phase_q == phase_i);
  assign phase_forced = phase_i != phase_loaded_q;
  assign both_written = was_out_of_reset_q && (phase_voted_i != phase_loaded_q)
      && (phase_due_i != due_loaded_q);

  // Not reset: u_phase keeps its copies through a one-cycle upset of the single-copy reset.
  always_ff @(posedge clk_i) phase_loaded_q <= phase_d_i;
  always_ff @(posedge clk_i) due_loaded_q <= phase_due_d_i;
  always_ff @(posedge clk_i) was_out_of_reset_q <= rst_ni;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !locked_i || (phase_i > LAST_PHASE)) begin
      run_len_q   <= '0;
      run_phase_q <= '0;
    end else if (offphase_strobe) begin
      run_phase_q <= phase_i;
      if (run_len_q == '0 || run_phase_q != phase_i) begin
        run_len_q <= 3'(1);
      end else if (run_len_q < RUN_FULL) begin
        run_len_q <= run_len_q + 3'(1);
      end
    end else if (fc_strobe_i && code_known) begin
      run_len_q <= '0;
    end
  end

  // Orbit boundary model from the ports: the strobe of a phase-0 cycle (the locking one too) is
  // its crossing's command, applied with the event computed on the next phase 0.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bcr_due_q   <= 1'b0;
      bc_synced_q <= 1'b1;  // the first lock after reset counts as synchronized
    end else if (phase_i > LAST_PHASE) begin
      bcr_due_q   <= 1'b0;
      bc_synced_q <= 1'b0;  // a restart
    end else begin
      if (!locked_i || (phase_i == '0)) bcr_due_q <= fc_strobe_i && (fc_code_i == FC_BCR);
      if (evt_en_i && bcr_due_q) bc_synced_q <= 1'b1;
    end
  end

  // Phase jump (Phase restart): a voted phase other than the voted shadow, or outside 0..9, shows
  // as 15 with a trip; otherwise the voted phase shows.
  a_jump_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (phase_voted_i != phase_due_i) || (phase_voted_i > LAST_PHASE) |-> phase_trip_i
          && (phase_i == RESTART_PHASE));
  a_voted_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (phase_voted_i == phase_due_i) && (phase_voted_i <= LAST_PHASE) |-> !phase_trip_i
          && (phase_i == phase_voted_i));
  // No unit sees a phase in 0..9 other than the one due (a two-copy write of one register).
  a_phase_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      was_out_of_reset_q && (phase_i <= LAST_PHASE) |-> phase_i == phase_loaded_q);
  // A two-copy write of the shadow is a voter mismatch as one of u_phase is.
  a_due_mismatch_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_mismatch_i |=> mismatch_fc_i);

  // 15 shows on the second cycle after the fourth strobe's port cycle, and only then unless forced.
  a_relock_after_four :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      fourth_strobe, 2
  ) && !$past(
      phase_forced
  ) |-> (phase_i == RESTART_PHASE) || phase_forced);
  a_restart_only_after_four :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (phase_i > LAST_PHASE) && !phase_forced |-> $past(
      fourth_strobe, 2
  ) && (phase_i == RESTART_PHASE));
  a_run_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_len_i <= RUN_FULL);
  // Decoded a cycle after the port, so the run shows the clear two cycles after the strobe.
  a_run_clear_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fc_strobe_i && code_known && (phase_i == '0) |-> ##2 run_len_i == '0);
  // Noise (a code outside the table) leaves the run as it is, unless a trip or unlock clears it.
  a_run_noise_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      noise_strobe ##1 (locked_i && !phase_trip_i) |=> run_len_i == $past(
      run_len_i
  ));
  a_run_clear_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !locked_i |=> run_len_i == '0);
  a_run_full_at_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (run_len_i == RUN_FULL) && !phase_forced && ($past(
      run_len_i
  ) != RUN_FULL) |-> phase_i == RESTART_PHASE);

  // Once locked the phase counts 0..9 and the lock holds; a phase outside 0..9 (forced, or the
  // restart's 15) drops the lock with a trip, and the next strobe locks again. A wrong step, in
  // either register's next-value logic alone, shows as 15 (a jump); only two copies of both
  // registers written to one value show another phase.
  a_phase_recovers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_trip_i |=> ((phase_i == '0) || phase_forced) && !locked_i && wdog_trip_i
          && (wdog_fsm_i == WDOG_PHASE));
  a_phase_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locked_i && (phase_i < LAST_PHASE) |=> (phase_i == $past(
      phase_i
  ) + PHASE_BITS'(1)) || (phase_i == RESTART_PHASE) || both_written);
  a_phase_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locked_i && (phase_i == LAST_PHASE) |=> (phase_i == '0) || (phase_i == RESTART_PHASE)
          || both_written);
  a_lock_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) locked_i && !phase_trip_i |=> locked_i);
  // The strobe cycle is phase 0: the lock shows from phase 1.
  a_lock_on_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !locked_i && fc_strobe_i && code_known && !phase_trip_i |=> locked_i
          && ((phase_i == PHASE_BITS'(1)) || phase_forced));
  // Only a strobe with a code of the table locks (the first lock and every relock) ...
  a_lock_known_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !locked_i && !(fc_strobe_i && code_known) |=> !locked_i);
  // ... and nothing seen while unlocked is counted (registered a cycle after the input register).
  a_unlocked_not_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !locked_i |-> ##2 !fc_code_err_i && !fc_phase_err_i);

  // An orbit boundary is a crossing with BC 0, and after a restart only once a BCR is applied
  // (the relocking strobe's own BCR included).
  a_bc_zero_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bc_zero_next_i |-> evt_en_i && (evt_bc_d_i == '0));
  a_boundary_after_bcr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_en_i && (evt_bc_d_i == '0) |-> bc_zero_next_i == (bc_synced_q || bcr_due_q));
  // The training window never outlasts TRAIN_LEN + 1 crossings without a trip.
  a_train_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_en_i && !link_reset_i && (train_left_i != '0) && (train_wdog_i == '0) |-> train_trip_i
          && !evt_train_d_i);
  a_unlocked_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !locked_i |-> (phase_i == '0) || phase_forced);
endmodule
