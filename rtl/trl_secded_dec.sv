// SECDED (39,32) decoder of the context words: corrects any single-bit error, flags the rest.
// Code as in the specification, Context bank and image, SECDED code.
module trl_secded_dec
  import trl_pkg::*;
(
    input  logic [CODEWORD_BITS-1:0] codeword_i,      // {check, data}
    output logic [    DATA_BITS-1:0] data_o,          // corrected data
    output logic                     corrected_o,     // single-bit error, data or check bit
    output logic                     uncorrectable_o  // syndrome neither 0, weight 1 nor a column
);
  // Column of data bit i (same table as trl_secded_enc).
  // verilog_format: off  (table kept eight to a line, as the specification lists it)
  localparam logic [CHECK_BITS-1:0] COLUMN[DATA_BITS] = '{
      7'd7,  7'd11, 7'd13, 7'd14, 7'd19, 7'd21, 7'd22, 7'd25,
      7'd26, 7'd28, 7'd35, 7'd37, 7'd38, 7'd41, 7'd42, 7'd44,
      7'd49, 7'd50, 7'd52, 7'd56, 7'd67, 7'd69, 7'd70, 7'd73,
      7'd74, 7'd76, 7'd81, 7'd82, 7'd84, 7'd88, 7'd97, 7'd98
  };
  // verilog_format: on

  logic [ DATA_BITS-1:0] stored_data;
  logic [CHECK_BITS-1:0] stored_check;
  logic [CHECK_BITS-1:0] data_check;
  logic [CHECK_BITS-1:0] syndrome;
  logic [ DATA_BITS-1:0] flip;
  logic                  check_bit_err;

  assign stored_data  = codeword_i[DATA_BITS-1:0];
  assign stored_check = codeword_i[CODEWORD_BITS-1:DATA_BITS];

  trl_secded_enc u_enc (
      .data_i (stored_data),
      .check_o(data_check)
  );

  assign syndrome = stored_check ^ data_check;

  always_comb begin
    for (int unsigned i = 0; i < DATA_BITS; i++) begin
      flip[i] = (syndrome == COLUMN[i]);
    end
  end

  // Syndrome of weight 1: one check bit flipped, data intact.
  always_comb begin
    check_bit_err = 1'b0;
    for (int unsigned j = 0; j < CHECK_BITS; j++) begin
      check_bit_err |= (syndrome == (CHECK_BITS'(1) << j));
    end
  end

  assign data_o          = stored_data ^ flip;
  assign corrected_o     = check_bit_err || (|flip);
  assign uncorrectable_o = (syndrome != '0) && !corrected_o;
endmodule
