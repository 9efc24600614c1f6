// Assertions of trl_ctx_scrub, bound to it: a write-back never writes an uncorrectable word, and
// it writes the row its bank read three cycles before (read, decode, write-back).
module trl_ctx_scrub_sva
  import trl_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [ ROW_BITS-1:0] rd_row_i,
    input logic [ ROW_BITS-1:0] raw_row_i,
    input logic [ ROW_BITS-1:0] dec_row_i,
    input logic [CTX_WORDS-1:0] uncorr_i,
    input logic                 wb_req_i,
    input logic [ ROW_BITS-1:0] wb_row_i,
    input logic [CTX_WORDS-1:0] wb_mask_i
);
  localparam int unsigned WB_LAT = 3;

  // Shadow of the uncorrectable flags behind the write-back mask.
  logic [CTX_WORDS-1:0] uncorr_q;
  logic [   WB_LAT-1:0] past_ok_q;  // [i]: i + 1 cycles out of reset

  always_ff @(posedge clk_i) begin
    uncorr_q <= uncorr_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      past_ok_q <= '0;
    end else begin
      past_ok_q <= {past_ok_q[WB_LAT-2:0], 1'b1};
    end
  end

  a_wb_not_uncorr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wb_mask_i & uncorr_q) == '0);

  // The bank's read-row copy and the shared row tags load the same value every cycle.
  a_raw_row_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_ok_q[0] |-> raw_row_i == $past(
      rd_row_i
  ))
  else
    $error(
        "trl_ctx_scrub: read register tagged row %0d, bank read row %0d", raw_row_i, $past(rd_row_i)
    );
  a_dec_row_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_ok_q[1] |-> dec_row_i == $past(
      rd_row_i, 2
  ));
  a_wb_row_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_ok_q[WB_LAT-1] && wb_req_i |-> wb_row_i == $past(
      rd_row_i, WB_LAT
  ))
  else
    $error(
        "trl_ctx_scrub: write-back to row %0d, bank read row %0d", wb_row_i, $past(rd_row_i, WB_LAT)
    );
endmodule
