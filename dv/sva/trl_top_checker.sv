// Top-level checker, bound to trl_top: constant latency from the lock strobe, lane frame
// structure and BC sequence, alarm_o known, and coverage of the fast-command / state crosses.
module trl_top_checker
  import trl_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [  NUM_MODULES-1:0]                in_valid_i,
    input logic [  NUM_MODULES-1:0][BEAT_BITS-1:0] in_data_i,
    input logic                                    fc_strobe_i,
    input logic [              7:0]                fc_code_i,
    input logic [    NUM_LANES-1:0][LANE_BITS-1:0] lane_data_o,
    input logic                                    lane_sof_o,
    input logic                                    i2c_scl_i,
    input logic                                    i2c_sda_i,
    input logic                                    i2c_sda_oe_o,
    input logic [              6:0]                i2c_addr_i,
    input logic                                    alarm_o,
    // backdoor names of the Test access section
    input logic [  NUM_MODULES-1:0]                quarantined_i,    // voted module state
    input logic                                    reg_req_valid_i,
    input logic                                    reg_req_write_i,
    input logic [REG_ADDR_BITS-1:0]                reg_req_addr_i,
    input logic [    DATA_BITS-1:0]                reg_req_wdata_i,
    input logic                                    reg_rsp_valid_i,
    input logic                                    reg_rsp_ok_i,
    // a forced value (watchdog forcing): the lock drops, the next strobe of the table relocks
    input logic                                    phase_restart_i
);
  localparam int unsigned RST_SYNC_CYCLES = 2;
  localparam int unsigned LAST_PHASE = CYCLES_PER_XING - 1;
  localparam int unsigned XING_BITS = 16;  // crossing count, wraps; only differences are used
  localparam int unsigned HIST = 8;  // crossings of command history
  localparam int unsigned REG_PHASE_LAST_SAME = 8;  // writes on phases 0..8 in force this crossing
  localparam int unsigned RESTART_QUIET = 3;  // cycles after a phase restart with lane words open

  typedef enum int unsigned {
    CodeIdle,
    CodeBcr,
    CodeResync,
    CodeTest,
    CodeLinkReset,
    CodeInvalid,
    CodeClasses
  } code_class_e;

  function automatic logic [2:0] classify(input logic strobe, input logic [7:0] code);
    if (!strobe) return 3'(CodeIdle);
    case (code)
      FC_IDLE: return 3'(CodeIdle);
      FC_BCR: return 3'(CodeBcr);
      FC_RESYNC: return 3'(CodeResync);
      FC_TEST: return 3'(CodeTest);
      FC_LINK_RESET: return 3'(CodeLinkReset);
      default: return 3'(CodeInvalid);
    endcase
  endfunction

  // ---------------------------------------------------------------- reset, lock, phase
  logic [RST_SYNC_CYCLES-1:0] rst_sr_q;  // internal reset released when all ones
  logic                       settled;
  logic                       locked_q;
  logic                       lock_now;
  logic                       table_strobe;
  logic [     PHASE_BITS-1:0] phase_q;  // phase of the present cycle once locked
  logic [      XING_BITS-1:0] xing_q;  // crossing of the present cycle once locked
  logic                       xing_ge6_q;  // crossing >= LATENCY_XINGS
  logic [     PHASE_BITS-1:0] phase_now;
  logic                       xing_start;
  logic                       exp_sof;
  logic [                1:0] restart_age_q;  // cycles since a phase restart, up to RESTART_QUIET

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rst_sr_q <= '0;
    end else begin
      rst_sr_q <= {rst_sr_q[RST_SYNC_CYCLES-2:0], 1'b1};
    end
  end
  assign settled = rst_ni && (&rst_sr_q);
  // only a strobe with a code of the table locks (Timing, Phase and crossings)
  assign table_strobe = fc_strobe_i && classify(fc_strobe_i, fc_code_i) != 3'(CodeInvalid);
  assign lock_now = settled && !locked_q && table_strobe && !phase_restart_i;
  assign phase_now = locked_q ? phase_q : '0;
  assign xing_start = lock_now || (locked_q && phase_q == 0);

  always_ff @(posedge clk_i) begin
    if (!settled) begin
      locked_q <= 1'b0;
      phase_q <= '0;
      xing_q <= '0;
      xing_ge6_q <= 1'b0;
    end else if (phase_restart_i) begin
      locked_q   <= 1'b0;
      phase_q    <= '0;
      xing_ge6_q <= 1'b0;
    end else if (lock_now) begin
      locked_q <= 1'b1;
      phase_q  <= PHASE_BITS'(1);
      xing_q   <= '0;
    end else if (locked_q) begin
      if (phase_q == PHASE_BITS'(LAST_PHASE)) begin
        phase_q <= '0;
        xing_q  <= xing_q + 1'b1;
        if (xing_q == XING_BITS'(LATENCY_XINGS - 1)) xing_ge6_q <= 1'b1;
      end else begin
        phase_q <= phase_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!settled) begin
      restart_age_q <= 2'(RESTART_QUIET);
    end else if (phase_restart_i) begin
      restart_age_q <= '0;
    end else if (restart_age_q != 2'(RESTART_QUIET)) begin
      restart_age_q <= restart_age_q + 1'b1;
    end
  end

  // Frame of aligned crossing k on phase 0 of crossing k + 6, from crossing 6 on.
  assign exp_sof = locked_q && phase_q == 0 && xing_ge6_q;

  // ---------------------------------------------------------------- per-crossing history
  logic [HIST-1:0][2:0] code_sr_q;  // [0] previous crossing after each shift
  logic [HIST-1:0][NUM_MODULES-1:0] quar_sr_q;  // state at phase 1 of crossing k+1, for frame k
  logic [HIST-1:0] rc_sr_q;  // REPORT_CORRECTED in force per crossing
  logic rc_cur_q;
  logic wr_pend_q;
  logic [XING_BITS-1:0] wr_from_q;  // aligned crossing the pending CTRL write acts on
  logic wr_rc_q;
  logic wr_hit;
  logic [XING_BITS-1:0] cur_xing;
  logic rc_sof;
  logic wr_done;
  logic [HIST-1:0] rc_sr_next;

  assign cur_xing = locked_q ? xing_q : '0;
  assign wr_hit   = reg_req_valid_i && reg_req_write_i && reg_req_addr_i == REG_CTRL;
  assign wr_done  = reg_rsp_valid_i && wr_pend_q && reg_rsp_ok_i;

  // An accepted CTRL write also covers the crossings already entered from its first one on
  // (the response comes at most 4 cycles after the request, so at most the last two).
  always_comb begin
    rc_sr_next = xing_start ? {rc_sr_q[HIST-2:0], rc_cur_q} : rc_sr_q;
    if (wr_done && wr_from_q == cur_xing) rc_sr_next[0] = wr_rc_q;
    if (wr_done && wr_from_q == cur_xing - 1'b1) rc_sr_next[1:0] = {2{wr_rc_q}};
  end

  always_ff @(posedge clk_i) begin
    if (!settled) begin
      code_sr_q <= '0;
      quar_sr_q <= '0;
      rc_sr_q   <= '0;
      rc_cur_q  <= 1'b0;
      wr_pend_q <= 1'b0;
      wr_from_q <= '0;
      wr_rc_q   <= 1'b0;
    end else begin
      if (xing_start) begin
        code_sr_q <= {code_sr_q[HIST-2:0], classify(fc_strobe_i, fc_code_i)};
      end
      rc_sr_q <= rc_sr_next;
      if (locked_q && phase_q == PHASE_BITS'(1)) begin
        quar_sr_q <= {quar_sr_q[HIST-2:0], quarantined_i};
      end
      // CTRL write: in force from this crossing when requested on phases 0..8, else the next.
      if (wr_hit) begin
        wr_pend_q <= 1'b1;
        wr_rc_q   <= reg_req_wdata_i[0];
        wr_from_q <= (phase_now <= PHASE_BITS'(REG_PHASE_LAST_SAME)) ? cur_xing : cur_xing + 1'b1;
      end else if (reg_rsp_valid_i) begin
        wr_pend_q <= 1'b0;
      end
      if (wr_done) rc_cur_q <= wr_rc_q;
    end
  end

  // ---------------------------------------------------------------- frame walk
  logic                                                     frame_done;
  logic                                                     frame_train;
  logic [NUM_MODULES-1:0]                                   pkt_q;
  logic [NUM_MODULES-1:0]                                   pkt_t;
  logic [NUM_MODULES-1:0]                                   pkt_c;
  logic [NUM_MODULES-1:0]                                   overloaded;
  logic [NUM_MODULES-1:0][NUM_LATENTS-1:0]                  presence;
  logic [NUM_MODULES-1:0][NUM_LATENTS-1:0][LATENT_BITS-1:0] latent;
  logic [            2:0]                                   frame_code_q;
  logic [NUM_MODULES-1:0]                                   frame_quar_q;
  logic                                                     frame_rc_q;

  // At the sof of crossing j: code_sr_q[5] is crossing j - 6, quar_sr_q[4] its module state.
  assign rc_sof = rc_sr_q[LATENCY_XINGS-1];

  always_ff @(posedge clk_i) begin
    if (!settled) begin
      frame_code_q <= '0;
      frame_quar_q <= '0;
      frame_rc_q   <= 1'b0;
    end else if (exp_sof) begin
      frame_code_q <= code_sr_q[LATENCY_XINGS-1];
      frame_quar_q <= quar_sr_q[LATENCY_XINGS-2];
      frame_rc_q   <= rc_sof;
    end
  end

  trl_frame_checker u_frame_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_i     (settled && locked_q && !phase_restart_i),
      .phase_i      (phase_q),
      .lane_data_i  (lane_data_o),
      .lane_sof_i   (lane_sof_o),
      .bc_exact_i   (1'b0),
      .bc_i         ('0),
      .bcr_i        (code_sr_q[LATENCY_XINGS-1] == 3'(CodeBcr)),
      .train_known_i(1'b0),
      .train_i      (1'b0),
      .done_o       (frame_done),
      .train_o      (frame_train),
      .pkt_q_o      (pkt_q),
      .pkt_t_o      (pkt_t),
      .pkt_c_o      (pkt_c),
      .overloaded_o (overloaded),
      .presence_o   (presence),
      .latent_o     (latent)
  );

  // ---------------------------------------------------------------- assertions
  // lane_sof_o is open on the forced cycle and the RESTART_QUIET after it (Phase restart).
  a_sof_latency :
  assert property (@(posedge clk_i) disable iff (!settled || phase_restart_i ||
                                                 restart_age_q != 2'(RESTART_QUIET))
      lane_sof_o == exp_sof)
  else
    $error(
        "lane_sof_o %0d, expected %0d (crossing %0d phase %0d)",
        lane_sof_o,
        exp_sof,
        cur_xing,
        phase_now
    );

  // The words of a frame cut by a phase restart may run on for RESTART_QUIET cycles.
  a_unlocked_quiet :
  assert property (@(posedge clk_i) disable iff (!settled)
      !locked_q && (restart_age_q == 2'(RESTART_QUIET)) |-> lane_data_o == '0)
  else $error("lane_data_o not 0 while unlocked");

  a_alarm_known :
  assert property (@(posedge clk_i) disable iff (!settled) !$isunknown(alarm_o))
  else $error("alarm_o unknown");

  // A quarantined module's packet is header only with Q (poisoned ones may add Q to active ones).
  a_quarantine_q :
  assert property (@(posedge clk_i) disable iff (!settled)
      frame_done && !frame_train |-> (frame_quar_q & ~pkt_q) == '0)
  else $error("quarantined modules %b sent without Q (%b)", frame_quar_q, pkt_q);

  a_c_needs_report :
  assert property (@(posedge clk_i) disable iff (!settled)
      frame_done && !frame_train && !frame_rc_q |-> pkt_c == '0)
  else $error("C set with CTRL.REPORT_CORRECTED clear (%b)", pkt_c);

  // ---------------------------------------------------------------- coverage
  // fast command x (some module quarantined / some active) x training x REPORT_CORRECTED.
  // Written out by macro: Verilator merges the cover points of a generate loop into one.
  `define TRL_COVER_BIN(name, code, quar, train, rc) \
  c_``name``_q``quar``_t``train``_rc``rc : \
  cover property (@(posedge clk_i) disable iff (!settled) \
      frame_done && frame_code_q == 3'(code) && frame_train == 1'b``train && \
      frame_rc_q == 1'b``rc && (1'b``quar ? frame_quar_q != '0 : frame_quar_q != '1));
  `define TRL_COVER_CODE(name, code) \
  `TRL_COVER_BIN(name, code, 0, 0, 0) \
  `TRL_COVER_BIN(name, code, 0, 0, 1) \
  `TRL_COVER_BIN(name, code, 0, 1, 0) \
  `TRL_COVER_BIN(name, code, 0, 1, 1) \
  `TRL_COVER_BIN(name, code, 1, 0, 0) \
  `TRL_COVER_BIN(name, code, 1, 0, 1) \
  `TRL_COVER_BIN(name, code, 1, 1, 0) \
  `TRL_COVER_BIN(name, code, 1, 1, 1)

  `TRL_COVER_CODE(idle, CodeIdle)
  `TRL_COVER_CODE(bcr, CodeBcr)
  `TRL_COVER_CODE(resync, CodeResync)
  `TRL_COVER_CODE(test, CodeTest)
  `TRL_COVER_CODE(link_reset, CodeLinkReset)
  `TRL_COVER_CODE(invalid, CodeInvalid)
  `undef TRL_COVER_CODE
  `undef TRL_COVER_BIN

  c_test_on_training :
  cover property (@(posedge clk_i) disable iff (!settled)
      frame_done && frame_train && frame_code_q == 3'(CodeTest));

  c_resync_all_overloaded :
  cover property (@(posedge clk_i) disable iff (!settled)
      frame_done && !frame_train && frame_code_q == 3'(CodeResync) && &overloaded);

  c_truncated :
  cover property (@(posedge clk_i) disable iff (!settled) frame_done && !frame_train && |pkt_t);

  c_alarm :
  cover property (@(posedge clk_i) disable iff (!settled) alarm_o);

  // Inputs the checks above do not need; kept as ports so the bind connects the whole port list.
  logic unused_ok;
  assign unused_ok = ^{in_valid_i, in_data_i, i2c_scl_i, i2c_sda_i, i2c_sda_oe_o, i2c_addr_i, reg_req_wdata_i,
                       presence, latent};
endmodule
