// SECDED (39,32) encoder of the context words: the 7 check bits of a data word.
// Code as in the specification, Context bank and image, SECDED code.
module trl_secded_enc
  import trl_pkg::*;
(
    input  logic [ DATA_BITS-1:0] data_i,
    output logic [CHECK_BITS-1:0] check_o
);
  // Check bit j is the parity of the data bits whose column has bit j set.
  always_comb begin
    check_o = '0;
    for (int unsigned i = 0; i < DATA_BITS; i++) begin
      check_o ^= SECDED_COLUMN[i] & {CHECK_BITS{data_i[i]}};
    end
  end
endmodule
