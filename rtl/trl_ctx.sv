// Context store: N own banks and one staging bank of SECDED words, streamed row by row to the
// lanes through decoders (which is also the scrubber's read), the post-reset clear, the module state.
// Commit FSM, scrub write-back, CLEAR and the register windows are later work; see "Hook:" comments.
module trl_ctx
  import trl_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
          trl_timing_if.unit    timing,
          trl_ctx_stream_if.ctx stream,
          trl_ctx_acc_if.ctx    acc,
          trl_health_if.ctx     health
);
  // The clear writes one row per cycle, then waits STREAM_LAT cycles so that the first row presented
  // with clear_done high was read after the last clear write.
  localparam int unsigned CLEAR_STEPS = CTX_ROWS + STREAM_LAT;
  localparam int unsigned CLEAR_STEP_BITS = $clog2(CLEAR_STEPS + 1);

  typedef logic [CTX_WORDS-1:0][CODEWORD_BITS-1:0] row_code_t;
  typedef logic [CTX_WORDS-1:0][DATA_BITS-1:0] row_data_t;
  typedef logic [CTX_WORDS-1:0] row_flags_t;

  // Commit target: the module whose frames may read staging. 'none' is valid = 0.
  typedef struct packed {
    logic                       valid;
    logic [MODULE_IDX_BITS-1:0] target;
  } commit_target_t;

  localparam int unsigned COMMIT_TARGET_BITS = $bits(commit_target_t);

  // ---------------------------------------------------------------- post-reset clear
  logic [CLEAR_STEP_BITS-1:0] clear_step;
  logic                       clear_done;
  logic                       clear_wr;
  logic                       mismatch_clear_step;
  logic                       mismatch_clear_done;

  // Hook: CLEAR (later work) restarts the step counter for its bank.
  trl_tmr_reg #(
      .WIDTH(CLEAR_STEP_BITS)
  ) u_clear_step (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (!clear_done),
      .d_i       (clear_step + CLEAR_STEP_BITS'(1)),
      .q_o       (clear_step),
      .mismatch_o(mismatch_clear_step)
  );

  trl_tmr_reg #(
      .WIDTH(1)
  ) u_clear_done (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (!clear_done && (clear_step == CLEAR_STEP_BITS'(CLEAR_STEPS - 1))),
      .d_i       (1'b1),
      .q_o       (clear_done),
      .mismatch_o(mismatch_clear_done)
  );

  // Also active during reset (step held at 0): rewriting row 0 with zeros is harmless.
  assign clear_wr = !clear_done && (clear_step < CLEAR_STEP_BITS'(CTX_ROWS));

  // ---------------------------------------------------------------- commit target and module state
  commit_target_t                   commit_target;
  logic                             mismatch_commit_target;
  logic           [NUM_MODULES-1:0] quarantined;
  logic           [NUM_MODULES-1:0] sel_staging;
  logic                             mismatch_quarantine;
  logic                             mismatch_sel_staging;

  // Hook: the commit FSM (later work) is the only writer: en_i and d_i come from it.
  trl_tmr_reg #(
      .WIDTH(COMMIT_TARGET_BITS)
  ) u_commit_target (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b0),
      .d_i       ('0),
      .q_o       (commit_target),
      .mismatch_o(mismatch_commit_target)
  );

  // Every module starts quarantined. Hook: quarantine and release (SWAP) by the commit FSM.
  trl_tmr_reg #(
      .WIDTH      (NUM_MODULES),
      .RESET_VALUE({NUM_MODULES{1'b1}})
  ) u_quarantine (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b0),
      .d_i       ('0),
      .q_o       (quarantined),
      .mismatch_o(mismatch_quarantine)
  );

  // Hook: staging select set and cleared by the commit FSM.
  trl_tmr_reg #(
      .WIDTH(NUM_MODULES)
  ) u_sel_staging (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b0),
      .d_i       ('0),
      .q_o       (sel_staging),
      .mismatch_o(mismatch_sel_staging)
  );

  assign stream.quarantined = quarantined;
  assign stream.sel_staging = sel_staging;
  assign acc.quarantined    = quarantined;
  assign acc.sel_staging    = sel_staging;

  // ---------------------------------------------------------------- bank write ports
  logic      [NUM_BANKS-1:0]                bank_wr_en;
  logic      [NUM_BANKS-1:0][ ROW_BITS-1:0] bank_wr_row;
  logic      [NUM_BANKS-1:0][CTX_WORDS-1:0] bank_wr_mask;
  row_code_t [NUM_BANKS-1:0]                bank_wr_data;

  // Hook: commit copy, scrub write-back and I2C loads merge here, the clear first.
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_wr_en[b]   = clear_wr;
      bank_wr_row[b]  = ROW_BITS'(clear_step);
      bank_wr_mask[b] = '1;
      bank_wr_data[b] = '0;  // the all-zero codeword is valid
    end
  end

  // ---------------------------------------------------------------- stream: row read, decode
  logic       [ ROW_BITS-1:0] rd_row;
  logic       [ ROW_BITS-1:0] raw_row_q;  // row in the banks' read registers
  logic       [ ROW_BITS-1:0] dec_row_q;  // row in the decode registers, presented
  row_code_t  [NUM_BANKS-1:0] raw_code;
  row_data_t  [NUM_BANKS-1:0] dec_data;
  row_flags_t [NUM_BANKS-1:0] dec_corr;
  row_flags_t [NUM_BANKS-1:0] dec_uncorr;
  row_data_t  [NUM_BANKS-1:0] dec_data_q;
  row_flags_t [NUM_BANKS-1:0] dec_corr_q;
  row_flags_t [NUM_BANKS-1:0] dec_uncorr_q;

  // Row p is read at phase p; before the lock the phase may be anything, so keep it in range.
  assign rd_row = (timing.phase < PHASE_BITS'(CTX_ROWS)) ? ROW_BITS'(timing.phase) : '0;

  // Row tag travelling with the data: self-flushing, so not triplicated.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      raw_row_q <= '0;
      dec_row_q <= '0;
    end else begin
      raw_row_q <= rd_row;
      dec_row_q <= raw_row_q;
    end
  end

  // Every bank, staging included, is read and decoded on every cycle: that is also the scrub read.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    trl_regarray #(
        .ROWS (CTX_ROWS),
        .WORDS(CTX_WORDS),
        .WIDTH(CODEWORD_BITS)
    ) u_bank (
        .clk_i    (clk_i),
        .rd_row_i (rd_row),
        .rd_data_o(raw_code[b]),
        .wr_en_i  (bank_wr_en[b]),
        .wr_row_i (bank_wr_row[b]),
        .wr_mask_i(bank_wr_mask[b]),
        .wr_data_i(bank_wr_data[b])
    );

    for (genvar w = 0; w < CTX_WORDS; w++) begin : g_word
      trl_secded_dec u_dec (
          .codeword_i     (raw_code[b][w]),
          .data_o         (dec_data[b][w]),
          .corrected_o    (dec_corr[b][w]),
          .uncorrectable_o(dec_uncorr[b][w])
      );
    end
  end

  // Decode register: datapath, no reset (flags are masked until clear_done).
  always_ff @(posedge clk_i) begin
    dec_data_q   <= dec_data;
    dec_corr_q   <= dec_corr;
    dec_uncorr_q <= dec_uncorr;
  end

  assign stream.row = dec_row_q;

  // ---------------------------------------------------------------- views
  // A view shows staging only when its select is set and the commit target names the module.
  logic [NUM_MODULES-1:0] target_hit;
  logic [NUM_MODULES-1:0] l1_show_staging;
  logic [NUM_MODULES-1:0] l2_show_staging;
  row_data_t [NUM_MODULES-1:0] l1_data;
  row_flags_t [NUM_MODULES-1:0] l1_corr;
  row_flags_t [NUM_MODULES-1:0] l1_uncorr;
  row_data_t [NUM_MODULES-1:0] l2_data;
  row_flags_t [NUM_MODULES-1:0] l2_corr;
  row_flags_t [NUM_MODULES-1:0] l2_uncorr;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      target_hit[m] = commit_target.valid && (commit_target.target == MODULE_IDX_BITS'(m));
    end
  end

  assign l1_show_staging = stream.l1_sel_staging & target_hit;
  assign l2_show_staging = stream.l2_sel_staging & target_hit;

  // Own-or-staging mux after the decode register; combinational into the lanes' first stage.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      if (l1_show_staging[m]) begin
        l1_data[m]   = dec_data_q[STAGING_BANK];
        l1_corr[m]   = dec_corr_q[STAGING_BANK];
        l1_uncorr[m] = dec_uncorr_q[STAGING_BANK];
      end else begin
        l1_data[m]   = dec_data_q[m];
        l1_corr[m]   = dec_corr_q[m];
        l1_uncorr[m] = dec_uncorr_q[m];
      end
      if (l2_show_staging[m]) begin
        l2_data[m]   = dec_data_q[STAGING_BANK];
        l2_corr[m]   = dec_corr_q[STAGING_BANK];
        l2_uncorr[m] = dec_uncorr_q[STAGING_BANK];
      end else begin
        l2_data[m]   = dec_data_q[m];
        l2_corr[m]   = dec_corr_q[m];
        l2_uncorr[m] = dec_uncorr_q[m];
      end
      l1_corr[m]   = l1_corr[m] & {CTX_WORDS{clear_done}};
      l1_uncorr[m] = l1_uncorr[m] & {CTX_WORDS{clear_done}};
      l2_corr[m]   = l2_corr[m] & {CTX_WORDS{clear_done}};
      l2_uncorr[m] = l2_uncorr[m] & {CTX_WORDS{clear_done}};
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      stream.l1_word[m]   = l1_data[m][0];
      stream.l1_param[m]  = l1_data[m][CTX_PARAM_WORD];
      stream.l1_corr[m]   = {l1_corr[m][CTX_PARAM_WORD], l1_corr[m][0]};
      stream.l1_uncorr[m] = {l1_uncorr[m][CTX_PARAM_WORD], l1_uncorr[m][0]};
      stream.l2_word[m]   = l2_data[m][CTX_L2_WORDS:1];
      stream.l2_param[m]  = l2_data[m][CTX_PARAM_WORD];
      stream.l2_corr[m]   = {l2_corr[m][CTX_PARAM_WORD], l2_corr[m][CTX_L2_WORDS:1]};
      stream.l2_uncorr[m] = {l2_uncorr[m][CTX_PARAM_WORD], l2_uncorr[m][CTX_L2_WORDS:1]};
    end
  end

  // ---------------------------------------------------------------- context access
  // No context register exists yet: every address here is reserved. One-cycle response, refused.
  // Hook: CTX_CMD, CTX_STATUS, STAGE_CRC and the windows decode here.
  logic [1:0] acc_rsp;  // {valid, write}
  logic       mismatch_acc_rsp;

  trl_tmr_reg #(
      .WIDTH(2)
  ) u_acc_rsp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ({acc.req_valid, acc.req_write}),
      .q_o       (acc_rsp),
      .mismatch_o(mismatch_acc_rsp)
  );

  assign acc.rsp_valid = acc_rsp[1];
  assign acc.rsp_ok = 1'b0;
  assign acc.rsp_err = acc_rsp[0] ? ERR_RESERVED_ADDR : ERR_READ_RESERVED;
  assign acc.rsp_rdata = '0;

  // Address and write data are decoded once the context registers exist.
  logic unused_acc_req;
  assign unused_acc_req = ^{acc.req_addr, acc.req_wdata};

  // ---------------------------------------------------------------- health
  // Corrected/uncorrectable event detection, commit errors and the watchdog are later work: 0 here.
  assign health.ctx_corr = '0;
  assign health.ctx_uncorr = '0;
  assign health.commit_err = 1'b0;
  assign health.wdog_trip = 1'b0;
  assign health.wdog_fsm = '0;
  assign health.mismatch_ctx = mismatch_clear_step || mismatch_clear_done ||
      mismatch_commit_target || mismatch_quarantine || mismatch_sel_staging || mismatch_acc_rsp;
  assign health.ctx_ready = clear_done;

`ifndef SYNTHESIS
  logic [ROW_BITS-1:0] expected_row;
  assign expected_row = (timing.phase >= PHASE_BITS'(STREAM_LAT)) ?
      ROW_BITS'(timing.phase - PHASE_BITS'(STREAM_LAT)) :
      ROW_BITS'(timing.phase + PHASE_BITS'(CTX_ROWS - STREAM_LAT));

  // Row (phase - 2) mod 10 is presented once the phase has counted for STREAM_LAT cycles.
  a_stream_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timing.locked && $past(
      timing.locked, STREAM_LAT
  ) |-> stream.row == expected_row);

  a_clear_done_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_done |=> clear_done);

  // No path between contexts: unless the commit target names m, both views are m's own bank.
  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_view_check
    a_l1_staging_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni) l1_show_staging[m] |-> target_hit[m]);
    a_l2_staging_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni) l2_show_staging[m] |-> target_hit[m]);
    a_own_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !target_hit[m] |-> (stream.l1_word[m] == dec_data_q[m][0])
          && (stream.l1_param[m] == dec_data_q[m][CTX_PARAM_WORD])
          && (stream.l2_word[m] == dec_data_q[m][CTX_L2_WORDS:1])
          && (stream.l2_param[m] == dec_data_q[m][CTX_PARAM_WORD]));
  end

  // A response follows every request by one cycle.
  a_acc_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc.req_valid |=> acc.rsp_valid);
`endif
endmodule
