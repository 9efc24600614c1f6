// trl_ctx_check as one row update for ctx_check_crc: crc_o is the check's crc_d. The Yosys script
// gives crc_i to the CRC register, forces take on and makes the row pipeline register transparent.
// Open held and a row other than 0 presented: no restart or rewind reaches crc_d.
module trl_formal_crc_check
  import trl_pkg::*;
(
    input  logic [CTX_WORDS-1:0][DATA_BITS-1:0] row_i,
    output logic [DATA_BITS-1:0]                crc_o
);
  logic take;  // forced to 1 by the script

  trl_ctx_check u_dut (
      .clk_i        (1'b0),
      .rst_ni       (1'b1),
      .rst_tmr_ni   ({TMR_COPIES{1'b1}}),
      .start_i      (1'b0),
      .open_i       (1'b1),
      .row_i        (ROW_BITS'(1)),
      .data_i       (row_i),
      .uncorr_i     ('0),
      .stage_crc_i  ('0),
      .crc_written_i(1'b0),
      .done_o       (),
      .code_o       (),
      .mismatch_o   ()
  );

  assign take  = u_dut.s1_q.take;
  assign crc_o = u_dut.crc_d;
endmodule
