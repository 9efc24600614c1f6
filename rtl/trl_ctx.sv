// Context store: N own banks and one staging bank of SECDED words, streamed row by row to the
// lanes through decoders (also the scrubber's read), with the post-reset clear, the bank write
// ports, scrub write-back, the module state, and the commit FSM, clear engine and register access.
module trl_ctx
  import trl_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input tmr_rst_t             rst_tmr_ni,  // one per TMR copy
          trl_timing_if.unit    timing,
          trl_cfg_if.ctx        cfg,
          trl_ctx_stream_if.ctx stream,
          trl_ctx_acc_if.ctx    acc,
          trl_health_if.ctx     health
);
  // The post-reset clear writes one row per cycle, then waits STREAM_LAT cycles so that the first
  // row presented with clear_done high was read after the last clear write.
  localparam int unsigned CLEAR_STEPS = CTX_ROWS + STREAM_LAT;
  localparam int unsigned CLEAR_STEP_BITS = $clog2(CLEAR_STEPS + 1);
  localparam logic [PHASE_BITS-1:0] STAMP_PHASE = PHASE_BITS'(1);  // trl_in stamps frame state
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(CYCLES_PER_XING - 1);
  localparam logic [ROW_BITS-1:0] LAST_ROW = ROW_BITS'(CTX_ROWS - 1);
  localparam int unsigned TARGET_FIELD_BITS = 4;
  localparam int unsigned CLEAR_BANK_FIELD_BITS = 4;
  localparam int unsigned MISMATCHES = 13;

  typedef logic [CTX_WORDS-1:0][CODEWORD_BITS-1:0] row_code_t;
  typedef logic [CTX_WORDS-1:0][DATA_BITS-1:0] row_data_t;
  typedef logic [CTX_WORDS-1:0] row_flags_t;
  typedef logic [CTX_WORDS-1:0][CHECK_BITS-1:0] row_check_t;

  // Commit target: the module whose frames may read staging. 'none' is valid = 0.
  typedef struct packed {
    logic                       valid;
    logic [MODULE_IDX_BITS-1:0] target;
  } commit_target_t;

  localparam int unsigned COMMIT_TARGET_BITS = $bits(commit_target_t);

  logic [     MISMATCHES-1:0] mismatch;

  // ---------------------------------------------------------------- post-reset clear
  logic [CLEAR_STEP_BITS-1:0] clear_step;
  logic                       clear_done;
  logic                       clear_wr;

  trl_tmr_reg #(
      .WIDTH(CLEAR_STEP_BITS)
  ) u_clear_step (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (!clear_done),
      .d_i       (clear_step + CLEAR_STEP_BITS'(1)),
      .q_o       (clear_step),
      .mismatch_o(mismatch[0])
  );

  trl_tmr_reg #(
      .WIDTH(1)
  ) u_clear_done (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (!clear_done && (clear_step == CLEAR_STEP_BITS'(CLEAR_STEPS - 1))),
      .d_i       (1'b1),
      .q_o       (clear_done),
      .mismatch_o(mismatch[1])
  );

  // Also active during reset (step held at 0): rewriting row 0 with zeros is harmless.
  assign clear_wr = !clear_done && (clear_step < CLEAR_STEP_BITS'(CTX_ROWS));

  // ---------------------------------------------------------------- steps and the read row
  // Step k is the edge ending (k+1, 0): a crossing start other than the locking one.
  typedef struct packed {
    logic                was_locked;
    logic [ROW_BITS-1:0] free_row;    // read row before the lock, so that every row is streamed
    logic [ROW_BITS-1:0] row_copy;    // as every bank's read-row copy (u_rd_row) holds it
    logic [ROW_BITS-1:0] raw_row;     // row in the banks' read registers
    logic [ROW_BITS-1:0] dec_row;     // row in the decode registers, presented
  } rows_t;

  rows_t                rows_q;
  rows_t                rows_d;
  logic                 step;
  logic                 run;  // locked, phase 0..9: cut work may run (Phase restart)
  logic                 stamp;
  logic  [ROW_BITS-1:0] free_row_next;
  logic  [ROW_BITS-1:0] next_row;  // row read next cycle, decoded this cycle
  logic                 first_lock;  // first locked cycle: reads the phase decode, not the copy
  logic  [ROW_BITS-1:0] first_row;
  logic  [ROW_BITS-1:0] rd_row;  // row read this cycle by every bank

  assign step = timing.xing_start && rows_q.was_locked;
  assign run = timing.locked && (timing.phase <= LAST_PHASE);
  assign stamp = timing.locked && (timing.phase == STAMP_PHASE);

  // ---------------------------------------------------------------- phase control
  // Row p is read at phase p once locked. Each bank registers its own copy of the row, loaded
  // with the next cycle's row, so the phase nets end in the copies and in no bank's row decoder.
  // Where a copy differs from the decode of its own cycle's (lock, phase):
  //   unlocked   it does not: the copy loads the next free row, the one the decode reads
  //   (0, 1)     the unlocked cycle before cannot tell a strobe, so the first locked cycle reads
  //              first_row, as the decode did: timing.locked and phase[0] still reach each bank
  //              through one 4-bit select there (a free row presented at (0, 3) would break the
  //              stream-row rule the view proof and the bound checkers hold from (0, 3))
  //   forced F   the copy reads the row due, the decode row 0. Either is a whole-row read whose
  //              tag follows it, so write-back, check, copy and window reads take it by its tag;
  //              F makes no step and the frames reading its rows are dropped (Phase restart).
  //              A jump shown as a value in 0..9 likewise reads the row due for that cycle.
  //   F + 1      it does not: unlocked, the next free row
  // Copies and tags load the same value every cycle: a write-back goes to the row its bank read.
  assign free_row_next = (rows_q.free_row >= LAST_ROW) ? '0 : rows_q.free_row + ROW_BITS'(1);

  always_comb begin
    if (timing.locked && (timing.phase < LAST_PHASE)) begin
      next_row = ROW_BITS'(timing.phase + PHASE_BITS'(1));
    end else if (timing.locked && (timing.phase == LAST_PHASE)) begin
      next_row = '0;
    end else begin
      next_row = free_row_next;  // unlocked next: also after a forced value
    end
  end

  assign first_lock = timing.locked && !rows_q.was_locked;
  // The first locked phase is 1 (0 where a lock shows on the strobe's own cycle, as in the view
  // proof's harness); a forced value there reads row 0 or 1.
  assign first_row  = ROW_BITS'(timing.phase[0]);
  assign rd_row     = first_lock ? first_row : rows_q.row_copy;

  always_comb begin
    rows_d.was_locked = timing.locked;
    rows_d.free_row   = free_row_next;
    rows_d.row_copy   = next_row;
    rows_d.raw_row    = rd_row;
    rows_d.dec_row    = rows_q.raw_row;
  end

  // The row tags steer write-backs and the copy, so they are triplicated.
  trl_tmr_reg #(
      .WIDTH($bits(rows_t))
  ) u_rows (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (rows_d),
      .q_o       (rows_q),
      .mismatch_o(mismatch[2])
  );

  // ---------------------------------------------------------------- commit target and module state
  commit_target_t                   commit_target;
  commit_target_t                   target_d;
  logic                             target_en;
  logic           [NUM_MODULES-1:0] quarantined;
  logic           [NUM_MODULES-1:0] quar_d;
  logic                             quar_en;
  logic           [NUM_MODULES-1:0] sel_staging;
  logic           [NUM_MODULES-1:0] sel_d;
  logic                             sel_en;

  // The commit FSM loads these only when a step changes them: backdoor values stand until then.
  trl_tmr_reg #(
      .WIDTH(COMMIT_TARGET_BITS)
  ) u_commit_target (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (target_en),
      .d_i       (target_d),
      .q_o       (commit_target),
      .mismatch_o(mismatch[3])
  );

  // Every module starts quarantined.
  trl_tmr_reg #(
      .WIDTH      (NUM_MODULES),
      .RESET_VALUE({NUM_MODULES{1'b1}})
  ) u_quarantine (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (quar_en),
      .d_i       (quar_d),
      .q_o       (quarantined),
      .mismatch_o(mismatch[4])
  );

  trl_tmr_reg #(
      .WIDTH(NUM_MODULES)
  ) u_sel_staging (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (sel_en),
      .d_i       (sel_d),
      .q_o       (sel_staging),
      .mismatch_o(mismatch[5])
  );

  assign stream.quarantined = quarantined;
  assign stream.sel_staging = sel_staging;
  assign acc.quarantined    = quarantined;
  assign acc.sel_staging    = sel_staging;

  // ---------------------------------------------------------------- banks: read and decode
  row_code_t [NUM_BANKS-1:0] raw_code;
  row_data_t [NUM_BANKS-1:0] dec_data;
  row_flags_t [NUM_BANKS-1:0] dec_corr;
  row_flags_t [NUM_BANKS-1:0] dec_uncorr;
  row_data_t [NUM_BANKS-1:0] dec_data_q;
  row_flags_t [NUM_BANKS-1:0] dec_corr_q;
  row_flags_t [NUM_BANKS-1:0] dec_uncorr_q;
  row_check_t stage_check_q;  // staging check bits as stored, for the copy

  logic [NUM_BANKS-1:0] wr_en;
  logic [NUM_BANKS-1:0] wr_fill;  // clear, copy or staging write
  logic [NUM_BANKS-1:0][ROW_BITS-1:0] wr_row;
  logic [NUM_BANKS-1:0][CTX_WORDS-1:0] wr_mask;
  row_code_t [NUM_BANKS-1:0] wr_data;

  logic [NUM_BANKS-1:0] wb_req;
  logic [NUM_BANKS-1:0] wb_on;
  logic [NUM_BANKS-1:0] wb_grant;
  logic [NUM_BANKS-1:0][ROW_BITS-1:0] wb_row;
  logic [NUM_BANKS-1:0][CTX_WORDS-1:0] wb_mask;
  row_code_t [NUM_BANKS-1:0] wb_code;  // presented row of the previous cycle, re-encoded
  logic [NUM_BANKS-1:0] uncorr_new;
  logic [NUM_BANKS-1:0] scrub_mismatch;
  logic [NUM_BANKS-1:0][ROW_BITS-1:0] bank_row;  // row read this cycle, per bank
  logic [NUM_BANKS-1:0] row_mismatch;

  // Every bank, staging included, is read and decoded on every cycle: that is also the scrub read.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // The bank's copy of the read row. Triplicated, as the scrub write-back and the copy write
    // by the row tag: a copy upset would write one row's words into another, which persists.
    logic [ROW_BITS-1:0] row_copy;

    trl_tmr_reg #(
        .WIDTH(ROW_BITS)
    ) u_rd_row (
        .clk_i     (clk_i),
        .rst_ni    (rst_tmr_ni),
        .en_i      (1'b1),
        .d_i       (next_row),
        .q_o       (row_copy),
        .mismatch_o(row_mismatch[b])
    );

    assign bank_row[b] = first_lock ? first_row : row_copy;

    trl_regarray #(
        .ROWS (CTX_ROWS),
        .WORDS(CTX_WORDS),
        .WIDTH(CODEWORD_BITS)
    ) u_bank (
        .clk_i    (clk_i),
        .rd_row_i (bank_row[b]),
        .rd_data_o(raw_code[b]),
        .wr_en_i  (wr_en[b]),
        .wr_row_i (wr_row[b]),
        .wr_mask_i(wr_mask[b]),
        .wr_data_i(wr_data[b])
    );

    for (genvar w = 0; w < CTX_WORDS; w++) begin : g_word
      trl_secded_dec u_dec (
          .codeword_i     (raw_code[b][w]),
          .data_o         (dec_data[b][w]),
          .corrected_o    (dec_corr[b][w]),
          .uncorrectable_o(dec_uncorr[b][w])
      );
    end

    trl_ctx_scrub #(
        .KEEP_RAW(b == STAGING_BANK)
    ) u_scrub (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rst_tmr_ni  (rst_tmr_ni),
        .rd_row_i    (bank_row[b]),
        .raw_row_i   (rows_q.raw_row),
        .dec_row_i   (rows_q.dec_row),
        .wr_en_i     (wr_en[b]),
        .wr_fill_i   (wr_fill[b]),
        .wr_row_i    (wr_row[b]),
        .wr_mask_i   (wr_mask[b]),
        .data_i      (dec_data_q[b]),
        .corr_i      (dec_corr_q[b]),
        .uncorr_i    (dec_uncorr_q[b]),
        .raw_check_i (stage_check_q),
        .wb_on_i     (wb_on[b]),
        .count_i     (clear_done),
        .wb_req_o    (wb_req[b]),
        .wb_row_o    (wb_row[b]),
        .wb_mask_o   (wb_mask[b]),
        .row_code_o  (wb_code[b]),
        .uncorr_new_o(uncorr_new[b]),
        .mismatch_o  (scrub_mismatch[b])
    );
  end

  // Uncorrectable flags drive quarantine, ABORT_UNCORR, POISON_SWAPPED and the check: control,
  // so triplicated and voted. A SET in a decoder still loads all three copies.
  trl_tmr_reg #(
      .WIDTH($bits(dec_uncorr))
  ) u_dec_uncorr (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (dec_uncorr),
      .q_o       (dec_uncorr_q),
      .mismatch_o(mismatch[12])
  );

  // Decode register: datapath, no reset (flags are masked until clear_done).
  always_ff @(posedge clk_i) begin
    dec_data_q <= dec_data;
    dec_corr_q <= dec_corr;
    for (int unsigned w = 0; w < CTX_WORDS; w++) begin
      stage_check_q[w] <= raw_code[STAGING_BANK][w][CODEWORD_BITS-1:DATA_BITS];
    end
  end

  assign stream.row = rows_q.dec_row;

  // ---------------------------------------------------------------- bank write ports
  logic                     clr_busy;
  logic                     clr_wr_en;
  logic [BANK_IDX_BITS-1:0] clr_job_bank;
  logic [     ROW_BITS-1:0] clr_wr_row;
  logic                     copy_wr_q;  // copy of the staging row presented last cycle
  logic                     copy_now;
  logic                     copy_wr;  // the copy takes the target's port this cycle
  logic                     swr_en;
  logic [     ROW_BITS-1:0] swr_row;
  logic [    CTX_WORDS-1:0] swr_mask;
  logic [CODEWORD_BITS-1:0] swr_code;

  trl_tmr_reg #(
      .WIDTH(1)
  ) u_copy_wr (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (copy_now),
      .q_o       (copy_wr_q),
      .mismatch_o(mismatch[6])
  );

  // None on the forced cycle's edge or while unlocked (Phase restart, cut work).
  assign copy_wr = copy_wr_q && run && commit_target.valid;

  // One port per bank: post-reset clear, clear engine, copy, staging word write, then the scrub
  // write-back, which is dropped when the port is taken (its word is read again in 10 cycles).
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      wr_en[b]    = 1'b1;
      wr_fill[b]  = 1'b1;
      wr_row[b]   = '0;
      wr_mask[b]  = '1;
      wr_data[b]  = '0;  // the all-zero codeword is valid
      wb_on[b]    = clear_done && !(clr_busy && (clr_job_bank == BANK_IDX_BITS'(b)));
      wb_grant[b] = 1'b0;
      if (clear_wr) begin
        wr_row[b] = ROW_BITS'(clear_step);
      end else if (clr_wr_en && (clr_job_bank == BANK_IDX_BITS'(b))) begin
        wr_row[b] = clr_wr_row;
      end else if ((b < NUM_MODULES) && copy_wr && (32'(commit_target.target) == b)) begin
        wr_row[b]  = wb_row[STAGING_BANK];
        wr_data[b] = wb_code[STAGING_BANK];
      end else if ((b == STAGING_BANK) && swr_en) begin
        wr_row[b]  = swr_row;
        wr_mask[b] = swr_mask;
        wr_data[b] = {CTX_WORDS{swr_code}};
      end else if (wb_req[b] && wb_on[b]) begin
        wr_fill[b]  = 1'b0;
        wr_row[b]   = wb_row[b];
        wr_mask[b]  = wb_mask[b];
        wr_data[b]  = wb_code[b];
        wb_grant[b] = 1'b1;
      end else begin
        wr_en[b]   = 1'b0;
        wr_fill[b] = 1'b0;
      end
    end
  end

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

  // ---------------------------------------------------------------- uncorrectable words per crossing
  // OR over the ten rows presented in crossing k, complete at step k (cycle (k+1, 0)).
  logic [NUM_BANKS-1:0] uncorr_now;
  logic [NUM_BANKS-1:0] xing_uncorr_q;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      uncorr_now[b] = clear_done && (|dec_uncorr_q[b]);
    end
  end

  trl_tmr_reg #(
      .WIDTH(NUM_BANKS)
  ) u_xing_uncorr (
      .clk_i(clk_i),
      .rst_ni(rst_tmr_ni),
      .en_i(1'b1),
      .d_i((timing.xing_start || !timing.locked) ? uncorr_now : (xing_uncorr_q | uncorr_now)),
      .q_o(xing_uncorr_q),
      .mismatch_o(mismatch[7])
  );

  // ---------------------------------------------------------------- commit FSM, clear engine, access
  commit_state_e                     commit_state;
  logic                              open;
  logic          [    DATA_BITS-1:0] stage_crc;
  logic                              crc_written;
  logic          [              7:0] result;
  logic                              cmd_ok;
  logic                              cmd_accept;
  logic                              cmd_commit;
  logic                              crc_commit;
  logic                              stage_open;
  logic                              clr_start;
  logic                              clr_cmd;
  logic          [BANK_IDX_BITS-1:0] clr_start_bank;
  logic                              clr_free;
  logic                              clr_done;
  logic          [BANK_IDX_BITS-1:0] clr_bank;
  logic                              clr_trip;
  logic                              commit_trip;
  logic          [    DATA_BITS-1:0] ctx_status;

  // No context write is accepted before the lock (there are no steps) or the post-reset clear.
  assign open = timing.locked && clear_done;

  trl_ctx_commit u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rst_tmr_ni      (rst_tmr_ni),
      .step_i          (step),
      .open_i          (open),
      .run_i           (run),
      .bc_zero_i       (timing.bc_zero_next),
      .orbit_len_i     (cfg.orbit_len),
      .cmd_req_i       (acc.req_wdata),
      .cmd_ok_o        (cmd_ok),
      .cmd_accept_i    (cmd_accept),
      .cmd_commit_i    (cmd_commit),
      .crc_commit_i    (crc_commit),
      .wr_data_i       (acc.wr_data),
      .stage_open_o    (stage_open),
      .quarantined_i   (quarantined),
      .sel_staging_i   (sel_staging),
      .target_valid_i  (commit_target.valid),
      .target_i        (commit_target.target),
      .quar_en_o       (quar_en),
      .quar_d_o        (quar_d),
      .sel_en_o        (sel_en),
      .sel_d_o         (sel_d),
      .target_en_o     (target_en),
      .target_valid_d_o(target_d.valid),
      .target_d_o      (target_d.target),
      .align_ok_o      (acc.align_ok),
      .xing_uncorr_i   (xing_uncorr_q),
      .stage_row_i     (rows_q.dec_row),
      .stage_data_i    (dec_data_q[STAGING_BANK]),
      .stage_uncorr_i  (dec_uncorr_q[STAGING_BANK]),
      .copy_o          (copy_now),
      .clear_busy_i    (clr_busy),
      .clear_free_i    (clr_free),
      .clear_start_o   (clr_start),
      .clear_cmd_o     (clr_cmd),
      .clear_bank_o    (clr_start_bank),
      .state_o         (commit_state),
      .crc_written_o   (crc_written),
      .stage_crc_o     (stage_crc),
      .result_o        (result),
      .commit_err_o    (health.commit_err),
      .commit_code_o   (health.commit_code),
      .wdog_trip_o     (commit_trip),
      .mismatch_o      (mismatch[8])
  );

  trl_ctx_clear u_clear (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rst_tmr_ni   (rst_tmr_ni),
      .step_i       (step),
      .stamp_i      (stamp),
      .locked_i     (timing.locked),
      .phase_i      (timing.phase),
      .quarantined_i(quarantined),
      .start_i      (clr_start),
      .start_cmd_i  (clr_cmd),
      .start_bank_i (clr_start_bank),
      .busy_o       (clr_busy),
      .free_o       (clr_free),
      .done_o       (clr_done),
      .clear_bank_o (clr_bank),
      .job_bank_o   (clr_job_bank),
      .wr_en_o      (clr_wr_en),
      .wr_row_o     (clr_wr_row),
      .wdog_trip_o  (clr_trip),
      .mismatch_o   (mismatch[9])
  );

  always_comb begin
    ctx_status = '0;
    ctx_status[COMMIT_STATE_BITS-1:0] = commit_state;
    if (commit_state != CS_IDLE) begin
      ctx_status[CTXS_TARGET_LSB+:TARGET_FIELD_BITS] = TARGET_FIELD_BITS'(commit_target.target);
    end
    ctx_status[CTXS_CRC_WRITTEN] = crc_written;
    ctx_status[CTXS_CLEAR_BUSY] = clr_busy;
    ctx_status[CTXS_CLEAR_DONE] = clr_done;
    ctx_status[CTXS_CLEAR_BANK_LSB+:CLEAR_BANK_FIELD_BITS] = CLEAR_BANK_FIELD_BITS'(clr_bank);
    ctx_status[CTXS_RESULT_LSB+:8] = result;
  end

  trl_ctx_acc u_acc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_tmr_ni  (rst_tmr_ni),
      .step_i      (step),
      .req_valid_i (acc.req_valid),
      .req_write_i (acc.req_write),
      .req_addr_i  (acc.req_addr),
      .wr_err_o    (acc.wr_err),
      .wr_accept_i (acc.wr_accept),
      .wr_commit_i (acc.wr_commit),
      .wr_addr_i   (acc.wr_addr),
      .wr_data_i   (acc.wr_data),
      .rsp_valid_o (acc.rsp_valid),
      .rsp_ok_o    (acc.rsp_ok),
      .rsp_err_o   (acc.rsp_err),
      .rsp_rdata_o (acc.rsp_rdata),
      .cmd_ok_i    (cmd_ok),
      .stage_open_i(stage_open),
      .cmd_accept_o(cmd_accept),
      .cmd_commit_o(cmd_commit),
      .crc_commit_o(crc_commit),
      .ctx_status_i(ctx_status),
      .stage_crc_i (stage_crc),
      .row_i       (rows_q.dec_row),
      .data_i      (dec_data_q),
      .swr_en_o    (swr_en),
      .swr_row_o   (swr_row),
      .swr_mask_o  (swr_mask),
      .swr_code_o  (swr_code),
      .mismatch_o  (mismatch[10])
  );

  // ---------------------------------------------------------------- health
  // Watchdog trips come one cycle after their step; a clear trip in the same cycle as a commit
  // trip is reported one cycle later.
  typedef struct packed {
    logic clear_trip;  // registered clear trip
    logic clear_wait;  // clear trip behind a commit trip
  } wdog_evt_t;

  wdog_evt_t wdog_q;
  wdog_evt_t wdog_d;

  assign wdog_d.clear_trip = clr_trip;
  assign wdog_d.clear_wait = commit_trip && wdog_q.clear_trip;

  trl_tmr_reg #(
      .WIDTH($bits(wdog_evt_t))
  ) u_wdog_evt (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (wdog_d),
      .q_o       (wdog_q),
      .mismatch_o(mismatch[11])
  );

  assign health.wdog_trip_ctx = commit_trip || wdog_q.clear_trip || wdog_q.clear_wait;
  assign health.wdog_fsm_ctx  = commit_trip ? WDOG_COMMIT : WDOG_CLEAR;
  assign health.ctx_ready     = clear_done;

  // Scrub events from flops, counted once the post-reset clear is done.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      health.ctx_corr     <= '0;
      health.ctx_uncorr   <= '0;
      health.mismatch_ctx <= 1'b0;
    end else begin
      health.ctx_corr     <= wb_grant & {NUM_BANKS{clear_done}};
      health.ctx_uncorr   <= uncorr_new & {NUM_BANKS{clear_done}};
      health.mismatch_ctx <= (|mismatch) || (|scrub_mismatch) || (|row_mismatch);
    end
  end
endmodule
