// SECDED (39,32) encoder of the context words: the 7 check bits of a data word.
// Code as in the specification, Context bank and image, SECDED code.
module trl_secded_enc
  import trl_pkg::*;
(
    input  logic [ DATA_BITS-1:0] data_i,
    output logic [CHECK_BITS-1:0] check_o
);
  // Column of data bit i: the i-th 7-bit value of weight 3, ascending (same table as trl_secded_dec).
  // verilog_format: off  (table kept eight to a line, as the specification lists it)
  localparam logic [CHECK_BITS-1:0] COLUMN[DATA_BITS] = '{
      7'd7,  7'd11, 7'd13, 7'd14, 7'd19, 7'd21, 7'd22, 7'd25,
      7'd26, 7'd28, 7'd35, 7'd37, 7'd38, 7'd41, 7'd42, 7'd44,
      7'd49, 7'd50, 7'd52, 7'd56, 7'd67, 7'd69, 7'd70, 7'd73,
      7'd74, 7'd76, 7'd81, 7'd82, 7'd84, 7'd88, 7'd97, 7'd98
  };
  // verilog_format: on

  // Check bit j is the parity of the data bits whose column has bit j set.
  always_comb begin
    check_o = '0;
    for (int unsigned i = 0; i < DATA_BITS; i++) begin
      check_o ^= COLUMN[i] & {CHECK_BITS{data_i[i]}};
    end
  end
endmodule
