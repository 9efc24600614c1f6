// Bitwise CRC-32 of one context row (formal reference, ctx_check_crc): the register shifted one
// bit at a time, row bit 32 w + b in order, reflected polynomial of the specification.
module trl_formal_crc_ref
  import trl_pkg::*;
(
    input  logic [CTX_WORDS-1:0][DATA_BITS-1:0] row_i,
    input  logic [DATA_BITS-1:0]                crc_i,
    output logic [DATA_BITS-1:0]                crc_o
);
  localparam logic [DATA_BITS-1:0] POLY = 32'hEDB88320;  // IEEE 802.3, reflected

  always_comb begin
    crc_o = crc_i;
    for (int w = 0; w < CTX_WORDS; w++) begin
      for (int b = 0; b < DATA_BITS; b++) begin
        crc_o = (crc_o >> 1) ^ ((crc_o[0] ^ row_i[w][b]) ? POLY : '0);
      end
    end
  end
endmodule
