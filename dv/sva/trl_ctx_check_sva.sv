// Assertions of trl_ctx_check, bound to it: rows taken in order, result after ten rows, held; a
// pass cut by the lock drop goes back to its row 0 and takes the rest once the stream is due again.
module trl_ctx_check_sva
  import trl_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                start_i,
    input logic                take_i,
    input logic                cut_i,  // pass cut before its last row, stream not yet due
    input logic                rows_due_i,  // third open cycle or later: the row due presented
    input logic                rewind_i,  // cut: back to the state after row 0
    input logic [ROW_BITS-1:0] row_i,
    input logic                done_i,
    input logic [         7:0] code_i
);
  // Rows of the pass in hand, bit r for row r: cleared at start_i, row 0 alone after a take of
  // row 0 or a rewind.
  logic [CTX_ROWS-1:0] rows_taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      rows_taken_q <= '0;
    end else if (take_i && (row_i == '0)) begin
      rows_taken_q <= CTX_ROWS'(1);
    end else if (take_i) begin
      rows_taken_q[row_i] <= 1'b1;
    end else if (rewind_i) begin
      rows_taken_q <= rows_taken_q & CTX_ROWS'(1);
    end
  end

  a_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_i < ROW_BITS'(CTX_ROWS));
  // In order: row r is taken right after rows 0..r-1 and before any later one; row 0 again only
  // in a cut pass.
  a_take_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && (row_i != '0) |-> rows_taken_q == CTX_ROWS'((CTX_ROWS'(1) << row_i) - CTX_ROWS'(1)));
  a_row0_again_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && (row_i == '0) && (rows_taken_q != '0) |-> cut_i);
  // Rows 1..9 of a cut pass only from the stream's row due, (0, 3) of the new lock on.
  a_cut_rows_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && cut_i && (row_i != '0) |-> rows_due_i);
  a_rewind_row0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rewind_i |-> rows_taken_q[0]);
  // A result only after all ten rows were taken since start_i.
  a_done_after_ten_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(done_i) |-> rows_taken_q == '1);
  a_start_clears_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |=> !done_i);
  a_done_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_i && !start_i |=> done_i && (code_i == $past(
      code_i
  )));
  a_code_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_i |-> code_i inside {ERR_NONE, ERR_CHECK_UNCORR, ERR_CHECK_CRC, ERR_CHECK_RANGE});
  // Result three cycles after row 9: row 9 at (k+2, 1) gives done at (k+2, 4), before (k+2, 9).
  // Written with $past: Verilator 5.052 passed a sequence antecedent (a ##1 b |=> c) vacuously.
  a_result_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      take_i && (row_i == ROW_BITS'(CTX_ROWS - 1)), 3
  ) && $past(
      !start_i, 2
  ) && $past(
      !start_i
  ) |-> done_i);
endmodule
