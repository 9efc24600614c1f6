// Pause of a hand-over checker across a phase restart (Timing, Phase restart): from the cycle a
// phase outside 0..9 shows until (RESUME_XING, RESUME_PHASE) of the next lock, the checker's
// first hand-over of aligned crossing 0; hand-overs in flight at the force are dropped.
module trl_sva_relock
  import trl_pkg::*;
#(
    parameter int unsigned RESUME_XING  = 0,
    parameter int unsigned RESUME_PHASE = 1   // 1..9
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  locked_i,
    input  logic [PHASE_BITS-1:0] phase_i,
    output logic                  paused_o
);
  localparam int unsigned XING_BITS = $clog2(RESUME_XING + 2);

  logic                 paused_q;
  logic                 was_locked_q;
  logic [XING_BITS-1:0] xing_q;  // crossing of the new lock, from phase 1 on
  logic                 forced;
  logic                 resume;

  assign forced = phase_i > PHASE_BITS'(CYCLES_PER_XING - 1);
  assign resume = paused_q && locked_i && 32'(xing_q) == RESUME_XING &&
      phase_i == PHASE_BITS'(RESUME_PHASE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      paused_q     <= 1'b0;
      was_locked_q <= 1'b0;
      xing_q       <= '0;
    end else begin
      was_locked_q <= locked_i;
      if (forced) begin
        paused_q <= 1'b1;
        xing_q   <= '0;
      end else if (resume) begin
        paused_q <= 1'b0;
      end else if (paused_q && was_locked_q && locked_i && phase_i == '0) begin
        xing_q <= xing_q + 1'b1;  // not on the locking cycle itself
      end
    end
  end

  assign paused_o = forced || (paused_q && !resume);
endmodule
