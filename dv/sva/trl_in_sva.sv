// Assertions of trl_in, bound to it: hand-over phase and rate, ring writes, missing-beat counts.
module trl_in_sva
  import trl_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   locked_i,
    input logic [ PHASE_BITS-1:0] phase_i,
    input logic                   act_valid_i,
    input logic                   ring_wr_en_i,  // ring write of the next cycle (the modules' copy)
    input logic [NUM_MODULES-1:0] frame_err_i
);
  localparam logic [PHASE_BITS-1:0] ACT_VALID_PHASE = PHASE_BITS'(1);  // of crossing t + 2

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

  // A cut arrival is counted on the cycle after the forced phase, a few cycles after the last.
  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_frame_err_check
    a_frame_err_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni || restart)
        frame_err_i[m] |=> (!frame_err_i[m]) [* (CYCLES_PER_XING - 1)]);
  end
endmodule
