// Context register access: address decode, write checks in the request cycle, reads of CTX_STATUS,
// STAGE_CRC and the windows (the word as presented by the first read of its row at or after the
// request), and the staging word write, encoded when it commits and stored at the next step.
module trl_ctx_acc
  import trl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input tmr_rst_t rst_tmr_ni,  // one per TMR copy
    input logic step_i,  // step k: the edge ending (k+1, 0)
    // register file side (trl_ctx_acc_if)
    input logic req_valid_i,
    input logic req_write_i,
    input logic [REG_ADDR_BITS-1:0] req_addr_i,
    output logic [7:0] wr_err_o,
    input logic wr_accept_i,
    input logic wr_commit_i,
    input logic [REG_ADDR_BITS-1:0] wr_addr_i,
    input logic [DATA_BITS-1:0] wr_data_i,
    output logic rsp_valid_o,
    output logic rsp_ok_o,
    output logic [7:0] rsp_err_o,
    output logic [DATA_BITS-1:0] rsp_rdata_o,
    // commit FSM
    input logic cmd_ok_i,  // CTX_CMD request accepted now
    input logic stage_open_i,  // staging writes accepted now
    output logic cmd_accept_o,  // CTX_CMD request taken
    output logic cmd_commit_o,
    output logic crc_commit_o,
    input logic [DATA_BITS-1:0] ctx_status_i,
    input logic [DATA_BITS-1:0] stage_crc_i,
    // stream, as presented
    input logic [ROW_BITS-1:0] row_i,
    input logic [NUM_BANKS-1:0][CTX_WORDS-1:0][DATA_BITS-1:0] data_i,
    // staging word write, at the step
    output logic swr_en_o,
    output logic [ROW_BITS-1:0] swr_row_o,
    output logic [CTX_WORDS-1:0] swr_mask_o,
    output logic [CODEWORD_BITS-1:0] swr_code_o,
    output logic mismatch_o
);
  localparam int unsigned WORD_IDX_BITS = $clog2(CTX_WORDS);
  localparam int unsigned WIN_WORD_BITS = 8;  // address bits [9:2]
  localparam int unsigned WIN_SLOT_BITS = 4;  // address bits [13:10]
  localparam int unsigned WIN_WORD_LSB = 2;
  localparam int unsigned WIN_SLOT_LSB = WIN_WORD_LSB + WIN_WORD_BITS;
  localparam logic [1:0] WIN_REGION = 2'b01;  // 0x4000 .. 0x7FFF
  localparam logic [WIN_SLOT_BITS-1:0] STAGE_SLOT = REG_STAGE_WIN[WIN_SLOT_LSB+:WIN_SLOT_BITS];
  localparam int unsigned AGE_BITS = 4;
  localparam logic [AGE_BITS-1:0] AGE_FIRST = AGE_BITS'(1);  // request + 2: read at or after it
  localparam logic [AGE_BITS-1:0] AGE_LAST = AGE_BITS'(11);  // request + 12: answer regardless

  typedef enum logic [2:0] {
    AK_RESERVED,
    AK_CMD,
    AK_STATUS,
    AK_CRC,
    AK_WIN,       // own bank, read only
    AK_STAGE_WIN
  } acc_kind_e;

  typedef struct packed {
    acc_kind_e                kind;
    logic [BANK_IDX_BITS-1:0] bank;
    logic [ROW_BITS-1:0]      row;
    logic [WORD_IDX_BITS-1:0] col;
  } acc_sel_t;

  typedef struct packed {
    logic                valid;
    acc_sel_t            sel;
    logic [AGE_BITS-1:0] age;    // cycles since the request, minus one
  } rd_pend_t;

  typedef struct packed {
    logic       valid;
    logic       ok;
    logic [7:0] err;
  } rsp_t;

  typedef struct packed {
    logic                     valid;
    logic [ROW_BITS-1:0]      row;
    logic [WORD_IDX_BITS-1:0] col;
    logic [CODEWORD_BITS-1:0] code;
  } swr_t;

  // Image word index to row and word of the row; w < 180 (no divider).
  function automatic logic [ROW_BITS-1:0] word_row(input logic [WIN_WORD_BITS-1:0] w);
    logic [ROW_BITS-1:0] r;
    r = '0;
    for (int unsigned i = 1; i < CTX_ROWS; i++) begin
      if (32'(w) >= CTX_WORDS * i) begin
        r = ROW_BITS'(i);
      end
    end
    return r;
  endfunction

  function automatic acc_sel_t decode(input logic [REG_ADDR_BITS-1:0] addr);
    acc_sel_t                     sel;
    logic     [WIN_WORD_BITS-1:0] w;
    logic     [WIN_SLOT_BITS-1:0] slot;
    logic     [WIN_WORD_BITS-1:0] row_base;
    w        = addr[WIN_WORD_LSB+:WIN_WORD_BITS];
    slot     = addr[WIN_SLOT_LSB+:WIN_SLOT_BITS];
    sel      = '{kind: AK_RESERVED, bank: '0, row: word_row(w), col: '0};
    row_base = (WIN_WORD_BITS'(sel.row) << 4) + (WIN_WORD_BITS'(sel.row) << 1);  // 18 r
    sel.col  = WORD_IDX_BITS'(w - row_base);
    if (addr == REG_CTX_CMD) begin
      sel.kind = AK_CMD;
    end else if (addr == REG_CTX_STATUS) begin
      sel.kind = AK_STATUS;
    end else if (addr == REG_STAGE_CRC) begin
      sel.kind = AK_CRC;
    end else if ((addr[REG_ADDR_BITS-1-:2] == WIN_REGION) && (addr[WIN_WORD_LSB-1:0] == '0)
                 && (32'(w) < CTX_IMAGE_WORDS)) begin
      if (slot == STAGE_SLOT) begin
        sel.kind = AK_STAGE_WIN;
        sel.bank = BANK_IDX_BITS'(STAGING_BANK);
      end else if (32'(slot) < NUM_MODULES) begin
        sel.kind = AK_WIN;
        sel.bank = BANK_IDX_BITS'(slot);
      end
    end
    return sel;
  endfunction

  acc_sel_t                  req_sel;
  acc_sel_t                  wr_sel;
  rd_pend_t                  rd_q;
  rd_pend_t                  rd_d;
  rsp_t                      rsp_q;
  rsp_t                      rsp_d;
  logic     [ DATA_BITS-1:0] rdata_q;
  logic     [ DATA_BITS-1:0] rdata_d;
  logic     [ DATA_BITS-1:0] win_word;
  logic                      answer;
  swr_t                      swr_q;
  swr_t                      swr_d;
  logic     [CHECK_BITS-1:0] swr_check;
  logic                      swr_waiting;
  logic     [           2:0] mismatch;

  assign req_sel = decode(req_addr_i);
  assign wr_sel  = decode(wr_addr_i);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wr_bank;  // a committing write's bank is always staging
  assign unused_wr_bank = ^wr_sel.bank;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------- write checks
  // A staging write whose step a phase restart cut waits for step 0 of the new lock; a request
  // before that step would commit over it (Phase restart, cut work). Locked running never waits:
  // a write commits at the end of phase 9 and swr_q is valid only on its step's cycle.
  assign swr_waiting = swr_q.valid && !step_i;

  always_comb begin
    unique case (req_sel.kind)
      AK_CMD:       wr_err_o = cmd_ok_i ? ERR_NONE : ERR_CMD_REFUSED;
      AK_STATUS:    wr_err_o = ERR_READ_ONLY;
      AK_CRC:       wr_err_o = stage_open_i ? ERR_NONE : ERR_STAGE_CLOSED;
      AK_WIN:       wr_err_o = ERR_BANK_ACTIVE;
      AK_STAGE_WIN: wr_err_o = (stage_open_i && !swr_waiting) ? ERR_NONE : ERR_STAGE_CLOSED;
      default:      wr_err_o = ERR_RESERVED_ADDR;
    endcase
  end

  assign cmd_accept_o = wr_accept_i && (req_sel.kind == AK_CMD);
  assign cmd_commit_o = wr_commit_i && (wr_sel.kind == AK_CMD);
  assign crc_commit_o = wr_commit_i && (wr_sel.kind == AK_CRC);

  // ---------------------------------------------------------------- staging word write
  trl_secded_enc u_enc (
      .data_i (wr_data_i),
      .check_o(swr_check)
  );

  always_comb begin
    swr_d = swr_q;
    if (wr_commit_i && (wr_sel.kind == AK_STAGE_WIN)) begin
      swr_d = '{valid: 1'b1, row: wr_sel.row, col: wr_sel.col, code: {swr_check, wr_data_i}};
    end else if (step_i) begin
      swr_d.valid = 1'b0;
    end
  end

  trl_tmr_reg #(
      .WIDTH($bits(swr_t))
  ) u_swr (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (swr_d != swr_q),
      .d_i       (swr_d),
      .q_o       (swr_q),
      .mismatch_o(mismatch[0])
  );

  assign swr_en_o   = step_i && swr_q.valid;
  assign swr_row_o  = swr_q.row;
  assign swr_mask_o = CTX_WORDS'(1) << swr_q.col;
  assign swr_code_o = swr_q.code;

  // ---------------------------------------------------------------- reads
  // Registers: the value in force the cycle after the request. Windows: the row presented two or
  // more cycles after the request was read at or after it; it comes round within ten cycles.
  always_comb begin
    win_word = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned w = 0; w < CTX_WORDS; w++) begin
        if ((rd_q.sel.bank == BANK_IDX_BITS'(b)) && (rd_q.sel.col == WORD_IDX_BITS'(w))) begin
          win_word = data_i[b][w];
        end
      end
    end
  end

  always_comb begin
    answer = 1'b0;
    if (rd_q.valid) begin
      if ((rd_q.sel.kind == AK_WIN) || (rd_q.sel.kind == AK_STAGE_WIN)) begin
        answer = ((rd_q.age >= AGE_FIRST) && (row_i == rd_q.sel.row)) || (rd_q.age >= AGE_LAST);
      end else begin
        answer = 1'b1;
      end
    end
  end

  always_comb begin
    rd_d = rd_q;
    if (req_valid_i && !req_write_i) begin
      rd_d = '{valid: 1'b1, sel: req_sel, age: '0};
    end else if (answer) begin
      rd_d = '0;
    end else if (rd_q.valid) begin
      rd_d.age = rd_q.age + AGE_BITS'(1);
    end
  end

  always_comb begin
    rsp_d   = '{valid: answer, ok: 1'b1, err: ERR_NONE};
    rdata_d = '0;
    unique case (rd_q.sel.kind)
      AK_STATUS:            rdata_d = ctx_status_i;
      AK_CRC:               rdata_d = stage_crc_i;
      AK_WIN, AK_STAGE_WIN: rdata_d = win_word;
      AK_CMD:               rdata_d = '0;  // write only
      default: begin
        rsp_d.ok  = 1'b0;
        rsp_d.err = ERR_READ_RESERVED;
      end
    endcase
  end

  trl_tmr_reg #(
      .WIDTH($bits(rd_pend_t))
  ) u_rd (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (rd_d),
      .q_o       (rd_q),
      .mismatch_o(mismatch[1])
  );

  trl_tmr_reg #(
      .WIDTH($bits(rsp_t))
  ) u_rsp (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (rsp_d),
      .q_o       (rsp_q),
      .mismatch_o(mismatch[2])
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (answer) begin
      rdata_q <= rdata_d;
    end
  end

  assign rsp_valid_o = rsp_q.valid;
  assign rsp_ok_o    = rsp_q.ok;
  assign rsp_err_o   = rsp_q.err;
  assign rsp_rdata_o = rdata_q;
  assign mismatch_o  = |mismatch;
endmodule
