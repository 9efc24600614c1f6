// Assertions of trl_i2c_filter, bound to it: out of reset the first level is taken after
// SPIKE_SAMPLES equal samples of the line with no edge; then every level lasts SPIKE_SAMPLES cycles.
module trl_i2c_filter_sva #(
    parameter int unsigned DELAY         = 0,
    parameter int unsigned SPIKE_SAMPLES = 24
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sample_i,     // the filter's input: the line after synchronizer and delay
    input logic has_level_i,  // the first level is taken
    input logic level_i,      // level_o
    input logic edge_i
);
  // Out of reset the synchronizer (two flops) and the delay line show their reset value, not the
  // line, for this many samples.
  localparam int unsigned FILL_SAMPLES = 2 + DELAY;
  localparam int unsigned AGE_MAX = FILL_SAMPLES + SPIKE_SAMPLES;

  logic [SPIKE_SAMPLES-1:0] hist_q;  // the last SPIKE_SAMPLES samples, newest in bit 0
  int unsigned age_q;  // cycles since reset, saturating at AGE_MAX
  logic run_equal;
  logic run_real;  // every sample in hist_q is the line's
  logic has_level_q;  // the inputs of the cycle before
  logic level_q;
  logic edge_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hist_q      <= '0;
      age_q       <= 0;
      has_level_q <= 1'b0;
      level_q     <= 1'b0;
      edge_q      <= 1'b0;
    end else begin
      hist_q      <= {hist_q[SPIKE_SAMPLES-2:0], sample_i};
      has_level_q <= has_level_i;
      level_q     <= level_i;
      edge_q      <= edge_i;
      if (age_q < AGE_MAX) age_q <= age_q + 1;
    end
  end

  assign run_equal = (hist_q == '0) || (hist_q == '1);
  assign run_real  = age_q >= AGE_MAX;

  a_no_edge_before_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !has_level_i |-> !edge_i);
  a_low_before_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !has_level_i |-> !level_i);
  // Taken on SPIKE_SAMPLES equal samples of the line, no sooner and no later, and kept.
  a_first_level_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      has_level_i && !has_level_q |-> run_real && (hist_q == {SPIKE_SAMPLES{level_i}}));
  a_first_level_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_real && run_equal |-> has_level_i);
  a_level_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) has_level_i |=> has_level_i);
  // After the first level the level moves only on an edge.
  a_level_on_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      has_level_q && (level_i != level_q) |-> edge_q);
  a_level_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_i |=> !edge_i [* (SPIKE_SAMPLES - 1)]);
endmodule
