// Assertions of trl_in, bound to it: hand-over phase and rate, ring writes, missing-beat counts,
// the TEST flag's hold and beat 0's activation load.
module trl_in_sva
  import trl_pkg::*;
#(
    localparam int unsigned BEAT_IDX_BITS = $clog2(NUM_BEATS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic locked_i,
    input logic [PHASE_BITS-1:0] phase_i,
    input logic evt_test_i,
    input logic act_valid_i,
    input logic ring_wr_en_i,  // ring write of the next cycle (the modules' copy)
    input logic act_en_i,  // activation load of the next cycle
    input logic [BEAT_IDX_BITS-1:0] act_beat_i,
    input logic act_pattern_i,  // beat 0 from the pattern pass, next cycle
    input logic [NUM_MODULES-1:0] frame_err_i
);
  localparam logic [PHASE_BITS-1:0] ACT_VALID_PHASE = PHASE_BITS'(1);  // of crossing t + 2
  localparam logic [PHASE_BITS-1:0] EVT_LOAD_PHASE = PHASE_BITS'(1);  // event of the new crossing
  localparam logic [PHASE_BITS-1:0] RING_LOAD_DECODE_PHASE = PHASE_BITS'(2);  // beat 0 on phase 3

  logic phase_forced;
  logic restart;

  trl_sva_restart u_restart (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .forced_o (phase_forced),
      .restart_o(restart)
  );

  a_act_valid_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || phase_forced)
      act_valid_i |-> (phase_i == ACT_VALID_PHASE));

  // One hand-over per crossing, and once started one in every crossing while the lock holds.
  a_act_valid_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || restart || !locked_i)
      act_valid_i |=> (!act_valid_i) [* (CYCLES_PER_XING - 1)] ##1 act_valid_i);

  // The write lands in a locked cycle (the locking cycle's write, on (0, 1), is the module's own).
  a_ring_write_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_wr_en_i |=> locked_i);

  // A jump inside 0..9 that the units see as its own value (the lock drops on the next cycle).
  logic [PHASE_BITS-1:0] phase_due_q;
  logic                  phase_jump;
  logic                  evt_test_q;
  logic                  act_pattern_q;

  always_ff @(posedge clk_i) begin
    phase_due_q   <= (phase_i >= PHASE_BITS'(CYCLES_PER_XING - 1)) ? '0 : phase_i + PHASE_BITS'(1);
    evt_test_q    <= evt_test_i;
    act_pattern_q <= act_pattern_i;
  end

  assign phase_jump = locked_i && !phase_forced && (phase_i != phase_due_q);

  // The modules' decode select and beat-0 load read the TEST flag a cycle early on phases 1..8, so
  // it may change only where the event loads, on phase 1.
  a_evt_test_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || restart || !locked_i)
      (phase_i != EVT_LOAD_PHASE) |-> (evt_test_i == evt_test_q));

  // Beat 0 loads once per crossing: from the pattern pass on phase 2 (TEST) or the ring on phase 3.
  a_beat0_load_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || restart || !locked_i || phase_jump)
      (phase_i == RING_LOAD_DECODE_PHASE) |->
      (act_pattern_q != (act_en_i && (act_beat_i == '0))) && (act_pattern_q == evt_test_i));

  // A cut arrival is counted on the cycle after the forced phase, a few cycles after the last.
  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_frame_err_check
    a_frame_err_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni || restart)
        frame_err_i[m] |=> (!frame_err_i[m]) [* (CYCLES_PER_XING - 1)]);
  end
endmodule
