// Assertions of trl_mac, bound to it: hand-over phases, latency, the streamed row and the lanes'
// copy of the phase.
module trl_mac_sva
  import trl_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       locked_i,
    input logic [     PHASE_BITS-1:0] phase_i,
    input logic [CYCLES_PER_XING-1:0] next_phase_hot_i,  // the lanes' copies load it
    input logic                       act_valid_i,
    input logic                       lat_valid_i,
    input logic [       ROW_BITS-1:0] ctx_row_i
);
  localparam logic [PHASE_BITS-1:0] PH_ACT = PHASE_BITS'(1);
  localparam logic [PHASE_BITS-1:0] PH_LAT_VALID = PHASE_BITS'(9);
  localparam int unsigned LAT_DELAY = 28;  // (t+2,1) to (t+4,9)

  logic phase_forced;
  logic restart;
  logic [STREAM_LAT-1:0] locked_past_q;  // [0] last cycle
  logic [CYCLES_PER_XING-1:0] copy_q;  // what every lane's copy holds
  logic [PHASE_BITS-1:0] phase_past_q;
  logic [PHASE_BITS-1:0] phase_due;

  trl_sva_restart u_restart (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .forced_o (phase_forced),
      .restart_o(restart)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_past_q <= '0;
    end else begin
      locked_past_q <= {locked_past_q[STREAM_LAT-2:0], locked_i};
    end
  end

  always_ff @(posedge clk_i) begin
    copy_q       <= next_phase_hot_i;
    phase_past_q <= phase_i;
  end

  // Unlocked (phase 0) the phase due is 1, as after a locking strobe.
  assign phase_due = (phase_past_q >= PHASE_BITS'(CYCLES_PER_XING - 1)) ? '0 :
      phase_past_q + PHASE_BITS'(1);

  a_act_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || phase_forced)
      act_valid_i |-> phase_i == PH_ACT)
  else $error("act.valid on phase %0d", phase_i);

  a_lat_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || phase_forced)
      lat_valid_i |-> phase_i == PH_LAT_VALID)
  else $error("lat.valid on phase %0d", phase_i);

  // Frames in flight at a phase restart are dropped.
  a_lat_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni || restart || !locked_i)
      act_valid_i |-> ##LAT_DELAY lat_valid_i)
  else $error("lat.valid missing %0d cycles after act.valid", LAT_DELAY);

  // On every locked cycle whose phase is the one due (no forced value, no jump), the lanes' copy
  // is this cycle's phase, on (0, 1) too.
  a_phase_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locked_i && phase_i == phase_due |-> copy_q == CYCLES_PER_XING'(1) << phase_i)
  else $error("lanes' phase copy %b on phase %0d", copy_q, phase_i);

  // The lanes decode rows from the phase; the stream must present the same row once the rows
  // read before the lock have left its STREAM_LAT pipeline.
  a_stream_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni || phase_forced)
      locked_i && (&locked_past_q) |-> int'(ctx_row_i) == (int'(phase_i) + CYCLES_PER_XING - STREAM_LAT)
          % CYCLES_PER_XING)
  else $error("stream row %0d on phase %0d", ctx_row_i, phase_i);
endmodule
