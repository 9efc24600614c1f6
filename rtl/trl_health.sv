// Health monitor: saturating event counters, WDOG_LAST, ERR_STATUS sticky bits, the alarm output
// and the asynchronous error funnel to ERR_CODE, all triplicated; read and cleared by the register file.
module trl_health
  import trl_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  tmr_rst_t            rst_tmr_ni,  // one per TMR copy
           trl_health_if.health health,
    output logic                alarm_o
);
  // Counter slots: FRAME_ERR_CNT[0..N-1], the four single counters (slots fixed: test access
  // names g_cnt[i]), WDOG_TRIP_CNT, then CORR_CNT[0..N] and UNCORR_CNT[0..N].
  localparam int unsigned CNT_FC_CODE = NUM_MODULES;
  localparam int unsigned CNT_FC_PHASE = NUM_MODULES + 1;
  localparam int unsigned CNT_TRAIN_DROP = NUM_MODULES + 2;
  localparam int unsigned CNT_VOTER = NUM_MODULES + 3;
  localparam int unsigned CNT_WDOG_TRIP = NUM_MODULES + 4;
  localparam int unsigned CNT_CORR = NUM_MODULES + 5;
  localparam int unsigned CNT_UNCORR = CNT_CORR + NUM_BANKS;
  localparam int unsigned NUM_CNT = CNT_UNCORR + NUM_BANKS;
  localparam int unsigned CNT_ADD_BITS = 2;  // WDOG_TRIP_CNT may take two trips in one cycle
  localparam logic [CNT_BITS-1:0] CNT_MAX = '1;

  function automatic logic [REG_ADDR_BITS-1:0] cnt_addr(input int unsigned slot);
    if (slot < NUM_MODULES) begin
      return REG_FRAME_ERR_CNT + REG_ADDR_BITS'(4 * slot);
    end
    if (slot >= CNT_UNCORR) begin
      return REG_UNCORR_CNT + REG_ADDR_BITS'(4 * (slot - CNT_UNCORR));
    end
    if (slot >= CNT_CORR) begin
      return REG_CORR_CNT + REG_ADDR_BITS'(4 * (slot - CNT_CORR));
    end
    case (slot)
      CNT_FC_CODE: return REG_FC_CODE_ERR_CNT;
      CNT_FC_PHASE: return REG_FC_PHASE_ERR_CNT;
      CNT_TRAIN_DROP: return REG_TRAIN_DROP_CNT;
      CNT_VOTER: return REG_VOTER_MISMATCH_CNT;
      default: return REG_WDOG_TRIP_CNT;
    endcase
  endfunction

  // Events registered once (they arrive from across the die), masked until the bank clear is done.
  // Counter events and the other ERR_STATUS bits are single-copy pulses (an upset costs one count);
  // commit results and watchdog trips, which also reach ERR_CODE, are registered triplicated.
  logic [        NUM_CNT-1:0]                   cnt_event_q;
  logic [        NUM_CNT-1:0][CNT_ADD_BITS-1:0] cnt_add;
  logic [ERR_STATUS_BITS-1:0]                   err_set_q;
  logic [ERR_STATUS_BITS-1:0]                   err_set;
  logic                                         own_mismatch;
  logic                                         async_mm;
  logic                                         wdog_last_mm;
  logic                                         any_mismatch;

  logic [        NUM_CNT-1:0][    CNT_BITS-1:0] cnt_q;
  logic [        NUM_CNT-1:0][    CNT_BITS-1:0] cnt_d;
  logic [        NUM_CNT-1:0]                   cnt_hit;
  logic [        NUM_CNT-1:0]                   cnt_clr;
  logic [        NUM_CNT-1:0]                   cnt_mm;
  logic [ERR_STATUS_BITS-1:0]                   err_status_q;
  logic [ERR_STATUS_BITS-1:0]                   err_status_d;
  logic                                         err_status_mm;

  // ---------------------------------------------------------------- voter-mismatch alignment
  // A unit's report arrives MM_LAT_* cycles after the cycle in which its copies differ (flops in
  // its report path). Each joins the delay line at the stage of its latency, so every source
  // reaches the counter MM_ALIGN_LAT cycles after the mismatch and a cycle with mismatches in
  // several units counts once (Interface specification, Registers).
  localparam int unsigned MM_LAT_OWN = 0;  // this unit's registers
  localparam int unsigned MM_LAT_PACK = 0;  // trl_pack: its voters' flags, unregistered
  localparam int unsigned MM_LAT_FC = 1;  // one flop in the unit
  localparam int unsigned MM_LAT_IN = 1;  // one flop
  localparam int unsigned MM_LAT_MAC = 1;  // one flop
  localparam int unsigned MM_LAT_FMT = 1;  // one flop
  localparam int unsigned MM_LAT_CTX = 1;  // one flop
  localparam int unsigned MM_LAT_REGS = 2;  // register file and I2C target: two flops
  localparam int unsigned MM_ALIGN_LAT = MM_LAT_REGS;  // the slowest source

  logic [  MM_ALIGN_LAT:0] mm_at_lat;  // [k]: reports of latency k
  logic [MM_ALIGN_LAT-1:0] mm_delay_q;  // [k]: mismatch cycles k + 1 cycles ago

  assign own_mismatch = (|cnt_mm) || err_status_mm || async_mm || wdog_last_mm;

  always_comb begin
    mm_at_lat              = '0;
    mm_at_lat[MM_LAT_OWN]  = mm_at_lat[MM_LAT_OWN] || own_mismatch;
    mm_at_lat[MM_LAT_PACK] = mm_at_lat[MM_LAT_PACK] || health.mismatch_pack;
    mm_at_lat[MM_LAT_FC]   = mm_at_lat[MM_LAT_FC] || health.mismatch_fc;
    mm_at_lat[MM_LAT_IN]   = mm_at_lat[MM_LAT_IN] || health.mismatch_in;
    mm_at_lat[MM_LAT_MAC]  = mm_at_lat[MM_LAT_MAC] || health.mismatch_mac;
    mm_at_lat[MM_LAT_FMT]  = mm_at_lat[MM_LAT_FMT] || health.mismatch_fmt;
    mm_at_lat[MM_LAT_CTX]  = mm_at_lat[MM_LAT_CTX] || health.mismatch_ctx;
    mm_at_lat[MM_LAT_REGS] = mm_at_lat[MM_LAT_REGS] || health.mismatch_regs;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mm_delay_q <= '0;
    end else begin
      mm_delay_q[0] <= mm_at_lat[0];
      for (int unsigned k = 1; k < MM_ALIGN_LAT; k++) begin
        mm_delay_q[k] <= mm_delay_q[k-1] || mm_at_lat[k];
      end
    end
  end

  assign any_mismatch = mm_delay_q[MM_ALIGN_LAT-1] || mm_at_lat[MM_ALIGN_LAT];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_event_q <= '0;
      err_set_q   <= '0;
    end else begin
      cnt_event_q <= '0;
      err_set_q   <= '0;
      if (health.ctx_ready) begin
        cnt_event_q[NUM_MODULES-1:0]       <= health.frame_err;
        cnt_event_q[CNT_FC_CODE]           <= health.fc_code_err;
        cnt_event_q[CNT_FC_PHASE]          <= health.fc_phase_err;
        cnt_event_q[CNT_TRAIN_DROP]        <= health.train_drop;
        cnt_event_q[CNT_VOTER]             <= any_mismatch;
        cnt_event_q[CNT_CORR+:NUM_BANKS]   <= health.ctx_corr;
        cnt_event_q[CNT_UNCORR+:NUM_BANKS] <= health.ctx_uncorr;

        err_set_q[ERRS_REG]                <= health.reg_err;
        err_set_q[ERRS_FC]                 <= health.fc_code_err || health.fc_phase_err;
        err_set_q[ERRS_FRAME]              <= |health.frame_err;
        err_set_q[ERRS_VOTER]              <= any_mismatch;
        err_set_q[ERRS_UNCORR]             <= |health.ctx_uncorr;
        err_set_q[ERRS_I2C]                <= health.i2c_err;
      end
    end
  end

  // ---------------------------------------------------------------- commit results and watchdog trips
  typedef struct packed {
    logic                    commit_err;
    logic [7:0]              commit_code;
    logic                    trip_ctx;
    logic [WDOG_ID_BITS-1:0] fsm_ctx;
    logic                    trip_fc;
    logic [WDOG_ID_BITS-1:0] fsm_fc;
    logic                    trip_i2c;
  } async_evt_t;

  async_evt_t async_d;
  async_evt_t async_q;

  // Fields are zero without their pulse, so the copies only move on an event.
  always_comb begin
    async_d = '0;
    if (health.ctx_ready) begin
      async_d.commit_err  = health.commit_err;
      async_d.commit_code = health.commit_err ? health.commit_code : ERR_NONE;
      async_d.trip_ctx    = health.wdog_trip_ctx;
      async_d.fsm_ctx     = health.wdog_trip_ctx ? health.wdog_fsm_ctx : '0;
      async_d.trip_fc     = health.wdog_trip_fc;
      async_d.fsm_fc      = health.wdog_trip_fc ? health.wdog_fsm_fc : '0;
      async_d.trip_i2c    = health.wdog_trip_i2c;
    end
  end

  trl_tmr_reg #(
      .WIDTH($bits(async_evt_t))
  ) u_async (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (async_d),
      .q_o       (async_q),
      .mismatch_o(async_mm)
  );

  // One error per cycle to ERR_CODE, which keeps only the first error anyway. Same-cycle priority:
  // the commit result (lower code) before a watchdog trip; the trips of trl_ctx (ids 1, 2) before
  // those of trl_fc (ids 3, 4) for WDOG_LAST. Both trips count in WDOG_TRIP_CNT.
  logic                    wdog_trip;
  logic [WDOG_ID_BITS-1:0] wdog_id;
  logic [WDOG_ID_BITS-1:0] wdog_last;

  // The I2C trip counts and sets WDOG_LAST last in priority; its ERR_CODE (I2C_TIMEOUT) comes from
  // the register file, so it raises no WATCHDOG code here.
  assign wdog_trip = async_q.trip_ctx || async_q.trip_fc || async_q.trip_i2c;
  assign wdog_id = async_q.trip_ctx ? async_q.fsm_ctx : async_q.trip_fc ? async_q.fsm_fc : WDOG_I2C;

  assign health.async_err = async_q.commit_err || async_q.trip_ctx || async_q.trip_fc;
  assign health.async_code = async_q.commit_err ? async_q.commit_code : ERR_WATCHDOG;
  assign health.async_addr = async_q.commit_err ? REG_CTX_CMD : REG_WDOG_LAST;

  // WDOG_LAST: read only, never cleared (the register file refuses writes to it).
  trl_tmr_reg #(
      .WIDTH(WDOG_ID_BITS)
  ) u_wdog_last (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (wdog_trip),
      .d_i       (wdog_id),
      .q_o       (wdog_last),
      .mismatch_o(wdog_last_mm)
  );

  always_comb begin
    for (int unsigned i = 0; i < NUM_CNT; i++) begin
      cnt_add[i] = CNT_ADD_BITS'(cnt_event_q[i]);
    end
    cnt_add[CNT_WDOG_TRIP] = CNT_ADD_BITS'(async_q.trip_ctx) + CNT_ADD_BITS'(async_q.trip_fc)
        + CNT_ADD_BITS'(async_q.trip_i2c);
  end

  always_comb begin
    err_set              = err_set_q;
    err_set[ERRS_COMMIT] = async_q.commit_err;
    err_set[ERRS_WDOG]   = wdog_trip;
  end

  // ---------------------------------------------------------------- counters
  // A clear and an event in the same cycle leave the event's count: the event is not lost.
  for (genvar i = 0; i < NUM_CNT; i++) begin : g_cnt
    assign cnt_hit[i] = health.rd_addr == cnt_addr(i);
    assign cnt_clr[i] = health.clr && cnt_hit[i];

    always_comb begin
      if (cnt_clr[i]) begin
        cnt_d[i] = CNT_BITS'(cnt_add[i]);
      end else if (cnt_q[i] > CNT_MAX - CNT_BITS'(cnt_add[i])) begin
        cnt_d[i] = CNT_MAX;
      end else begin
        cnt_d[i] = cnt_q[i] + CNT_BITS'(cnt_add[i]);
      end
    end

    trl_tmr_reg #(
        .WIDTH(CNT_BITS)
    ) u_cnt (
        .clk_i     (clk_i),
        .rst_ni    (rst_tmr_ni),
        .en_i      (1'b1),
        .d_i       (cnt_d[i]),
        .q_o       (cnt_q[i]),
        .mismatch_o(cnt_mm[i])
    );
  end

  // ---------------------------------------------------------------- ERR_STATUS and alarm
  // Write 1 to clear; a new event in the cycle of the clear keeps its bit.
  assign err_status_d = (err_status_q & ~health.err_status_clr) | err_set;

  trl_tmr_reg #(
      .WIDTH(ERR_STATUS_BITS)
  ) u_err_status (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (err_status_d),
      .q_o       (err_status_q),
      .mismatch_o(err_status_mm)
  );

  assign health.err_status = err_status_q;

  // The port is driven from a flop; it follows ERR_STATUS by one cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alarm_o <= 1'b0;
    end else begin
      alarm_o <= |err_status_q;
    end
  end

  // ---------------------------------------------------------------- register read
  // One-hot select, AND-OR mux (a tree, not a priority chain over the counters).
  logic                             err_status_hit;
  logic                             wdog_last_hit;
  logic [CNT_BITS-1:0][NUM_CNT-1:0] cnt_bit_hit;  // [bit][slot]

  assign err_status_hit = health.rd_addr == REG_ERR_STATUS;
  assign wdog_last_hit  = health.rd_addr == REG_WDOG_LAST;

  always_comb begin
    for (int unsigned b = 0; b < CNT_BITS; b++) begin
      for (int unsigned i = 0; i < NUM_CNT; i++) begin
        cnt_bit_hit[b][i] = cnt_hit[i] && cnt_q[i][b];
      end
    end
    health.rd_data = '0;
    for (int unsigned b = 0; b < CNT_BITS; b++) begin
      health.rd_data[b] = |cnt_bit_hit[b];
    end
    health.rd_data[ERR_STATUS_BITS-1:0] |= err_status_hit ? err_status_q : '0;
    health.rd_data[WDOG_ID_BITS-1:0] |= wdog_last_hit ? wdog_last : '0;
  end

  assign health.rd_hit = (|cnt_hit) || err_status_hit || wdog_last_hit;
endmodule
