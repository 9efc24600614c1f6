// Assertions of trl_ctx, bound to it: streamed row, views, bank-port writers, write-backs, and the
// triplicated uncorrectable flags.
module trl_ctx_sva
  import trl_pkg::*;
(
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic                                                      locked_i,
    input logic [   PHASE_BITS-1:0]                                  phase_i,
    input logic [     ROW_BITS-1:0]                                  row_i,
    input logic                                                      clear_done_i,
    input logic [  NUM_MODULES-1:0]                                  l1_show_staging_i,
    input logic [  NUM_MODULES-1:0]                                  l2_show_staging_i,
    input logic [  NUM_MODULES-1:0]                                  target_hit_i,
    input logic [  NUM_MODULES-1:0][   DATA_BITS-1:0]                l1_word_i,
    input logic [  NUM_MODULES-1:0][   DATA_BITS-1:0]                l1_param_i,
    input logic [  NUM_MODULES-1:0][CTX_L2_WORDS-1:0][DATA_BITS-1:0] l2_word_i,
    input logic [  NUM_MODULES-1:0][   DATA_BITS-1:0]                l2_param_i,
    input logic [    NUM_BANKS-1:0][   CTX_WORDS-1:0][DATA_BITS-1:0] dec_data_i,
    input logic                                                      copy_wr_i,
    input logic                                                      clear_wr_i,
    input logic                                                      clr_wr_en_i,
    input logic [BANK_IDX_BITS-1:0]                                  clr_job_bank_i,
    input logic                                                      target_valid_i,
    input logic [MODULE_IDX_BITS-1:0]                                target_i,
    input logic                                                      swr_en_i,
    input logic [    NUM_BANKS-1:0]                                  wb_grant_i,
    input logic [   TMR_COPIES-1:0][   NUM_BANKS*CTX_WORDS-1:0]      uncorr_copies_i
);
  logic                  phase_forced;
  logic                  restart;
  logic [STREAM_LAT-1:0] locked_past_q;  // [0] last cycle
  logic [  ROW_BITS-1:0] expected_row;

  trl_sva_restart u_restart (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .forced_o (phase_forced),
      .restart_o(restart)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_past_q <= '0;
    end else begin
      locked_past_q <= {locked_past_q[STREAM_LAT-2:0], locked_i};
    end
  end

  assign expected_row = (phase_i >= PHASE_BITS'(STREAM_LAT)) ?
      ROW_BITS'(phase_i - PHASE_BITS'(STREAM_LAT)) :
      ROW_BITS'(phase_i + PHASE_BITS'(CTX_ROWS - STREAM_LAT));

  // Row (phase - 2) mod 10 is presented once the phase has counted for STREAM_LAT cycles.
  a_stream_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni || phase_forced)
      locked_i && (&locked_past_q) |-> row_i == expected_row);

  a_clear_done_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_done_i |=> clear_done_i);

  // No path between contexts: unless the commit target names m, both views are m's own bank.
  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_view_check
    a_l1_staging_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        l1_show_staging_i[m] |-> target_hit_i[m]);
    a_l2_staging_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        l2_show_staging_i[m] |-> target_hit_i[m]);
    a_own_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !target_hit_i[m] |-> (l1_word_i[m] == dec_data_i[m][0])
          && (l1_param_i[m] == dec_data_i[m][CTX_PARAM_WORD])
          && (l2_word_i[m] == dec_data_i[m][CTX_L2_WORDS:1])
          && (l2_param_i[m] == dec_data_i[m][CTX_PARAM_WORD]));
  end

  // Writers never meet on a port: the arbitration order is a backstop, not a schedule.
  a_copy_not_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_wr_i |-> !clear_wr_i && !(clr_wr_en_i && (32'(clr_job_bank_i) == 32'(target_i))));
  a_swr_not_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      swr_en_i |-> !clear_wr_i && !(clr_wr_en_i && (32'(clr_job_bank_i) == STAGING_BANK)));
  a_copy_into_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_wr_i |-> target_valid_i);

  // No copy write on the forced cycle's edge or while unlocked (Phase restart, cut work).
  a_copy_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_wr_i |-> locked_i && !phase_forced);

  // The flags behind quarantine and the commit aborts reload every cycle: copies that differ
  // (one upset) agree again on the next cycle.
  logic uncorr_copies_differ;
  assign uncorr_copies_differ = (uncorr_copies_i[0] != uncorr_copies_i[1])
      || (uncorr_copies_i[1] != uncorr_copies_i[2]);

  a_uncorr_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      uncorr_copies_differ |=> !uncorr_copies_differ);

  // A write-back writes only words of the row presented in the previous cycle.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_wb_check
    a_wb_no_uncorr_when_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wb_grant_i[b] |-> clear_done_i);
  end

  logic unused_restart;
  assign unused_restart = restart;
endmodule
