// Free commit check for the FREE_CHECK proofs: stands in for trl_ctx_check (same ports); its result
// is the harness's check_done_q / check_code_q, free but held to the next start_i. That port
// contract is what ctx_check proves of the real check (contract_ok), with its result's meaning.
module trl_ctx_check
  import trl_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  tmr_rst_t                              rst_tmr_ni,
    input  logic                                  start_i,
    input  logic                                  open_i,
    input  logic     [ ROW_BITS-1:0]              row_i,
    input  logic     [CTX_WORDS-1:0][DATA_BITS-1:0] data_i,
    input  logic     [CTX_WORDS-1:0]              uncorr_i,
    input  logic     [DATA_BITS-1:0]              stage_crc_i,
    input  logic                                  crc_written_i,
    output logic                                  done_o,
    output logic     [          7:0]              code_o,
    output logic                                  mismatch_o
);
  assign done_o = trl_formal_commit.check_done_q;
  assign code_o = trl_formal_commit.check_code_q;
  assign mismatch_o = 1'b0;
endmodule
