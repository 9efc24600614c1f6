// Fast-command decoder and timing: phase lock, phase and crossing counters, bunch counter,
// training window, and the per-crossing event of aligned crossing k, computed in crossing k+1.
module trl_fc
  import trl_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  fc_strobe_i,
    input logic            [7:0] fc_code_i,
          trl_cfg_if.fc          cfg,
          trl_timing_if.fc       timing,
          trl_health_if.fc       health
);
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(CYCLES_PER_XING - 1);

  // Decoded command of one crossing, kept until its event is computed one crossing later.
  typedef struct packed {
    logic bcr;
    logic test;
    logic resync;
    logic link_reset;
  } fc_cmd_t;

  localparam int unsigned CMD_BITS = $bits(fc_cmd_t);
  localparam int unsigned EVT_BITS = $bits(xing_meta_t);

  logic locked_q;
  logic [PHASE_BITS-1:0] phase_q;
  logic [SLOT_BITS-1:0] slot_q;
  fc_cmd_t cmd_q;
  xing_meta_t evt_q;
  logic [TRAIN_LEN_BITS-1:0] train_left_q;  // training crossings still due after the last event

  logic locked_d;
  logic [PHASE_BITS-1:0] phase_d;
  logic phase_wrap;
  logic [SLOT_BITS-1:0] slot_d;
  logic decode_now;
  logic code_known;
  fc_cmd_t cmd_d;
  logic evt_en;
  xing_meta_t evt_d;
  logic [TRAIN_LEN_BITS-1:0] train_left_d;
  logic [BC_BITS:0] bc_inc;

  logic mm_locked;
  logic mm_phase;
  logic mm_slot;
  logic mm_cmd;
  logic mm_evt;
  logic mm_train;

  // ---------------------------------------------------------------- phase lock and counters
  assign phase_wrap = phase_q >= LAST_PHASE;  // also recovers from an out-of-range value
  assign locked_d   = locked_q || fc_strobe_i;
  always_comb begin
    if (!locked_d) begin
      phase_d = '0;
    end else if (phase_wrap) begin
      phase_d = '0;
    end else begin
      phase_d = phase_q + PHASE_BITS'(1);
    end
  end
  assign slot_d = slot_q + SLOT_BITS'(1);

  trl_tmr_reg #(
      .WIDTH(1)
  ) u_locked (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (locked_d),
      .q_o       (locked_q),
      .mismatch_o(mm_locked)
  );

  trl_tmr_reg #(
      .WIDTH(PHASE_BITS)
  ) u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (phase_d),
      .q_o       (phase_q),
      .mismatch_o(mm_phase)
  );

  trl_tmr_reg #(
      .WIDTH(SLOT_BITS)
  ) u_slot (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (locked_q && phase_wrap),
      .d_i       (slot_d),
      .q_o       (slot_q),
      .mismatch_o(mm_slot)
  );

  // ---------------------------------------------------------------- command decode
  // Phase is 0 while unlocked, so the locking strobe is decoded like any phase-0 strobe.
  assign decode_now = fc_strobe_i && (phase_q == '0);
  assign code_known = (fc_code_i == FC_IDLE) || (fc_code_i == FC_BCR) || (fc_code_i == FC_RESYNC)
      || (fc_code_i == FC_TEST) || (fc_code_i == FC_LINK_RESET);

  always_comb begin
    cmd_d            = '0;  // no strobe on phase 0 means IDLE
    cmd_d.bcr        = decode_now && (fc_code_i == FC_BCR);
    cmd_d.test       = decode_now && (fc_code_i == FC_TEST);
    cmd_d.resync     = decode_now && (fc_code_i == FC_RESYNC);
    cmd_d.link_reset = decode_now && (fc_code_i == FC_LINK_RESET);
  end

  trl_tmr_reg #(
      .WIDTH(CMD_BITS)
  ) u_cmd (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (phase_q == '0),
      .d_i       (cmd_d),
      .q_o       (cmd_q),
      .mismatch_o(mm_cmd)
  );

  // ---------------------------------------------------------------- event of aligned crossing k
  // Computed on (k+1, 0) from the command of crossing k and the configuration in force then,
  // held from (k+1, 1) to (k+2, 0).
  assign evt_en = locked_q && (phase_q == '0);
  assign bc_inc = {1'b0, evt_q.bc} + (BC_BITS + 1)'(1);

  always_comb begin
    evt_d                  = '0;
    evt_d.valid            = 1'b1;
    evt_d.test             = cmd_q.test;
    evt_d.resync           = cmd_q.resync;
    evt_d.report_corrected = 1'b0;  // filled from CTRL by trl_in

    if (cmd_q.bcr) begin
      evt_d.bc = cfg.bcr_value;
    end else if (!evt_q.valid) begin
      evt_d.bc = '0;  // crossing 0
    end else if (bc_inc >= {1'b0, cfg.orbit_len}) begin
      evt_d.bc = '0;
    end else begin
      evt_d.bc = bc_inc[BC_BITS-1:0];
    end

    // The window length is taken at the LINK_RESET; a LINK_RESET restarts it.
    if (cmd_q.link_reset) begin
      evt_d.train  = cfg.train_len != '0;
      train_left_d = (cfg.train_len != '0) ? cfg.train_len - TRAIN_LEN_BITS'(1) : '0;
    end else begin
      evt_d.train  = train_left_q != '0;
      train_left_d = (train_left_q != '0) ? train_left_q - TRAIN_LEN_BITS'(1) : '0;
    end
  end

  trl_tmr_reg #(
      .WIDTH(EVT_BITS)
  ) u_evt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (evt_en),
      .d_i       (evt_d),
      .q_o       (evt_q),
      .mismatch_o(mm_evt)
  );

  trl_tmr_reg #(
      .WIDTH(TRAIN_LEN_BITS)
  ) u_train_left (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (evt_en),
      .d_i       (train_left_d),
      .q_o       (train_left_q),
      .mismatch_o(mm_train)
  );

  // ---------------------------------------------------------------- outputs
  // The locking cycle is (0, 0) for every unit: locked includes the strobe that locks.
  assign timing.locked     = locked_d;
  assign timing.phase      = phase_q;
  assign timing.xing_start = locked_d && (phase_q == '0);
  assign timing.xing_slot  = slot_q;
  assign timing.evt        = evt_q;

  // Event pulses and the mismatch flag are registered; an upset here costs one count at most.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      health.fc_code_err  <= 1'b0;
      health.fc_phase_err <= 1'b0;
      health.mismatch_fc  <= 1'b0;
    end else begin
      health.fc_code_err  <= decode_now && !code_known;
      health.fc_phase_err <= fc_strobe_i && locked_q && (phase_q != '0);
      health.mismatch_fc  <= mm_locked || mm_phase || mm_slot || mm_cmd || mm_evt || mm_train;
    end
  end

`ifndef SYNTHESIS
  // Once locked the phase counts 0..9 and the lock holds.
  a_phase_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) locked_q |-> phase_q <= LAST_PHASE);
  a_phase_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locked_q && (phase_q != LAST_PHASE) |=> phase_q == $past(
      phase_q
  ) + PHASE_BITS'(1));
  a_phase_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      locked_q && (phase_q == LAST_PHASE) |=> phase_q == '0);
  a_lock_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) locked_q |=> locked_q);
  a_unlocked_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !locked_q |-> phase_q == '0);
`endif
endmodule
