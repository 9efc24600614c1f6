// Clear engine of the context store: one clear at a time, zero codewords one row per cycle from
// its step edge, so a bank is zero by the end of that crossing. A module bank first waits until the
// module's unquarantined frames have left S4; the staging zeroing of STAGE and RETURN runs the same
// way without touching CLEAR_DONE and CLEAR_BANK. A run cut by a phase restart writes its ten rows
// again in crossing 0 of the new lock.
module trl_ctx_clear
  import trl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input tmr_rst_t rst_tmr_ni,  // one per TMR copy
    input logic step_i,  // step k: the edge ending (k+1, 0)
    input logic stamp_i,  // module state stamped into a frame this cycle
    input logic locked_i,  // timing: locked from (0, 1) of a lock
    input logic [PHASE_BITS-1:0] phase_i,  // timing: 15 on the cycle of a forced value
    input logic [NUM_MODULES-1:0] quarantined_i,  // voted module state
    input logic start_i,  // with step_i: a clear starts at this step
    input logic start_cmd_i,  // CLEAR command, else a staging zeroing
    input logic [BANK_IDX_BITS-1:0] start_bank_i,
    output logic busy_o,  // CLEAR_BUSY
    output logic free_o,  // a clear may start at this step
    output logic done_o,  // CLEAR_DONE
    output logic [BANK_IDX_BITS-1:0] clear_bank_o,  // CLEAR_BANK
    output logic [BANK_IDX_BITS-1:0] job_bank_o,  // bank of the running clear, with busy_o
    output logic wr_en_o,  // row wr_row_o of job_bank_o zeroed this cycle
    output logic [ROW_BITS-1:0] wr_row_o,
    output logic wdog_trip_o,  // watchdog: the clear is abandoned at this step
    output logic mismatch_o
);
  localparam int unsigned WDOG_BOUND = 32;  // crossings from its step
  localparam int unsigned WDOG_BITS = $clog2(WDOG_BOUND);
  // Frame t has left S4 at step t + 4. At step s the counter holds s - 1 - u for the last frame u
  // stamped unquarantined (stamps happen at phase 1), so the bank is free once it reaches 3. It
  // counts steps, not stamps: a phase restart drops a step but not always a stamp.
  localparam int unsigned DRAIN_FREE = 3;
  localparam int unsigned DRAIN_BITS = $clog2(DRAIN_FREE + 1);
  localparam logic [ROW_BITS-1:0] LAST_ROW = ROW_BITS'(CTX_ROWS - 1);
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(CYCLES_PER_XING - 1);

  // 2'd3 is no state: it never progresses and waits for the watchdog.
  typedef enum logic [1:0] {
    CL_IDLE = 2'd0,
    CL_WAIT = 2'd1,  // module bank: frames still reading it
    CL_RUN  = 2'd2   // writing rows 0..9
  } clear_state_e;

  typedef struct packed {
    logic                     is_cmd;  // CLEAR command: reports CLEAR_DONE
    logic [BANK_IDX_BITS-1:0] bank;
  } job_t;

  typedef struct packed {
    logic                     done;
    logic [BANK_IDX_BITS-1:0] bank;
  } report_t;

  typedef logic [NUM_MODULES-1:0][DRAIN_BITS-1:0] drain_t;

  logic         [$bits(clear_state_e)-1:0] state_raw;
  clear_state_e                            state_q;
  clear_state_e                            state_d;
  job_t                                    job_q;
  job_t                                    job_d;
  report_t                                 report_q;
  report_t                                 report_d;
  logic         [            ROW_BITS-1:0] row_q;
  logic         [            ROW_BITS-1:0] row_d;
  logic         [           WDOG_BITS-1:0] wdog_q;
  logic         [           WDOG_BITS-1:0] wdog_d;
  drain_t                                  drain_q;
  drain_t                                  drain_d;
  logic         [           NUM_BANKS-1:0] bank_free;
  logic                                    running;
  logic                                    last_row;
  logic                                    phase_forced;
  logic                                    run_cut;
  logic                                    run_unlocked;
  logic                                    trip;
  logic         [                     5:0] mismatch;

  // ---------------------------------------------------------------- frames still reading a bank
  always_comb begin
    for (int unsigned m = 0; m < NUM_MODULES; m++) begin
      drain_d[m] = drain_q[m];
      if (stamp_i && !quarantined_i[m]) begin
        drain_d[m] = '0;
      end else if (step_i && (drain_q[m] < DRAIN_BITS'(DRAIN_FREE))) begin
        drain_d[m] = drain_q[m] + DRAIN_BITS'(1);
      end
      bank_free[m] = drain_q[m] >= DRAIN_BITS'(DRAIN_FREE);
    end
    bank_free[STAGING_BANK] = 1'b1;  // read by frames only from SWAP to RETURN, never cleared then
  end

  // Nothing stamped since reset: every bank is free.
  trl_tmr_reg #(
      .WIDTH      ($bits(drain_t)),
      .RESET_VALUE({NUM_MODULES{DRAIN_BITS'(DRAIN_FREE)}})
  ) u_drain (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (stamp_i || step_i),
      .d_i       (drain_d),
      .q_o       (drain_q),
      .mismatch_o(mismatch[0])
  );

  // ---------------------------------------------------------------- state
  // A run writes row 0 at its step edge and rows 1..9 in the nine cycles after it, so the bank is
  // zero by the end of the crossing after the step and the engine is free at the next step.
  logic                     run_now;  // the run starts at this step edge
  logic [BANK_IDX_BITS-1:0] run_bank;  // bank written this cycle

  // Phase restart (Timing, Phase restart, cut work). A run lies in phases 1..9, so a forced value
  // met while running cuts rows written and not done: that edge writes nothing and the row count
  // restarts. Units see the lock from (0, 1), not the relocking strobe, so a cut run rewrites row 0
  // on every unlocked edge: the last is the one ending (0, 0), the earlier ones write zeros over a
  // row zeroed before the cut, in a bank nothing else writes while the clear is busy. Rows 1..9
  // follow at (0, 1)..(0, 9), so CLEAR_DONE reads 1 from (1, 0). A forced step edge is no step:
  // the start comes at the next step made.
  assign phase_forced = phase_i > LAST_PHASE;
  assign running      = state_q == CL_RUN;
  assign run_cut      = running && phase_forced;
  assign run_unlocked = running && !phase_forced && !locked_i;
  assign last_row     = running && locked_i && !phase_forced && (row_q >= LAST_ROW);

  always_comb begin
    state_d  = state_q;
    job_d    = job_q;
    report_d = report_q;
    row_d    = row_q;
    wdog_d   = wdog_q;
    trip     = 1'b0;
    run_now  = 1'b0;
    run_bank = job_q.bank;

    unique case (state_q)
      CL_IDLE: begin
        row_d  = '0;
        wdog_d = '0;
      end
      CL_RUN: begin
        row_d = row_q + ROW_BITS'(1);
        if (run_cut) begin
          row_d = '0;
        end else if (run_unlocked) begin
          row_d = ROW_BITS'(1);  // row 0 is written now; row 1 follows at (0, 1)
        end else if (last_row) begin
          state_d = CL_IDLE;
          row_d   = '0;
          if (job_q.is_cmd) begin
            report_d.done = 1'b1;
          end
        end
      end
      default: begin  // CL_WAIT and no state: checked at steps
      end
    endcase

    // The watchdog counts the steps of a waiting engine (a run lies between two steps).
    if (step_i && (state_q != CL_IDLE) && !running) begin
      wdog_d = wdog_q + WDOG_BITS'(1);
      if ((state_q == CL_WAIT) && (32'(job_q.bank) < NUM_BANKS) && bank_free[job_q.bank]) begin
        run_now = 1'b1;
      end else if (wdog_q >= WDOG_BITS'(WDOG_BOUND - 1)) begin
        trip          = 1'b1;
        state_d       = CL_IDLE;
        row_d         = '0;
        wdog_d        = '0;
        report_d.done = 1'b0;
      end
    end

    // The caller starts a clear only when the engine is free at this step.
    if (step_i && start_i) begin
      job_d    = '{is_cmd: start_cmd_i, bank: start_bank_i};
      run_bank = start_bank_i;
      wdog_d   = '0;
      state_d  = CL_WAIT;
      if (start_cmd_i) begin
        report_d = '{done: 1'b0, bank: start_bank_i};
      end
      if ((32'(start_bank_i) < NUM_BANKS) && bank_free[start_bank_i]) begin
        run_now = 1'b1;
      end
    end

    if (run_now) begin
      state_d = CL_RUN;
      row_d   = ROW_BITS'(1);  // row 0 is written now
    end
  end

  trl_tmr_reg #(
      .WIDTH($bits(clear_state_e))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (state_d != state_q),
      .d_i       (state_d),
      .q_o       (state_raw),
      .mismatch_o(mismatch[1])
  );

  assign state_q = clear_state_e'(state_raw);

  trl_tmr_reg #(
      .WIDTH($bits(job_t))
  ) u_job (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (step_i && start_i),
      .d_i       (job_d),
      .q_o       (job_q),
      .mismatch_o(mismatch[2])
  );

  trl_tmr_reg #(
      .WIDTH($bits(report_t))
  ) u_report (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (report_d != report_q),
      .d_i       (report_d),
      .q_o       (report_q),
      .mismatch_o(mismatch[3])
  );

  trl_tmr_reg #(
      .WIDTH(ROW_BITS)
  ) u_row (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (row_d),
      .q_o       (row_q),
      .mismatch_o(mismatch[4])
  );

  trl_tmr_reg #(
      .WIDTH(WDOG_BITS)
  ) u_wdog (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (wdog_d),
      .q_o       (wdog_q),
      .mismatch_o(mismatch[5])
  );

  assign busy_o = state_q != CL_IDLE;
  assign free_o = state_q == CL_IDLE;
  assign done_o = report_q.done;
  assign clear_bank_o = report_q.bank;
  assign job_bank_o = run_bank;
  assign wr_en_o      = run_now || (running && !phase_forced && (row_q <= LAST_ROW)
                                    && (32'(job_q.bank) < NUM_BANKS));
  assign wr_row_o = (run_now || run_unlocked) ? '0 : row_q;
  assign wdog_trip_o = trip;
  assign mismatch_o = |mismatch;
endmodule
