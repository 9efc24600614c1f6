// Scrub of one context bank: the presented row re-encoded for a write-back of its corrected words
// at the end of the next cycle (words written since their read left out), and the per-row
// uncorrectable flags behind UNCORR_CNT. trl_ctx drops the write-back when the port is taken.
module trl_ctx_scrub
  import trl_pkg::*;
#(
    parameter bit KEEP_RAW = 1'b0  // staging: words not corrected keep their stored check bits (copy)
) (
    input logic clk_i,
    input logic rst_ni,
    input tmr_rst_t rst_tmr_ni,  // one per TMR copy
    input logic [ROW_BITS-1:0] rd_row_i,  // row read this cycle
    input logic [ROW_BITS-1:0] raw_row_i,  // row in the read register
    input logic [ROW_BITS-1:0] dec_row_i,  // row presented
    input logic wr_en_i,  // this bank's port, this cycle
    input logic wr_fill_i,  // a clear, copy or staging write
    input logic [ROW_BITS-1:0] wr_row_i,
    input logic [CTX_WORDS-1:0] wr_mask_i,
    input logic [CTX_WORDS-1:0][DATA_BITS-1:0] data_i,  // presented, corrected
    input logic [CTX_WORDS-1:0] corr_i,
    input logic [CTX_WORDS-1:0] uncorr_i,
    input logic [CTX_WORDS-1:0][CHECK_BITS-1:0] raw_check_i,  // as stored (KEEP_RAW)
    input logic wb_on_i,  // write-backs allowed
    input logic count_i,  // events count
    output logic wb_req_o,  // a write-back is due now
    output logic [ROW_BITS-1:0] wb_row_o,
    output logic [CTX_WORDS-1:0] wb_mask_o,
    output logic [CTX_WORDS-1:0][CODEWORD_BITS-1:0] row_code_o,  // previous row
    output logic uncorr_new_o,  // row newly found uncorrectable
    output logic mismatch_o
);
  typedef logic [CTX_WORDS-1:0] mask_t;

  typedef struct packed {
    mask_t s1;  // row in the read register: words written at its read edge
    mask_t s2;  // row presented: words written since its read, previous cycles
  } stale_t;

  typedef struct packed {
    logic [ROW_BITS-1:0] row;
    mask_t               mask;
  } wb_t;

  stale_t                                    stale_q;
  stale_t                                    stale_d;
  mask_t                                     stale_now;
  wb_t                                       wb_q;
  wb_t                                       wb_d;
  logic   [ CTX_ROWS-1:0]                    uflag_q;
  logic   [ CTX_ROWS-1:0]                    uflag_d;
  logic   [CTX_WORDS-1:0][   CHECK_BITS-1:0] enc_check;
  logic   [CTX_WORDS-1:0][CODEWORD_BITS-1:0] code_d;
  logic                                      found;
  logic   [          2:0]                    mismatch;

  function automatic mask_t row_hit(input logic en, input logic [ROW_BITS-1:0] wr_row,
                                    input mask_t wr_mask, input logic [ROW_BITS-1:0] row);
    return (en && (wr_row == row)) ? wr_mask : '0;
  endfunction

  // ---------------------------------------------------------------- words written since their read
  // A read samples the array before a write at the same edge, so that write makes the word stale too.
  assign stale_d.s1 = row_hit(wr_en_i, wr_row_i, wr_mask_i, rd_row_i);
  assign stale_d.s2 = stale_q.s1 | row_hit(wr_en_i, wr_row_i, wr_mask_i, raw_row_i);
  assign stale_now  = stale_q.s2 | row_hit(wr_en_i, wr_row_i, wr_mask_i, dec_row_i);

  trl_tmr_reg #(
      .WIDTH($bits(stale_t))
  ) u_stale (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (stale_d),
      .q_o       (stale_q),
      .mismatch_o(mismatch[0])
  );

  // ---------------------------------------------------------------- write-back, one cycle later
  assign wb_d.row  = dec_row_i;
  assign wb_d.mask = corr_i & ~uncorr_i & ~stale_now & {CTX_WORDS{wb_on_i}};

  trl_tmr_reg #(
      .WIDTH($bits(wb_t))
  ) u_wb (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (wb_d),
      .q_o       (wb_q),
      .mismatch_o(mismatch[1])
  );

  for (genvar w = 0; w < CTX_WORDS; w++) begin : g_word
    trl_secded_enc u_enc (
        .data_i (data_i[w]),
        .check_o(enc_check[w])
    );

    // A clean or uncorrectable word is copied as stored, so an upset in the single-copy decode
    // register leaves a correctable error in the copy, not a valid wrong codeword.
    if (KEEP_RAW) begin : g_raw
      assign code_d[w] = {corr_i[w] ? enc_check[w] : raw_check_i[w], data_i[w]};
    end else begin : g_enc
      assign code_d[w] = {enc_check[w], data_i[w]};
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_raw;  // own banks write back corrected words only, re-encoded
      assign unused_raw = ^raw_check_i[w];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  end

  // Datapath register, no reset: used only with the triplicated mask or the copy enable.
  always_ff @(posedge clk_i) begin
    row_code_o <= code_d;
  end

  assign wb_req_o = wb_q.mask != '0;
  assign wb_row_o = wb_q.row;
  assign wb_mask_o = wb_q.mask;

  // ---------------------------------------------------------------- uncorrectable rows
  // Counted once until a clear, copy or staging write writes the row; words written since their
  // read are not looked at.
  assign found = count_i && (|(uncorr_i & ~stale_now));

  always_comb begin
    uflag_d = uflag_q;
    for (int unsigned r = 0; r < CTX_ROWS; r++) begin
      if (wr_en_i && wr_fill_i && (wr_row_i == ROW_BITS'(r))) begin
        uflag_d[r] = 1'b0;
      end
      if (found && (dec_row_i == ROW_BITS'(r))) begin
        uflag_d[r] = 1'b1;  // still held after a write to another word of the row
      end
    end
  end

  trl_tmr_reg #(
      .WIDTH(CTX_ROWS)
  ) u_uflag (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (uflag_d != uflag_q),
      .d_i       (uflag_d),
      .q_o       (uflag_q),
      .mismatch_o(mismatch[2])
  );

  assign uncorr_new_o = found && (dec_row_i < ROW_BITS'(CTX_ROWS)) && !uflag_q[dec_row_i];
  assign mismatch_o   = |mismatch;
endmodule
