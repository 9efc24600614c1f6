// Neuron output stage of trl_mac: ReLU, round half up and shift in unsigned arithmetic, saturate.
// Combinational; one pipeline stage of the caller (Arithmetic, Neuron arithmetic).
module trl_mac_requant
  import trl_pkg::*;
#(
    parameter int unsigned OUT_BITS = ACT_BITS
) (
    input  logic [  ACC_BITS-1:0] pre_i,    // two's complement pre-activation
    input  logic [SHIFT_BITS-1:0] shift_i,
    output logic [  OUT_BITS-1:0] out_o
);
  localparam int unsigned MAG_BITS = ACC_BITS - 1;  // ReLU output is non-negative

  // (a + 2^(sh-1)) >> sh = ((2a >> sh) + 1) >> 1 for every sh, 0 included: shifting first leaves
  // an OUT_BITS-bit increment instead of a full-width rounding add.
  logic [MAG_BITS-1:0] relu;
  logic [ACC_BITS-1:0] halves;  // 2a >> sh: the result in units of one half
  logic                saturate;
  logic [OUT_BITS-1:0] rounded;

  assign relu = pre_i[ACC_BITS-1] ? '0 : pre_i[MAG_BITS-1:0];
  assign halves = {relu, 1'b0} >> shift_i;
  // The result reaches 2^OUT_BITS exactly when halves + 1 reaches 2^(OUT_BITS + 1).
  assign saturate = (|halves[ACC_BITS-1:OUT_BITS+1]) | (&halves[OUT_BITS:0]);
  assign rounded = halves[OUT_BITS:1] + OUT_BITS'(halves[0]);  // (halves + 1) >> 1
  assign out_o = saturate ? '1 : rounded;
endmodule
