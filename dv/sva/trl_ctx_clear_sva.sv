// Assertions of trl_ctx_clear, bound to it: all ten rows before done, start only when free, and a
// run cut by a phase restart writes nothing on the forced edge and all ten rows again.
module trl_ctx_clear_sva
  import trl_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                wr_en_i,
    input logic [ROW_BITS-1:0] wr_row_i,
    input logic                running_i,
    input logic                run_now_i,
    input logic                last_row_i,
    input logic [ROW_BITS-1:0] row_i,
    input logic                done_rise_i,    // report done set this cycle
    input logic                step_i,
    input logic                start_i,
    input logic                free_i,
    input logic                locked_i,
    input logic                phase_forced_i  // forced value shown (15)
);
  localparam logic [ROW_BITS-1:0] LAST_ROW = ROW_BITS'(CTX_ROWS - 1);

  // Shadow of the rows written since the run began, or since the last cut.
  logic [CTX_ROWS-1:0] rows_written_q;
  logic [CTX_ROWS-1:0] rows_now;

  always_comb begin
    rows_now = rows_written_q;
    if (wr_en_i) begin
      rows_now[wr_row_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || last_row_i || !(running_i || run_now_i) || phase_forced_i) begin
      rows_written_q <= '0;
    end else begin
      rows_written_q <= rows_now;
    end
  end

  // A clear reports done only after it has written all ten rows (the last one in this cycle).
  a_done_after_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_rise_i |-> wr_en_i && (rows_now == '1));

  a_start_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i && start_i |-> free_i);

  a_row_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_i |-> row_i <= LAST_ROW);

  // The edges from the forced value to the relocking strobe make no step: no row on the forced
  // edge, none but row 0 (already zero) while unlocked, and no done until locked again.
  a_cut_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_forced_i |-> !wr_en_i);

  a_unlocked_row0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i && !locked_i |-> wr_row_i == '0);

  a_done_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_rise_i |-> locked_i && !phase_forced_i);
endmodule
