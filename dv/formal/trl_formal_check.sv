// Formal harness of trl_ctx_check alone (build TRL_BUILD_FORMAL3): every input free each cycle, rows
// in any order, open_i falling and rising at will; the check is held to the plain reference of
// trl_formal_check_props.
// CHECK_ROW: the CRC register is cut free, so one row update is proved for every register value.
// CHECK_STEP: the value the CRC register loads on a row update is the bitwise update, one cycle
// after any state.
// REF_CRC: the reference with its own bitwise CRC; the CRC register's load value on a row update
// is the bitwise update (check_step), else free. The script cuts the reference's next value free:
// one free value feeds both registers, which covers the bitwise one.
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
`ifdef REF_CRC
    ,
    input logic          [DATA_BITS-1:0]           fed_free_i  // the loaded value off a row update
`endif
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

  logic [DATA_BITS-1:0] crc_step;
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
      .crc_step_o     (crc_step),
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

`ifdef REF_CRC
  // The reference of the check task (CRC compared on the check's register): its four rules are that
  // task's proved lemmas, for every load value, so for the one substituted below.
  logic update_cut_ok;
  logic crc_hold_cut_ok;
  logic result_cut_ok;
  logic contract_cut_ok;

  trl_formal_check_props #(
      .REF_CRC(1'b0)
  ) u_props_cut (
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
      .crc_step_o     (),
      .row_update_ok_o(),
      .update_ok_o    (update_cut_ok),
      .crc_hold_ok_o  (crc_hold_cut_ok),
      .result_ok_o    (result_cut_ok),
      .contract_ok_o  (contract_cut_ok)
  );

  always_comb begin
    if (rst_n) begin
      assume (update_cut_ok);
      assume (crc_hold_cut_ok);
      assume (result_cut_ok);
      assume (contract_cut_ok);
    end
  end
`endif

  // The register's load value on a row update; check_step proves it equal to the bitwise update.
  logic fed_ok;
  assign fed_ok = !(u_dut.s1_q.take && !start_i) || u_dut.crc_fed == crc_step;
`ifdef REF_CRC
  // On a row update the check loads crc_row(crc_q, row) (fed_ok, check_step) and crc_q equals the
  // reference's register (crc_match_ok, asserted below), so it loads the reference's next value:
  // the substitution holds on every trace up to the first failure of crc_match_ok. The row-0 copy
  // a rewind loads is taken from the same feed, so it is the reference's state after row 0 while
  // a rewind can read it (crc0_match_ok). A restart or rewind loads INIT or that copy, not crc_fed.
  (* keep *) logic [DATA_BITS-1:0] crc_fed_model;  // the script drives u_dut.crc_fed from it
  assign crc_fed_model = (rst_n && u_dut.s1_q.take && !start_i) ? u_props.ref_crc_next : fed_free_i;
  logic crc_match_ok;
  logic crc0_match_ok;
  assign crc_match_ok = u_dut.crc_q == u_props.ref_crc_q;
  // row 0 taken this pass and its update landed: the cycles on which ref_rewind can be set
  assign crc0_match_ok = !(u_props.ref_active_q && u_props.ref_next_q != '0 &&
      !u_props.ref_first_q) || u_dut.crc_row0_q == u_props.ref_crc0_q;
`endif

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
`ifdef CHECK_STEP
      assert (fed_ok);
`elsif CHECK_ROW
      assert (row_update_ok);
`elsif REF_CRC
      // update_ok, crc_hold_ok and contract_ok read no CRC value: u_props_cut's, assumed above
      assert (result_ok);
      assert (crc_match_ok);
      assert (crc0_match_ok);
`else
      assert (update_ok);
      assert (crc_hold_ok);
      assert (result_ok);
      assert (contract_ok);
`endif
    end
  end
endmodule
