`timescale 1ns / 1ps
// Trelleborg-AE top-level testbench: input, fast-command and I2C BFMs, register-bus backdoor and
// monitor, lane monitor and a scoreboard against the C reference model. +TEST=name +SEED=n.
module tb_top;
  import trl_pkg::*;

  localparam int MAX_MISMATCHES = 4;
  localparam int RSP_TIMEOUT = 4;  // writes and configuration reads
  localparam int RSP_TIMEOUT_CTX = REG_RSP_MAX;  // reads of context registers and windows
  localparam int READ_CARE_DELAY = 13;  // cycles after a read before its model compare
  localparam int SETTLE_MAX_CYCLES = 400;  // a write held longer by the settle rule fails
  localparam int STATE_PHASE = 5;  // module-state backdoor writes land on this phase
  localparam int PHASE_OPEN_CYCLES = 4;  // lane_data_o open on a restart's cycle and the 3 after
  // An I2C write that needs the settle rule is placed on phases 2..7: the model's open cycles
  // are phase 0 of a step's crossing (Context store operations, Commit timing).
  localparam int I2C_REQ_PHASE_LO = 3;  // planned request phases, one cycle of margin each side
  localparam int I2C_REQ_PHASE_HI = 6;
  localparam int I2C_REQ_LAT_GUESS = 130;  // pin-to-bus cycles until the first write is seen
  localparam int I2C_EVENT_SLACK = 64;  // pin condition to the target's report: sync, filter

  `include "tb_dpi.svh"
  `include "tb_gen.svh"

  // ---------------------------------------------------------------- DUT
  logic                                  clk;
  logic                                  rst_n = 1'b0;
  logic [NUM_MODULES-1:0]                in_valid = '0;
  logic [NUM_MODULES-1:0][BEAT_BITS-1:0] in_data = '0;
  logic                                  fc_strobe = 1'b0;
  logic [            7:0]                fc_code = '0;
  logic [  NUM_LANES-1:0][LANE_BITS-1:0] lane_data;
  logic                                  lane_sof;
  logic                                  i2c_sda_oe;
  logic                                  i2c_scl;
  logic                                  i2c_sda;
  logic                                  i2c_hold = 1'b0;
  logic                                  i2c_at_hold;
  logic [            6:0]                i2c_addr = 7'h52;  // strap, drawn per seed
  logic                                  alarm;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;  // 400 MHz

  trl_top dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (in_valid),
      .in_data_i   (in_data),
      .fc_strobe_i (fc_strobe),
      .fc_code_i   (fc_code),
      .lane_data_o (lane_data),
      .lane_sof_o  (lane_sof),
      .i2c_scl_i   (i2c_scl),
      .i2c_sda_i   (i2c_sda),
      .i2c_sda_oe_o(i2c_sda_oe),
      .i2c_addr_i  (i2c_addr),
      .alarm_o     (alarm)
  );

  // Fast-mode Plus controller on the pins; SDA is the wired AND of both sides.
  tb_i2c_ctrl u_i2c_ctrl (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .sda_oe_i (i2c_sda_oe),
      .hold_i   (i2c_hold),
      .scl_o    (i2c_scl),
      .sda_o    (i2c_sda),
      .at_hold_o(i2c_at_hold)
  );

  // ---------------------------------------------------------------- run state
  string           test_name = "smoke";
  int unsigned     seed = 1;
  /* verilator lint_off UNUSEDSIGNAL */  // read through inout arguments only
  longint unsigned rng;  // traffic stream
  /* verilator lint_on UNUSEDSIGNAL */
  longint          max_cycles = 2_000_000;
  int              errors = 0;
  int              max_errors = 0;  // +MAX_ERRORS=n: stop at the nth error (mutation runs), 0 never
  int              frame_mismatches = 0;
  int              frames_checked = 0;
  bit              finishing = 0;
  bit              trace_reg = 0;
  int              show_frames = 0;  // print the first frames decoded
  int              inject_at = -1;  // corrupt the frame of this aligned crossing
  int              run_len = 1500;  // crossings of the random and config tests
  int              max_mismatches = MAX_MISMATCHES;
  int              out_open = 0;  // monitor cycles whose outputs the spec leaves open (phase restart)
  bit              phase_unlocked = 0;  // unlocked by a phase restart: configuration kept
  int              frame_open[int];  // aligned crossing -> 1 if training: frames the spec leaves open

  // Crossing counters of the cycle being driven; valid once locked.
  bit              locked = 0;
  int              xing;
  int              phase;
  longint          cycle;
  bit              lock_req = 0;
  int              lock_code = int'(FC_IDLE);

  // ---------------------------------------------------------------- input BFM
  typedef enum int {
    TR_ZERO,
    TR_SHOWER,
    TR_OCC,
    TR_SAT,
    TR_RANDOM,
    TR_MIX
  } traffic_e;

  traffic_e tr_mode[NUM_MODULES];
  real tr_occ[NUM_MODULES];
  real tr_miss[NUM_MODULES];  // chance that an arrival misses beats
  bit impulse_at[int];  // key 16 * crossing + module: saturated arrival
  int cur_codes[NUM_MODULES][NUM_CELLS];
  logic [NUM_BEATS-1:0] cur_valid[NUM_MODULES];
  int miss_count[NUM_MODULES];  // arrivals with a missing beat since the last clear

  // ---------------------------------------------------------------- fast-command BFM
  int fc_sched[int];  // crossing -> code, -1 no strobe
  int fc_off_sched[int];  // crossing -> phase of an extra off-phase strobe
  int fc_off_code[int];  // crossing -> code of that strobe, else a random byte
  int fc_noise_sched[int];  // crossing -> phase of a strobe with a code outside the table
  real fc_p_none = 0.0;
  real fc_p_cmd = 0.0;
  real fc_p_invalid = 0.0;
  real fc_p_offphase = 0.0;
  real fc_p_link_reset = 0.15;  // share of LINK_RESET among random commands
  bit fc_no_bcr = 0;  // random commands without BCR, so BC follows ORBIT_LEN from each lock
  int fc_off_cur = -1;
  int fc_off_code_cur = -1;
  int fc_noise_cur = -1;
  int fc_unlocked_noise = 0;  // noise strobes on the next unlocked cycles (only a code of the table locks)
  bit fc_off_all = 0;  // strobe on every phase 1..9 (counter saturation)
  int n_fc_invalid = 0;
  int fc_class_at[int];  // crossing -> class of its command (cover), 0 none or IDLE
  int n_fc_offphase = 0;
  // Restart by four off-phase strobes on one phase, as the model gives it (Fast commands)
  bit relock_allowed = 0;  // the test plans such runs; otherwise one fails the test
  int relock_trip_xing = -1;  // cycle the model restarts the block on, -1 none
  int relock_trip_phase = 0;
  int relock_last_xing = -1;  // the last trip's cycle, in the count it ended
  int relock_last_phase = 0;
  int n_relock_trips = 0;

  // ---------------------------------------------------------------- module state backdoor
  logic [NUM_MODULES-1:0] st_quar = '1;
  logic [NUM_MODULES-1:0] st_sel = '0;
  logic [NUM_MODULES-1:0] sched_quar[int];
  logic [NUM_MODULES-1:0] sched_sel[int];
  int align_delay[NUM_MODULES];
  int commit_target = -1;  // module named by the commit-target backdoor, -1 none
  bit mod_state_by_model = 0;  // module state also set by commands: MOD_STATE from the model only
  longint state_write_cycle = -1;  // cycle whose edge loaded the module-state backdoor values

  // ---------------------------------------------------------------- context tests
  int unsigned bank_img[NUM_BANKS][CTX_IMAGE_WORDS];  // image of the last backdoor load per bank

  // ---------------------------------------------------------------- register bus backdoor
  // Members are read through handles, which the unused-signal check does not follow.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class reg_op;
    bit          write;
    int          addr;
    int unsigned data;
    int          at_xing      = -1;  // -1: as soon as the bus is free
    int          at_phase     = 0;
    bit          busy_ok      = 0;  // may be the second write of a crossing
    bit          no_check     = 0;  // read data the model cannot know (upsets): test checks it
    bit          backdoor     = 1;  // through the bus backdoor, else through the I2C pins
    bit          chain        = 0;  // continues the previous op's I2C transfer (auto-increment)
    bit          req_seen     = 0;
    int          expect_code  = -1;  // code the specification gives, -1 not checked
    bit          done         = 0;
    bit          dropped      = 0;
    int          req_xing;
    int          req_phase;
    longint      req_cycle;
    int          settle_waits = 0;  // cycles held back while the model called the write unsettled
    int          model_err;
    int unsigned model_rdata;
    bit          rsp_ok;
    int          rsp_err;
    int unsigned rsp_rdata;
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  reg_op        reg_q                                                                  [$];
  reg_op        read_cmp_q                                                             [$];
  int           n_read_masked = 0;  // reads compared on part of their bits (open windows)
  int           n_settle_waits = 0;
  reg_op        reg_cur = null;
  int           reg_wait = 0;
  int           next_write_xing = 0;  // first crossing a new write may be requested in
  bit           reg_unlocked = 0;  // a test's access while unlocked after a restart (relock_cmd)
  bit           write_commit_xing[int];  // crossings that end with the commit of a write
  logic         bd_req_valid = 1'b0;
  logic         bd_req_write = 1'b0;
  logic  [15:0] bd_req_addr = '0;
  logic  [31:0] bd_req_wdata = '0;

  // Register path. The backdoor forces the request side of reg_bus only while a backdoor access
  // may be in flight; otherwise the I2C bus engine drives it and the monitor reports it.
  typedef enum int {
    PATH_BACKDOOR,
    PATH_I2C
  } reg_path_e;
  reg_path_e reg_path = PATH_BACKDOOR;  // route of untimed accesses; timed ones use the backdoor
  bit        bd_force = 1;

`ifndef TB_TOP_NETLIST  // the whole top is its netlist (dv/gls): no backdoor
  // Processes that never wait: forced from a waiting one, the bus and the logic it feeds would be
  // evaluated at every resumption of any process (Sign-off figures, CI time).
  task automatic bd_force_apply();
    if (bd_force) begin
      force dut.u_i2c.reg_bus.req_valid = bd_req_valid;
      force dut.u_i2c.reg_bus.req_write = bd_req_write;
      force dut.u_i2c.reg_bus.req_addr = bd_req_addr;
      force dut.u_i2c.reg_bus.req_wdata = bd_req_wdata;
    end else begin
      release dut.u_i2c.reg_bus.req_valid;
      release dut.u_i2c.reg_bus.req_write;
      release dut.u_i2c.reg_bus.req_addr;
      release dut.u_i2c.reg_bus.req_wdata;
    end
  endtask

  initial bd_force_apply();
  always @(bd_force) bd_force_apply();
`endif

  // I2C path: ops handed to the worker, the bus requests it expects, the monitor's open request.
  reg_op  i2c_q       [$];
  reg_op  i2c_expect_q[$];
  reg_op  mon_cur = null;
  int     mon_wait = 0;
  bit     i2c_busy = 0;  // a transfer on the pins (worker or a test's own)
  bit     i2c_at_hold_q = 0;
  longint i2c_rise_cycle = -1;  // cycle the held SCL rose in (last bit of a word)
  int     i2c_req_lat = -1;  // cycles from that rise to the write request, as measured
  int     i2c_req_lat_min = 0;
  int     i2c_req_lat_max = 0;
  int     n_i2c_words = 0;
  int     n_i2c_held = 0;  // writes placed by holding SCL
  int     n_i2c_placed = 0;  // netlist build: writes given to the model from the pins
  int     n_latent_frames = 0;  // netlist build: frames compared whose model packets carry latents
  int     i2c_conds_seen = 0;  // the controller's STOP / repeated START count, as last polled
  int     i2c_cond_xing = 0;  // cycle of the newest STOP or repeated START on the pins
  int     i2c_cond_phase = 0;

  // ---------------------------------------------------------------- context backdoor
  logic [CODEWORD_BITS-1:0] bd_image      [CTX_IMAGE_WORDS];
  int                       bd_bank = 0;
  logic [              7:0] bd_word = '0;
  logic [CODEWORD_BITS-1:0] bd_mask = '0;
  bit                       bd_flip = 0;
  int                       bd_req_id = 0;

`ifndef TB_TOP_NETLIST
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_bd
    always @(bd_req_id) begin
      if (bd_bank == b) begin
        if (bd_flip) begin
          dut.u_ctx.g_bank[b].u_bank.mem_q[bd_word] <= dut.u_ctx.g_bank[b].u_bank.mem_q[bd_word] ^
              bd_mask;
        end else begin
          for (int i = 0; i < CTX_IMAGE_WORDS; i++) begin
            dut.u_ctx.g_bank[b].u_bank.mem_q[i] <= bd_image[i];
          end
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------- upset backdoor
  // One bit of one copy of a trl_tmr_reg (Test access); the bit index wraps at the register width.
`define TB_FLIP(reg_path, copy, bit_idx) \
    reg_path.copy_q[copy][(bit_idx) % $bits(reg_path.copy_q[0])] <= \
        ~reg_path.copy_q[copy][(bit_idx) % $bits(reg_path.copy_q[0])]
// Bit dst_bit of one copy set to the inverse of its bit src_bit (the reset garbage).
`define TB_INVERT(reg_path, copy, dst_bit, src_bit) \
    reg_path.copy_q[copy][(dst_bit) % $bits(reg_path.copy_q[0])] <= \
        ~reg_path.copy_q[copy][(src_bit) % $bits(reg_path.copy_q[0])]

  // CAL cells reached by the upset test; a generate index must be a constant, so one case each.
  localparam int UPSET_CAL_CELLS = 4;  // cells 0, 17, 30, 47
  int upset_cal_module = 0;
  int upset_cal_pick = 0;  // 0..UPSET_CAL_CELLS-1
  int upset_cal_copy = 0;
  int upset_cal_bit = 0;
  int upset_cal_id = 0;

`ifndef TB_TOP_NETLIST
  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_cal_upset
    always @(upset_cal_id) begin
      if (upset_cal_module == m) begin
        case (upset_cal_pick)
          0: `TB_FLIP(dut.u_i2c.u_regfile.g_module[m].g_cell[0].u_cal.u_reg, upset_cal_copy,
                      upset_cal_bit);
          1: `TB_FLIP(dut.u_i2c.u_regfile.g_module[m].g_cell[17].u_cal.u_reg, upset_cal_copy,
                      upset_cal_bit);
          2: `TB_FLIP(dut.u_i2c.u_regfile.g_module[m].g_cell[30].u_cal.u_reg, upset_cal_copy,
                      upset_cal_bit);
          default: `TB_FLIP(dut.u_i2c.u_regfile.g_module[m].g_cell[47].u_cal.u_reg,
                            upset_cal_copy, upset_cal_bit);
        endcase
      end
    end
  end
`endif

  // ---------------------------------------------------------------- monitor and measurements
  logic [LANE_BITS-1:0] seen_words       [ LINK_WORDS];
  int                   dec_hdr          [NUM_MODULES];
  int                   dec_pres         [NUM_MODULES];
  int                   dec_len          [NUM_MODULES];
  int                   dec_lat          [NUM_MODULES] [NUM_LATENTS];
  int                   n_train_seen = 0;
  int                   bc_seen          [int];

  typedef enum int {
    MEAS_NONE,
    MEAS_FAIR,
    MEAS_ACC,
    MEAS_LAT,
    MEAS_WIDE
  } meas_e;
  meas_e  meas = MEAS_NONE;

  // fairness
  int     fair_start = 0;
  int     fair_len = 0;
  longint fair_bits           [NUM_MODULES];
  bit     fair_always_trunc   [NUM_MODULES];
  int     fair_violations = 0;
  int     fair_frames = 0;
  // accuracy
  longint acc_total = 0;
  longint acc_miss = 0;
  // latency: pending impulses per module as arrival crossings
  int     lat_pending         [NUM_MODULES] [$];
  int     lat_min = 1000;
  int     lat_max = -1000;
  int     lat_count = 0;
  int     lat_bad = 0;
  int     lat_by_delay_min    [         16];
  int     lat_by_delay_max    [         16];
  int     lat_by_delay_n      [         16];

  // latent range: every latent of the packets sent, from the model; quarters of 0..63
  longint wide_total = 0;
  longint wide_hist           [          4];

  // ================================================================ helpers
  function automatic void fail(input string msg);
    errors++;
    $display("ERROR test=%s seed=%0d crossing=%0d phase=%0d: %s", test_name, seed, xing, phase,
             msg);
    if (max_errors > 0 && errors >= max_errors) begin
      $display("RESULT FAIL test=%s seed=%0d errors=%0d frames=%0d (stopped after %0d errors)",
               test_name, seed, errors, frames_checked, errors);
      $finish;
    end
  endfunction

  // Cover class of a strobed code: 0 IDLE, 1 BCR, 2 RESYNC, 3 TEST, 4 LINK_RESET, 5 invalid.
  function automatic int fc_class(input int code);
    case (code)
      int'(FC_IDLE): return 0;
      int'(FC_BCR): return 1;
      int'(FC_RESYNC): return 2;
      int'(FC_TEST): return 3;
      int'(FC_LINK_RESET): return 4;
      default: return 5;
    endcase
  endfunction

  function automatic bit fc_code_valid(input int code);
    return code == int'(FC_IDLE) || code == int'(FC_BCR) || code == int'(FC_RESYNC) ||
        code == int'(FC_TEST) || code == int'(FC_LINK_RESET);
  endfunction

  // Bits [pos, pos + width) of a frame, first bit as MSB (Lane frame).
  function automatic int frame_bits(input logic [LANE_BITS-1:0] w[LINK_WORDS], input int pos,
                                    input int width);
    int v;
    int bitpos;
    v = 0;
    for (int k = 0; k < width; k++) begin
      bitpos = pos + k;
      v = (v << 1) | int'(w[bitpos/16][15-(bitpos%16)]);
    end
    return v;
  endfunction

  // Walk the packets of a frame (module order, Q packets header only) into dec_*.
  function automatic void decode_frame(input logic [LANE_BITS-1:0] w[LINK_WORDS]);
    int pos;
    pos = 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      dec_hdr[m]  = -1;
      dec_pres[m] = 0;
      dec_len[m]  = 0;
      for (int n = 0; n < NUM_LATENTS; n++) dec_lat[m][n] = -1;
      if (pos + int'(BASE_PKT_BITS) > int'(LINK_BITS) && pos + int'(HDR_BITS) > int'(LINK_BITS))
        continue;
      dec_hdr[m] = frame_bits(w, pos, HDR_BITS);
      if (dec_hdr[m][1]) begin
        dec_len[m] = HDR_BITS;
        pos += HDR_BITS;
        continue;
      end
      if (pos + int'(BASE_PKT_BITS) > int'(LINK_BITS)) begin
        dec_len[m] = -1;
        pos = LINK_BITS;
        continue;
      end
      dec_pres[m] = frame_bits(w, pos + HDR_BITS, MAP_BITS);
      pos += BASE_PKT_BITS;
      for (int n = 0; n < NUM_LATENTS; n++) begin
        if (dec_pres[m][n] && pos + int'(LATENT_BITS) <= int'(LINK_BITS)) begin
          dec_lat[m][n] = frame_bits(w, pos, LATENT_BITS);
          pos += LATENT_BITS;
        end
      end
      dec_len[m] = BASE_PKT_BITS + LATENT_BITS * $countones(dec_pres[m]);
    end
  endfunction

  function automatic string packet_str(input int m);
    string s;
    if (dec_hdr[m] < 0) return $sformatf("m%0d: beyond the frame", m);
    s = $sformatf(
        "m%0d: hdr %04h [module %0d bc %0d T%0d Q%0d C%0d]",
        m,
        dec_hdr[m],
        dec_hdr[m] >> 12,
        (dec_hdr[m] >> 3) & 511,
        (dec_hdr[m] >> 2) & 1,
        (dec_hdr[m] >> 1) & 1,
        dec_hdr[m] & 1
    );
    if (!dec_hdr[m][1]) begin
      s = {s, $sformatf(" presence %03h latents", dec_pres[m])};
      for (int n = 0; n < NUM_LATENTS; n++)
      if (dec_pres[m][n]) s = {s, $sformatf(" %0d:%0d", n, dec_lat[m][n])};
    end
    return {s, $sformatf(" len %0d", dec_len[m])};
  endfunction

  function automatic void report_mismatch(
      input int t, input logic [LANE_BITS-1:0] exp_w[LINK_WORDS], input int train);
    string exp_s[NUM_MODULES];
    int    shown;
    $display("MISMATCH test=%s seed=%0d frame sent in crossing %0d, aligned crossing %0d%s",
             test_name, seed, t + LATENCY_XINGS, t,
             (train != 0) ? " (training frame expected)" : "");
    decode_frame(exp_w);
    for (int m = 0; m < NUM_MODULES; m++) exp_s[m] = packet_str(m);
    decode_frame(seen_words);
    shown = 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (exp_s[m] != packet_str(m)) begin
        $display("  expected %s", exp_s[m]);
        $display("  seen     %s", packet_str(m));
        shown++;
      end
    end
    for (int w = 0; w < int'(LINK_WORDS); w++) begin
      if (exp_w[w] != seen_words[w]) begin
        $display("  word %0d (lane %0d phase %0d): expected %04h seen %04h", w, w % NUM_LANES,
                 w / NUM_LANES, exp_w[w], seen_words[w]);
      end
    end
    if (shown == 0) $display("  packets agree; difference in the zero fill");
  endfunction

  // ================================================================ monitor and scoreboard
  function automatic void measure_frame(input int t);
    int len[NUM_MODULES];
    int ovl[NUM_MODULES];
    int granted[NUM_MODULES];
    int lat[NUM_LATENTS];
    real reals[NUM_LATENTS];
    int arrival;
    int aligned;
    int sent;
    decode_frame(seen_words);
    if (dec_hdr[0] >= 0) bc_seen[t] = (dec_hdr[0] >> 3) & 511;
    case (meas)
      MEAS_FAIR: begin
        if (t >= fair_start && t < fair_start + fair_len) begin
          trl_model_grants(t, len, ovl, granted);
          fair_frames++;
          for (int m = 0; m < NUM_MODULES; m++) begin
            fair_bits[m] += 6 * granted[m];
            if (!dec_hdr[m][2]) fair_always_trunc[m] = 0;
            if (ovl[m] == 0 && (dec_hdr[m][2] || dec_len[m] != len[m])) begin
              fair_violations++;
              fail($sformatf(
                   "module %0d within its guarantee (L %0d) truncated, aligned %0d", m, len[m], t));
            end
          end
        end
      end
      MEAS_ACC: begin
        for (int m = 0; m < NUM_MODULES; m++) begin
          if (dec_hdr[m] < 0 || dec_hdr[m][1]) continue;
          trl_model_latents(t, m, lat, reals);
          for (int n = 0; n < NUM_LATENTS; n++) begin
            acc_total++;
            if (real'(lat[n]) - reals[n] > 1.0 || reals[n] - real'(lat[n]) > 1.0) begin
              acc_miss++;
              $display("ACCURACY MISS aligned %0d module %0d latent %0d: hardware %0d double %f",
                       t, m, n, lat[n], reals[n]);
            end
          end
        end
      end
      MEAS_LAT: begin
        sent = t + LATENCY_XINGS;
        for (int m = 0; m < NUM_MODULES; m++) begin
          if (lat_pending[m].size() == 0) continue;
          arrival = lat_pending[m][0];
          aligned = arrival + align_delay[m];
          if (sent > arrival && dec_hdr[m] >= 0 && !dec_hdr[m][1] && dec_pres[m] != 0) begin
            void'(lat_pending[m].pop_front());
            lat_count++;
            lat_min = (sent - aligned < lat_min) ? sent - aligned : lat_min;
            lat_max = (sent - aligned > lat_max) ? sent - aligned : lat_max;
            if (lat_by_delay_n[align_delay[m]] == 0 || sent - aligned < lat_by_delay_min[align_delay[m]])
              lat_by_delay_min[align_delay[m]] = sent - aligned;
            if (lat_by_delay_n[align_delay[m]] == 0 || sent - aligned > lat_by_delay_max[align_delay[m]])
              lat_by_delay_max[align_delay[m]] = sent - aligned;
            lat_by_delay_n[align_delay[m]]++;
            if (sent - aligned != LATENCY_XINGS) begin
              lat_bad++;
              fail($sformatf(
                   "module %0d delay %0d: impulse arrived %0d seen in crossing %0d, latency %0d",
                   m,
                   align_delay[m],
                   arrival,
                   sent,
                   sent - aligned
                   ));
            end
          end else if (sent > aligned + LATENCY_XINGS + 8) begin
            void'(lat_pending[m].pop_front());
            lat_bad++;
            fail($sformatf(
                 "module %0d delay %0d: impulse of crossing %0d never seen",
                 m,
                 align_delay[m],
                 arrival
                 ));
          end
        end
      end
      MEAS_WIDE: begin
        for (int m = 0; m < NUM_MODULES; m++) begin
          if (dec_hdr[m] < 0 || dec_hdr[m][1]) continue;
          trl_model_latents(t, m, lat, reals);
          for (int n = 0; n < NUM_LATENTS; n++) begin
            wide_total++;
            wide_hist[lat[n]/16]++;
          end
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void check_frame(input int t);
    int unsigned                 exp_raw   [LINK_WORDS];
    logic        [LANE_BITS-1:0] exp_w     [LINK_WORDS];
    int                          train;
    bit                          bad;
    bit                          all_train;
    train = trl_model_frame(t, exp_raw);
    if (t == inject_at) seen_words[0] ^= 16'h0100;  // self-check of the scoreboard
    if (frames_checked < show_frames) begin
      decode_frame(seen_words);
      $display("FRAME aligned %0d%s", t, (train != 0) ? " training" : "");
      for (int m = 0; m < NUM_MODULES; m++) $display("  %s", packet_str(m));
    end
    bad = 0;
    all_train = 1;
    for (int w = 0; w < int'(LINK_WORDS); w++) begin
      exp_w[w] = exp_raw[w][LANE_BITS-1:0];
      if (exp_w[w] != seen_words[w]) bad = 1;
      if (seen_words[w] != TRAIN_WORD) all_train = 0;
    end
    if (frame_open.exists(t)) begin  // not compared (forced watchdog tests)
      frame_open[t] = int'(all_train);
      return;
    end
    frames_checked++;
    if (all_train) n_train_seen++;
    if (bad) begin
      frame_mismatches++;
      errors++;
      report_mismatch(t, exp_w, train);
      if (frame_mismatches >= max_mismatches && !finishing) begin
        $display(
            "RESULT FAIL test=%s seed=%0d errors=%0d frames=%0d (stopped after %0d mismatches)",
            test_name, seed, errors, frames_checked, frame_mismatches);
        $finish;
      end
    end
    if (!all_train) measure_frame(t);
    ctx_frame_hook(t, train);
`ifdef TB_TOP_NETLIST
    decode_frame(exp_w);  // last here, as it overwrites dec_*: does the model's frame carry latents?
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (dec_hdr[m] >= 0 && !dec_hdr[m][1] && dec_pres[m] != 0) begin
        n_latent_frames++;
        break;
      end
    end
`endif
  endfunction

  function automatic void monitor_cycle();
    cover_regs_cycle();  // in tb_cover_regs.svh
    if (!u_i2c_ctrl.busy && i2c_sda_oe !== 1'b0) fail("i2c_sda_oe_o is 1 outside a transfer");
    if (out_open > 0) begin
      out_open--;
      return;
    end
    if (!locked || xing < int'(LATENCY_XINGS)) begin
      if (lane_sof !== 1'b0 || lane_data !== '0) begin
        fail($sformatf(
             "output before the first frame (locked %0d): sof %b data %h",
             locked,
             lane_sof,
             lane_data
             ));
      end
      return;
    end
    if (lane_sof !== (phase == 0))
      fail($sformatf("lane_sof_o is %b on phase %0d", lane_sof, phase));
    for (int l = 0; l < int'(NUM_LANES); l++) seen_words[phase*NUM_LANES+l] = lane_data[l];
    if (phase == CYCLES_PER_XING - 1) check_frame(xing - LATENCY_XINGS);
  endfunction

  // ================================================================ drivers
  function automatic void gen_arrival(input int m);
    int                       codes[NUM_CELLS];
    traffic_e                 mode;
    int                       pick;
    logic     [NUM_BEATS-1:0] mask;
    mode = tr_mode[m];
    if (impulse_at.exists(16 * xing + m)) begin
      mode = TR_SAT;
      impulse_at.delete(16 * xing + m);
    end
    if (mode == TR_MIX) begin
      pick = lcg_range(rng, 0, 99);
      mode = (pick < 50) ? TR_SHOWER : (pick < 75) ? TR_OCC : (pick < 80) ? TR_SAT :
          (pick < 90) ? TR_ZERO : TR_RANDOM;
    end
    case (mode)
      TR_SHOWER: gen_shower(rng, codes);
      TR_OCC:    gen_occupancy(rng, (tr_mode[m] == TR_MIX) ? lcg_real(rng) : tr_occ[m], codes);
      TR_SAT:    gen_saturated(rng, codes);
      TR_RANDOM: gen_random_codes(rng, codes);
      default:   for (int c = 0; c < NUM_CELLS; c++) codes[c] = 0;
    endcase
    mask = '1;
    if (lcg_real(rng) < tr_miss[m]) begin
      if (lcg_range(rng, 0, 4) == 0) mask = '0;
      else begin
        for (int b = 0; b < NUM_BEATS; b++) if (lcg_range(rng, 0, 3) == 0) mask[b] = 1'b0;
        mask[lcg_range(rng, 0, NUM_BEATS-1)] = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CELLS; c++) cur_codes[m][c] = codes[c];
    cur_valid[m] = mask;
    if (mask != '1) miss_count[m]++;
    trl_model_input(xing, m, codes, int'(mask));
  endfunction

  function automatic int noise_code();
    int code;
    do code = lcg_range(rng, 0, 255); while (fc_code_valid(code));
    return code;
  endfunction

  function automatic int random_fc_code();
    real r;
    int  pick;
    r = lcg_real(rng);
    if (r < fc_p_none) return -1;
    r -= fc_p_none;
    if (r < fc_p_invalid) begin
      do pick = lcg_range(rng, 0, 255); while (fc_code_valid(pick));
      return pick;
    end
    r -= fc_p_invalid;
    if (r < fc_p_cmd) begin
      if (lcg_real(rng) < fc_p_link_reset) return int'(FC_LINK_RESET);
      pick = lcg_range(rng, 0, 2);
      if (fc_no_bcr && pick == 0) pick = 1;
      return (pick == 0) ? int'(FC_BCR) : (pick == 1) ? int'(FC_RESYNC) : int'(FC_TEST);
    end
    return int'(FC_IDLE);
  endfunction

  function automatic void plan_xing();
    int code;
    if (xing == 0) code = lock_code;
    else if (fc_sched.exists(xing)) begin
      code = fc_sched[xing];
      fc_sched.delete(xing);
    end else code = random_fc_code();
    fc_strobe = (code >= 0);
    fc_code   = (code >= 0) ? 8'(code) : 8'(lcg_next(rng));
    if (code >= 0) begin
      trl_model_fc(xing, code);
      relock_check();
      fc_class_at[xing] = fc_class(code);
      if (!fc_code_valid(code)) n_fc_invalid++;
    end
    fc_off_cur = -1;
    fc_off_code_cur = -1;
    fc_noise_cur = -1;
    if (fc_off_sched.exists(xing)) begin
      fc_off_cur = fc_off_sched[xing];
      fc_off_sched.delete(xing);
    end else if (lcg_real(rng) < fc_p_offphase) fc_off_cur = lcg_range(rng, 1, 9);
    if (fc_off_code.exists(xing)) begin
      fc_off_code_cur = fc_off_code[xing];
      fc_off_code.delete(xing);
    end
    if (fc_noise_sched.exists(xing)) begin
      fc_noise_cur = fc_noise_sched[xing];
      fc_noise_sched.delete(xing);
    end
    for (int m = 0; m < NUM_MODULES; m++) gen_arrival(m);
  endfunction

  // After a strobe: a restart the model now has due (four off-phase strobes on one phase).
  function automatic void relock_check();
    int x;
    int p;
    if (relock_trip_xing >= 0 || trl_model_restart_due(x, p) == 0) return;
    if (!relock_allowed) begin  // the test would wait for register answers while unlocked
      fail($sformatf("four off-phase strobes in a row on phase %0d: a restart on (%0d, %0d) the test does not plan",
                     phase, x, p));
      $display("RESULT FAIL test=%s seed=%0d errors=%0d frames=%0d (unplanned restart)", test_name,
               seed, errors, frames_checked);
      $finish;
    end
    relock_trip_xing  = x;
    relock_trip_phase = p;
  endfunction

  // The trip cycle just driven: unlocked from the next cycle, the crossing plans dropped.
  function automatic void relock_unlock();
    relock_last_xing = xing;
    relock_last_phase = phase;
    locked = 0;
    phase_unlocked = 1;
    phase_drop_plans();
    relock_trip_xing = -1;
    n_relock_trips++;
  endfunction

  function automatic void drive_junk(input bit strobes);
    for (int m = 0; m < NUM_MODULES; m++) begin
      in_valid[m] = lcg_next(rng) % 2 == 1;
      in_data[m]  = BEAT_BITS'({lcg_next(rng), lcg_next(rng)});
    end
    fc_strobe = strobes && (lcg_range(rng, 0, 9) == 0);
    fc_code   = 8'(lcg_next(rng));
  endfunction

  function automatic void drive_inputs();
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (phase < int'(NUM_BEATS) && cur_valid[m][phase]) begin
        in_valid[m] = 1'b1;
        for (int j = 0; j < int'(CODES_PER_BEAT); j++)
        in_data[m][CODE_BITS*j+:CODE_BITS] = 9'(cur_codes[m][CODES_PER_BEAT*phase+j]);
      end else begin
        // ignored: phases 8 and 9, and beats with valid low
        in_valid[m] = (phase < int'(NUM_BEATS)) ? 1'b0 : (lcg_next(rng) % 2 == 1);
        in_data[m]  = BEAT_BITS'({lcg_next(rng), lcg_next(rng)});
      end
    end
    if (phase != 0) begin
      fc_strobe = (phase == fc_off_cur) || (phase == fc_noise_cur) || fc_off_all;
      fc_code   = 8'(lcg_next(rng));
      if (phase == fc_off_cur && fc_off_code_cur >= 0) fc_code = 8'(fc_off_code_cur);
      else if (phase == fc_noise_cur && phase != fc_off_cur) fc_code = 8'(noise_code());
      if (fc_strobe) begin
        trl_model_fc_offphase(xing, phase, int'(fc_code));
        n_fc_offphase++;
        relock_check();
      end
    end
  endfunction

  function automatic void apply_state();
    logic [NUM_MODULES-1:0] q;
    logic [NUM_MODULES-1:0] s;
    if (phase != STATE_PHASE || !sched_quar.exists(xing)) return;
    q = sched_quar[xing];
    s = sched_sel[xing];
    sched_quar.delete(xing);
    sched_sel.delete(xing);
    dut_write_module_state(q, s);  // tb_dut_write.svh
    for (int m = 0; m < NUM_MODULES; m++) trl_model_module_state(xing, m, int'(q[m]), int'(s[m]));
    st_quar = q;
    st_sel  = s;
    state_write_cycle = cycle;
  endfunction

  function automatic void reg_complete(input reg_op op);
    bit exp_ok;
`ifndef TB_TOP_NETLIST
    op.rsp_ok = dut.u_i2c.reg_bus.rsp_ok;
    op.rsp_err = int'(dut.u_i2c.reg_bus.rsp_err);
    op.rsp_rdata = dut.u_i2c.reg_bus.rsp_rdata;
`endif
    if (op.backdoor) op.done = 1;  // an I2C op is done when its transfer is
    exp_ok = (op.model_err == 0);
    if (trace_reg) begin
      $display(
          "REG %s %s %04h data %08h at (%0d, %0d): model err %02h rdata %08h, DUT ok %0d err %02h rdata %08h (time %0t)",
          op.backdoor ? "bus" : "i2c", op.write ? "write" : "read ", op.addr, op.data, op.req_xing, op.req_phase, op.model_err,
          op.model_rdata, op.rsp_ok, op.rsp_err, op.rsp_rdata, $time);
    end
    if (!op.write && !op.no_check) read_cmp_q.push_back(op);  // data compared under read_care
    if (op.rsp_ok != exp_ok || (!exp_ok && op.rsp_err != op.model_err)) begin
      fail($sformatf(
           "register %s %04h data %08h requested (%0d, %0d): expected ok %0d err %02h rdata %08h, seen ok %0d err %02h rdata %08h",
           op.write ? "write" : "read",
           op.addr,
           op.data,
           op.req_xing,
           op.req_phase,
           exp_ok,
           op.model_err,
           op.model_rdata,
           op.rsp_ok,
           op.rsp_err,
           op.rsp_rdata
           ));
    end
    if (op.expect_code >= 0 && op.model_err != op.expect_code) begin
      fail($sformatf(
           "model gives code %02h for %s %04h, the specification %02h",
           op.model_err,
           op.write ? "write" : "read",
           op.addr,
           op.expect_code
           ));
    end
    if (op.expect_code >= 0 && (op.rsp_ok ? 0 : op.rsp_err) != op.expect_code) begin
      fail($sformatf(
           "DUT gives code %02h (ok %0d) for %s %04h, the specification %02h",
           op.rsp_err,
           op.rsp_ok,
           op.write ? "write" : "read",
           op.addr,
           op.expect_code
           ));
    end
  endfunction

  // Read data against the model, READ_CARE_DELAY cycles after the request, on the bits the
  // specification fixes (trl_model_read_care).
  function automatic void read_cmp(input bit flush = 0);
    reg_op       op;
    int unsigned care;
    while (read_cmp_q.size() != 0 &&
           (flush || cycle >= read_cmp_q[0].req_cycle + longint'(READ_CARE_DELAY))) begin
      op = read_cmp_q.pop_front();
      care = trl_model_read_care(op.req_xing, op.req_phase, op.addr);
      if (care != 32'hFFFF_FFFF) begin
        n_read_masked++;
        if (trace_reg)
          $display("TRACE read %04h (%0d, %0d) compared on care %08h", op.addr, op.req_xing,
                   op.req_phase, care);
      end
      if (((op.rsp_rdata ^ op.model_rdata) & care) != 0) begin
        fail($sformatf(
             "register read %04h requested (%0d, %0d): expected %08h (care %08h), seen %08h",
             op.addr,
             op.req_xing,
             op.req_phase,
             op.model_rdata,
             care,
             op.rsp_rdata
             ));
      end
    end
  endfunction

  function automatic bit is_ctx_read(input int addr);
    return (addr >= int'(REG_CTX_CMD) && addr < int'(REG_CTX_CMD) + 16) ||
        (addr >= int'(REG_CTX_WIN) && addr < 32'h8000);
  endfunction

  // Context writes the model answers only outside the windows the specification leaves open.
  function automatic bit needs_settle(input int addr);
    return addr == int'(REG_CTX_CMD) || addr == int'(REG_STAGE_CRC) ||
        (addr >= int'(REG_STAGE_WIN) && addr < 32'h8000) ||
        (addr >= int'(REG_ALIGN_DELAY) && addr < int'(REG_ALIGN_DELAY) + 64);
  endfunction

  // The request of op on the cycle being driven, to the model (Register writes and state changes).
  function automatic void model_request(input reg_op op);
    op.req_xing  = xing;
    op.req_phase = phase;
    op.req_cycle = cycle;
    op.req_seen  = 1;
    if (op.write) begin
      op.model_err = trl_model_reg_write(xing, phase, op.addr, op.data);
      if (op.model_err == 0) write_commit_xing[(phase == CYCLES_PER_XING - 1) ? xing + 1 : xing] = 1;
      next_write_xing = (phase == CYCLES_PER_XING - 1) ? xing + 2 : xing + 1;
    end else begin
      op.model_err = trl_model_reg_read(xing, phase, op.addr, op.model_rdata);
    end
  endfunction

  function automatic int rsp_timeout(input reg_op op);
    return (!op.write && is_ctx_read(op.addr)) ? RSP_TIMEOUT_CTX : RSP_TIMEOUT;
  endfunction

  // Passive monitor of reg_bus while the I2C bus engine drives it: each request goes to the model
  // on its cycle and must be the word the controller sent; the response is checked as for the
  // backdoor.
  function automatic void bus_monitor();
    reg_op op;
    bit    rsp;
    if (bd_force) return;
`ifdef TB_TOP_NETLIST
    // The register bus is inside the netlist: a written word's request goes to the model on the
    // cycle the pins place it, I2C_REQ_LAT_GUESS after the SCL rise of its last bit (Slow control:
    // 25..26 cycles after the next fall); every write is held to phases 3..6, so a cycle either
    // way gives the model the same answer. Its ACK is checked against that answer. No reads.
    if (i2c_rise_cycle < 0 || cycle != i2c_rise_cycle + I2C_REQ_LAT_GUESS) return;
    i2c_rise_cycle = -1;
    if (i2c_expect_q.size() == 0 || !i2c_expect_q[0].write) begin
      fail("netlist build: a word on the pins that is not a write, or none queued");
      return;
    end
    op = i2c_expect_q.pop_front();
    if (needs_settle(op.addr) && locked && trl_model_write_settled(xing, phase, op.addr, op.data) == 0)
      fail($sformatf("I2C write %04h data %08h placed on (%0d, %0d), a cycle the model leaves open",
                     op.addr, op.data, xing, phase));
    model_request(op);
    n_i2c_placed++;
`else
    rsp = dut.u_i2c.reg_bus.rsp_valid;
    if (mon_cur != null) begin
      mon_wait++;
      if (rsp === 1'b1) begin
        reg_complete(mon_cur);
        mon_cur = null;
      end else if (mon_wait > rsp_timeout(mon_cur)) begin
        fail($sformatf("no response to the I2C %s %04h within %0d cycles",
                       mon_cur.write ? "write" : "read", mon_cur.addr, rsp_timeout(mon_cur)));
        mon_cur.dropped = 1;
        mon_cur = null;
      end
    end else if (rsp === 1'b1) fail("rsp_valid without a request (I2C path)");
    if (dut.u_i2c.reg_bus.req_valid !== 1'b1) return;
    if (mon_cur != null) begin
      fail("register-bus request while one is outstanding (I2C path)");
      return;
    end
    if (i2c_expect_q.size() == 0) begin
      fail($sformatf("register-bus %s %04h data %08h with no word sent on the pins",
                     dut.u_i2c.reg_bus.req_write ? "write" : "read", dut.u_i2c.reg_bus.req_addr,
                     dut.u_i2c.reg_bus.req_wdata));
      return;
    end
    op = i2c_expect_q.pop_front();
    if (dut.u_i2c.reg_bus.req_write !== op.write || int'(dut.u_i2c.reg_bus.req_addr) != op.addr ||
        (op.write && dut.u_i2c.reg_bus.req_wdata !== op.data)) begin
      fail($sformatf("register-bus %s %04h data %08h, the pins sent %s %04h data %08h",
                     dut.u_i2c.reg_bus.req_write ? "write" : "read", dut.u_i2c.reg_bus.req_addr,
                     dut.u_i2c.reg_bus.req_wdata, op.write ? "write" : "read", op.addr, op.data));
    end
    if (op.write && i2c_rise_cycle >= 0) begin
      i2c_req_lat = int'(cycle - i2c_rise_cycle);
      if (n_i2c_words == 0 || i2c_req_lat < i2c_req_lat_min) i2c_req_lat_min = i2c_req_lat;
      if (n_i2c_words == 0 || i2c_req_lat > i2c_req_lat_max) i2c_req_lat_max = i2c_req_lat;
      n_i2c_words++;
      i2c_rise_cycle = -1;
    end
    if (op.write && needs_settle(op.addr) && locked &&
        trl_model_write_settled(xing, phase, op.addr, op.data) == 0) begin
      fail($sformatf("I2C write %04h data %08h requested on (%0d, %0d), a cycle the model leaves open (SCL hold placed it for a latency of %0d)",
                     op.addr, op.data, xing, phase, i2c_req_lat));
    end
    model_request(op);
    mon_cur  = op;
    mon_wait = 0;
`endif
  endfunction

  // Hold point of the controller (last bit of a written word): when the word needs the settle
  // rule, SCL stays low until the request would land on phases I2C_REQ_PHASE_LO..HI.
  function automatic void i2c_hold_cycle();
    int lat;
    int req_phase;
    bit held;
    if (i2c_at_hold_q && !i2c_at_hold) i2c_rise_cycle = cycle;  // SCL rose in this cycle
    i2c_at_hold_q = i2c_at_hold;
    held = i2c_hold;
    i2c_hold = 1'b0;
`ifdef TB_TOP_NETLIST
    if (!i2c_at_hold || !locked) return;  // every write placed: its request cycle is not seen
`else
    if (!i2c_at_hold || !locked || !needs_settle(u_i2c_ctrl.cur_word_ptr)) return;
`endif
    lat = (i2c_req_lat < 0) ? I2C_REQ_LAT_GUESS : i2c_req_lat;
    req_phase = (phase + 1 + lat) % CYCLES_PER_XING;  // released now, SCL rises next cycle
    i2c_hold = req_phase < I2C_REQ_PHASE_LO || req_phase > I2C_REQ_PHASE_HI;
    if (i2c_hold && !held) n_i2c_held++;
  endfunction

  function automatic bit bus_free();
    return reg_cur == null && mon_cur == null && !i2c_busy && i2c_q.size() == 0;
  endfunction

  function automatic void reg_fsm();
    reg_op op;
    bit    ready;
    bit    rsp;
`ifdef TB_TOP_NETLIST
    rsp = 1'b0;  // no register access in the netlist build: a queued one times out and fails
`else
    rsp = dut.u_i2c.reg_bus.rsp_valid;
`endif
    bd_req_valid = 1'b0;
    read_cmp();
    if (reg_cur != null) begin
      reg_wait++;
      if (rsp === 1'b1) begin
        reg_complete(reg_cur);
        reg_cur = null;
      end else if (reg_wait > rsp_timeout(reg_cur)) begin
        fail($sformatf(
             "no response to register %s %04h within %0d cycles",
             reg_cur.write ? "write" : "read",
             reg_cur.addr,
             rsp_timeout(reg_cur)
             ));
        reg_cur.done = 1;
        reg_cur.dropped = 1;
        reg_cur = null;
      end
      return;
    end
    if (bd_force && rsp !== 1'b0) fail("rsp_valid without a request");
    if (reg_q.size() != 0 && !reg_q[0].backdoor) begin
      // to the I2C worker, in order (a block at once); the bus engine drives reg_bus from here
      bd_force = 0;
      while (reg_q.size() != 0 && !reg_q[0].backdoor) i2c_q.push_back(reg_q.pop_front());
      return;
    end
    if (reg_q.size() == 0 && reg_path == PATH_I2C) bd_force = 0;
    if ((!locked && !reg_unlocked) || reg_q.size() == 0) return;
    op = reg_q[0];
    if (!bus_free()) return;  // transfers on the pins go first
    ready = op.at_xing < 0 || xing > op.at_xing || (xing == op.at_xing && phase >= op.at_phase);
    // One write buffer, committed at the end of phase 9: a write on phase 9 of crossing j is
    // committed at the end of crossing j + 1 and holds the buffer until then.
    if (op.write && !op.busy_ok && xing < next_write_xing) ready = 0;
    if (ready && op.write && needs_settle(op.addr) &&
        trl_model_write_settled(xing, phase, op.addr, op.data) == 0) begin
      op.settle_waits++;
      n_settle_waits++;
      ready = 0;
      if (op.settle_waits > SETTLE_MAX_CYCLES) begin
        fail($sformatf("write %04h data %08h held %0d cycles: the model keeps its answer open",
                       op.addr, op.data, op.settle_waits));
        void'(reg_q.pop_front());
        op.done = 1;
        op.dropped = 1;
      end
    end
    if (!ready) return;
    void'(reg_q.pop_front());
    bd_force     = 1;  // the force follows in this time step, before the sampling edge
    bd_req_valid = 1'b1;
    bd_req_write = op.write;
    bd_req_addr  = 16'(op.addr);
    bd_req_wdata = op.data;
    model_request(op);
    reg_cur  = op;
    reg_wait = 0;
  endfunction

  // ---------------------------------------------------------------- I2C worker
  // Runs the ops reg_fsm hands over as transfers on the pins: a write is [W ptr][4 bytes] STOP, a
  // read [W ptr] rSTART [R][4 bytes] STOP; chained ops continue the transfer (auto-increment).
  // ACK of every byte 3 against the model's answer, read bytes against the model's data.
  function automatic void i2c_check_expect(input string what);
    if (i2c_expect_q.size() == 0) return;
    fail($sformatf("%s: %0d words sent on the pins without a register-bus request, first %04h",
                   what, i2c_expect_q.size(), i2c_expect_q[0].addr));
    i2c_expect_q.delete();
  endfunction

  // An op for a test's own transfer (not queued): the monitor fills it in when its request comes.
  function automatic reg_op i2c_op(input bit write, input int addr, input int unsigned data,
                                   input int expect_code = -1);
    reg_op op;
    op = new;
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.expect_code = expect_code;
    op.backdoor = 0;
    return op;
  endfunction

  // [W ptr][the words of ops][n_extra bytes of one more word], then STOP or a repeated START.
  task automatic i2c_write_words(input int ptr, input reg_op ops[$], input int n_extra = 0,
                                 input bit rstart = 0);
    /*verilator no_inline_task*/
    logic [7:0] bytes[$];
    bit         acks [$];
    foreach (ops[k]) begin
      for (int b = 0; b < 4; b++) bytes.push_back(8'(ops[k].data >> (8 * b)));
      i2c_expect_q.push_back(ops[k]);
    end
    for (int b = 0; b < n_extra; b++) bytes.push_back(8'(lcg_next(rng)));
    u_i2c_ctrl.write_txn(ptr, bytes, rstart, acks);
    if (n_extra % 4 != 0 && locked)  // a partial word at the condition (Slow control)
      trl_model_i2c_event(i2c_cond_xing, i2c_cond_phase, I2C_EVENT_SLACK,
                          rstart ? int'(ERR_PARTIAL_RSTART) : int'(ERR_PARTIAL_STOP),
                          (ptr + 4 * ops.size()) & 32'hFFFF);
    i2c_check_expect("I2C write");
    i2c_check_acks(ptr, ops, acks);
  endtask

  // Bytes 0..2 of every word ACKed; byte 3 answered as the model answers the word's write.
  task automatic i2c_check_acks(input int ptr, input reg_op ops[$], input bit acks[$]);
    /*verilator no_inline_task*/
    foreach (acks[i]) begin
      if (i % 4 != 3 && !acks[i])
        fail($sformatf("I2C byte %0d of the word at %04h not ACKed", i % 4, (ptr + 4 * (i / 4)) & 32'hFFFF));
    end
    foreach (ops[k]) begin
      if (ops[k].req_seen && acks[4*k+3] != (ops[k].model_err == 0))
        fail($sformatf("I2C word %04h data %08h: %s on byte 3, the model's answer %02h",
                       ops[k].addr, ops[k].data, acks[4*k+3] ? "ACK" : "NACK", ops[k].model_err));
      ops[k].done = 1;
    end
  endtask

  // [W ptr][the words of ops][n_bytes bytes of one more word], then a byte cut after cut_bits
  // bits by STOP or a repeated START (tb_i2c_ctrl cut_byte). A byte counts once its ACK slot opens
  // (Slow control), so the cut byte is dropped, also at 8 bits: 1..3 bytes are a partial word.
  task automatic i2c_write_cut(input int ptr, input reg_op ops[$], input int n_bytes,
                               input int cut_bits, input bit rstart);
    /*verilator no_inline_task*/
    logic [7:0] bytes[$];
    bit         acks [$];
    int         addr;
    addr = (ptr + 4 * ops.size()) & 32'hFFFF;
    foreach (ops[k]) begin
      for (int b = 0; b < 4; b++) bytes.push_back(8'(ops[k].data >> (8 * b)));
      i2c_expect_q.push_back(ops[k]);
    end
    for (int b = 0; b <= n_bytes; b++) bytes.push_back(8'(lcg_next(rng)));
    u_i2c_ctrl.write_txn(ptr, bytes, rstart, acks, cut_bits);
    if (n_bytes != 0 && locked)
      trl_model_i2c_event(i2c_cond_xing, i2c_cond_phase, I2C_EVENT_SLACK,
                          rstart ? int'(ERR_PARTIAL_RSTART) : int'(ERR_PARTIAL_STOP), addr);
    i2c_check_expect("I2C write cut inside a byte");
    i2c_check_acks(ptr, ops, acks);
  endtask

  // [W ptr] rSTART (or the caller's repeated START) [R][the words of ops] STOP.
  task automatic i2c_read_words(input int ptr, input reg_op ops[$], input bit after_rstart = 0);
    /*verilator no_inline_task*/
    logic [ 7:0] bytes[$];
    int unsigned w;
    int unsigned care;
    foreach (ops[k]) i2c_expect_q.push_back(ops[k]);
    if (!after_rstart) u_i2c_ctrl.point_rstart(ptr);
    u_i2c_ctrl.read_txn(4 * ops.size(), 1, bytes);
    i2c_check_expect("I2C read");
    foreach (ops[k]) begin
      w = {bytes[4*k+3], bytes[4*k+2], bytes[4*k+1], bytes[4*k]};
      if (ops[k].req_seen && !ops[k].dropped) begin
        if (w != ops[k].rsp_rdata)
          fail($sformatf("I2C read %04h: the pins carry %08h, the register bus returned %08h",
                         ops[k].addr, w, ops[k].rsp_rdata));
        care = trl_model_read_care(ops[k].req_xing, ops[k].req_phase, ops[k].addr);
        if (!ops[k].no_check && ((w ^ ops[k].model_rdata) & care) != 0)
          fail($sformatf("I2C read %04h requested (%0d, %0d): %08h on the pins, the model %08h (care %08h)",
                         ops[k].addr, ops[k].req_xing, ops[k].req_phase, w, ops[k].model_rdata, care));
      end
      ops[k].rsp_rdata = w;
      ops[k].done = 1;
    end
  endtask

  function automatic void drive_cycle();
    if (!rst_n) begin
      drive_junk(1'b1);
      bd_req_valid = 1'b0;
      return;
    end
    if (!locked && lock_req) begin
      locked   = 1;
      lock_req = 0;
      xing     = 0;
      phase    = 0;
      phase_unlocked = 0;
      fc_unlocked_noise = 0;
    end
    if (u_i2c_ctrl.n_conds != i2c_conds_seen) begin
      i2c_conds_seen = u_i2c_ctrl.n_conds;
      i2c_cond_xing  = xing;
      i2c_cond_phase = phase;
    end
    bus_monitor();
    i2c_hold_cycle();
    if (!locked) begin
      drive_junk(1'b0);
      if (fc_unlocked_noise > 0) begin
        fc_strobe = 1'b1;
        fc_code = 8'(noise_code());
        trl_model_fc(0, int'(fc_code));  // ignored while unlocked
        fc_unlocked_noise--;
      end
      reg_fsm();
      return;
    end
    if (phase == 0) plan_xing();
    drive_inputs();
    apply_state();
    reg_fsm();
  endfunction

  // The cycle engine: outputs of a cycle are sampled and its inputs driven at the falling edge.
  // Tests wait for cycle_done and only set up plans and queues, so the engine has one copy.
  event cycle_done;

  /* verilator lint_off BLKSEQ */  // a testbench process, not logic
  always @(negedge clk) begin
    bit trip;
    trip = locked && relock_trip_xing == xing && relock_trip_phase == phase;
    if (trip && out_open < PHASE_OPEN_CYCLES) out_open = PHASE_OPEN_CYCLES;
    dut_write_check();
    if (rst_n) monitor_cycle();
    drive_cycle();
    if (trip) relock_unlock();
    cycle++;
    if (locked) begin
      phase++;
      if (phase == CYCLES_PER_XING) begin
        phase = 0;
        xing++;
      end
    end
    if (cycle > max_cycles) begin
      $display("RESULT FAIL test=%s seed=%0d errors=%0d: watchdog at cycle %0d", test_name, seed,
               errors + 1, cycle);
      $finish;
    end
    ->cycle_done;
  end
  /* verilator lint_on BLKSEQ */

  task automatic tick();
    @(cycle_done);
  endtask

  initial begin : i2c_worker
    reg_op ops[$];
    forever begin
      @(cycle_done);
      if (i2c_q.size() == 0 || i2c_busy) continue;
      ops = {i2c_q.pop_front()};
      while (i2c_q.size() != 0 && i2c_q[0].chain && i2c_q[0].write == ops[0].write)
        ops.push_back(i2c_q.pop_front());
      i2c_busy = 1;
      if (ops[0].write) i2c_write_words(ops[0].addr, ops);
      else i2c_read_words(ops[0].addr, ops);
      i2c_busy = 0;
    end
  end

  `include "tb_tasks.svh"
  `include "tb_dut_write.svh"
  `include "tb_tests.svh"
  `include "tb_tests_rst.svh"
  `include "tb_tests_ctx.svh"
  `include "tb_cover_regs.svh"
  `include "tb_tests_pack.svh"
  `include "tb_tests_i2c.svh"
  `include "tb_tests_i2c_line.svh"
  `include "tb_upset_regs.svh"
  `include "tb_tests_closure_a.svh"
  `include "tb_tests_pack_resync.svh"
  `include "tb_tests_closure_b.svh"
  `include "tb_tests_ctx_cov.svh"
`ifndef TB_TOP_NETLIST
  `include "tb_tests_ctx_step.svh"  // drives the register bus on a step's cycle, reads the commit state
`endif
`ifndef TB_FC_NETLIST
`ifndef TB_TOP_NETLIST
  `include "tb_tests_phase.svh"  // forces trl_fc's phase copies
  `include "tb_tests_relock.svh"  // writes trl_fc's phase copies
  `include "tb_tests_relock2.svh"  // writes trl_fc's phase copies, peeks bank words
  `include "tb_tests_relock3.svh"  // writes trl_fc's phase copies
  `include "tb_tests_relock4.svh"  // writes trl_fc's phase copies, peeks bank words
`endif
`endif
  `include "tb_tests_cover.svh"
`ifndef TB_FC_NETLIST
`ifndef TB_TOP_NETLIST
  `include "tb_tests_upset_cut.svh"  // writes trl_ctx's decode register and trl_fc's phase copies
`endif
`endif
`ifndef TB_FC_NETLIST
`ifndef TB_TOP_NETLIST
  `include "tb_tests_train_voter.svh"  // forces trl_fc's phase and training counter copies
`endif
`endif

  initial begin
    if (!$test$plusargs("ASSERT_FROM_START")) $assertoff;
    xing  = 0;
    phase = 0;
    cycle = 0;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($value$plusargs("MAX_MISMATCHES=%d", max_mismatches));
    void'($value$plusargs("MAX_ERRORS=%d", max_errors));
    trace_reg = $test$plusargs("TRACE_REG");
    void'($value$plusargs("SHOW_FRAMES=%d", show_frames));
    void'($value$plusargs("INJECT_AT=%d", inject_at));
    void'($value$plusargs("XINGS=%d", run_len));
    rng = seed_state(seed, 32'h7A11);
    begin  // I2C strap from its own stream, so the traffic stream is that of the backdoor bench
      longint unsigned addr_state;
      addr_state = seed_state(seed, 32'h12C0);
      i2c_addr = 7'(lcg_range(addr_state, 8, 119));  // outside the reserved 0x00..07, 0x78..7F
    end
    u_i2c_ctrl.addr = i2c_addr;
    u_i2c_ctrl.set_seed(seed);
    u_i2c_ctrl.hold_en = 1;
    $display("TEST %s seed %0d build N=%0d L=%0d C=%0d G=%0d K=%0d", test_name, seed, NUM_MODULES,
             NUM_LANES, LINK_BITS, GUARANTEE_BITS, KEEP_MIN);
`ifdef TB_FC_NETLIST
    // trl_fc is its netlist (dv/gls): no backdoor into it, so only the port-level smoke runs.
    if (test_name != "smoke") $fatal(1, "netlist bench: %s needs trl_fc internals", test_name);
`endif
`ifdef TB_TOP_NETLIST
    // the whole top is its netlist: smoke through the ports only (no context load, module state or
    // register sweep), every lane frame against the model
    if (test_name != "smoke") $fatal(1, "netlist bench: %s needs the top's internals", test_name);
`endif
    if (test_name == "reset_upset") run_reset_upset();  // in tb_tests_rst.svh
    else if (test_name == "fairness_share") run_fairness_share();  // in tb_tests_pack.svh
    else if (i2c_test_known(test_name)) run_i2c_test(test_name);  // in tb_tests_i2c.svh
    else if (i2c_line_test_known(test_name)) run_i2c_line_test(test_name);  // in tb_tests_i2c_line.svh
    else if (test_name == "regs_upset") run_regs_upset();  // in tb_upset_regs.svh
    else if (closure_a_test_known(test_name)) run_closure_a_test(test_name);
    else if (test_name == "clear_upset") run_clear_upset();  // in tb_upset_regs.svh
    else if (pack_resync_test_known(test_name)) run_pack_resync_test(test_name);  // in tb_tests_pack_resync.svh
    else if (closure_b_test_known(test_name)) run_train_wdog();  // in tb_tests_closure_b.svh
    else if (ctx_cov_test_known(test_name)) run_ctx_cov_test(test_name);  // in tb_tests_ctx_cov.svh
`ifndef TB_TOP_NETLIST
    else if (test_name == "ctx_abort_step") run_ctx_step_test();  // in tb_tests_ctx_step.svh
`endif
`ifndef TB_FC_NETLIST
`ifndef TB_TOP_NETLIST
    else if (upset_cut_test_known(test_name)) run_upset_cut_test(test_name);  // in tb_tests_upset_cut.svh
`endif
`endif
`ifndef TB_FC_NETLIST
`ifndef TB_TOP_NETLIST
    else if (test_name == "phase_restart") run_phase_restart();  // in tb_tests_phase.svh
    else if (test_name == "restart_ctx" || test_name == "restart_miss") run_restart_ctx();  // in tb_tests_phase.svh
    else if (test_name == "relock_offphase" || test_name == "relock_upset" ||
             test_name == "relock_jump" || test_name == "relock_noise" ||
             test_name == "relock_noise_p" || test_name == "relock_unlocked")
      run_relock_test(test_name);  // in tb_tests_relock.svh
    else if (relock2_test_known(test_name)) run_relock2_test(test_name);  // in tb_tests_relock2.svh
    else if (test_name == "relock_cmd") run_relock3_test(test_name);  // in tb_tests_relock3.svh
    else if (test_name == "relock_stage") run_relock4_test(test_name);  // in tb_tests_relock4.svh
`endif
`endif
    else if (test_name == "cover_walk") run_cover_test(test_name);  // in tb_tests_cover.svh
`ifndef TB_FC_NETLIST
`ifndef TB_TOP_NETLIST
    else if (train_voter_test_known(test_name)) run_train_voter_test(test_name);  // in tb_tests_train_voter.svh
`endif
`endif
    else run_test(test_name);
  end
endmodule
