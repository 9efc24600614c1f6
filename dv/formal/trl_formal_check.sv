// Formal harness of trl_ctx_check alone (build TRL_BUILD_FORMAL3): every input free each cycle, rows
// in any order, open_i falling and rising at will; the check is held to the plain reference of
// trl_formal_check_props.
// CHECK_ROW: the CRC register is cut free, so one row update is proved for every register value.
module trl_formal_check
  import trl_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    start_i,
    input logic                                    open_i,
    input logic          [ROW_BITS-1:0]            row_i,
    input logic          [CTX_WORDS-1:0][DATA_BITS-1:0] data_i,
    input logic          [CTX_WORDS-1:0]           uncorr_i,
    input logic          [DATA_BITS-1:0]           stage_crc_i,
    input logic                                    crc_written_i
);
  logic [1:0] rst_cnt_q = '0;  // formal initial state: reset for the first three cycles
  logic rst_n;
  logic done;
  logic [7:0] code;

  assign rst_n = rst_cnt_q == 2'd3;

  always_ff @(posedge clk_i) begin
    if (!rst_n) rst_cnt_q <= rst_cnt_q + 2'd1;
  end

  trl_ctx_check u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .rst_tmr_ni   ({TMR_COPIES{rst_n}}),
      .start_i      (start_i),
      .open_i       (open_i),
      .row_i        (row_i),
      .data_i       (data_i),
      .uncorr_i     (uncorr_i),
      .stage_crc_i  (stage_crc_i),
      .crc_written_i(crc_written_i),
      .done_o       (done),
      .code_o       (code),
      .mismatch_o   ()
  );

  logic row_update_ok;
  logic update_ok;
  logic crc_hold_ok;
  logic result_ok;
  logic contract_ok;

  trl_formal_check_props #(
`ifdef REF_CRC
      .REF_CRC(1'b1)
`else
      .REF_CRC(1'b0)
`endif
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (start_i),
      .open_i         (open_i),
      .row_i          (row_i),
      .data_i         (data_i),
      .uncorr_i       (uncorr_i),
      .stage_crc_i    (stage_crc_i),
      .crc_written_i  (crc_written_i),
      .done_i         (done),
      .code_i         (code),
      .crc_update_i   (u_dut.s1_q.take),
      .crc_restart_i  (u_dut.restart),
      .crc_rewind_i   (u_dut.rewind),
      .crc_q_i        (u_dut.crc_q),
      .crc_d_i        (u_dut.crc_d),
      .row_update_ok_o(row_update_ok),
      .update_ok_o    (update_ok),
      .crc_hold_ok_o  (crc_hold_ok),
      .result_ok_o    (result_ok),
      .contract_ok_o  (contract_ok)
  );

  // Assumption: the stream presents rows 0..9 only; guaranteed by trl_ctx (ctx_view task, row_ok).
  always_comb begin
    assume (row_i < ROW_BITS'(CTX_ROWS));
  end

`ifdef CHECK_ROW
  // Unit vectors: at most one bit set among the CRC register and the row it is updated with. Both
  // updates are XOR networks of those bits (the check's: constant masks, XOR; the reference's:
  // shift, XOR with the polynomial), so GF(2)-linear, and a linear map is fixed by the images of
  // the unit vectors: agreement on each of the 608 gives agreement on every state and row.
  localparam int unsigned UPDATE_BITS = DATA_BITS + CTX_WORDS * DATA_BITS;
  logic [UPDATE_BITS-1:0] update_in;
  assign update_in = {u_dut.crc_q, u_props.data_prev_q};
  logic [UPDATE_BITS-1:0] update_rest;  // update_in without its lowest set bit
  assign update_rest = update_in & (update_in - UPDATE_BITS'(1));
  always_comb begin
`ifdef CHECK_ROW_PAIRS
    // pairs too: a product of two bits in the check's update would show here
    assume ((update_rest & (update_rest - UPDATE_BITS'(1))) == '0);
`else
    assume (update_rest == '0);
`endif
  end
`endif

  always_comb begin
    if (rst_n) begin
`ifdef CHECK_ROW
      assert (row_update_ok);
`else
      assert (update_ok);
      assert (crc_hold_ok);
      assert (result_ok);
      assert (contract_ok);
`endif
    end
  end
endmodule
