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
      flip[i] = (syndrome == SECDED_COLUMN[i]);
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
