// Encoder array: layer 1 (S2) and layer 2 (S3) of every module, the views' staging selects, and the
// triplicated frame control (valid, module state, poison and corrected gathered from the views).
module trl_mac
  import trl_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input tmr_rst_t             rst_tmr_ni,  // one per TMR copy
          trl_timing_if.unit    timing,
          trl_act_if.dst        act,
          trl_ctx_stream_if.mac ctx,
          trl_lat_if.src        lat,
          trl_health_if.mac     health
);
  // Hand-over phases (Timing, Hand-over schedule), frame t:
  //   (t+2,1)  act.valid; frame control A loaded; layer-1 view selects follow A
  //   (t+3,1)  layer-1 window ends (row 9): A -> B with the layer-1 flags
  //   (t+3,4)  B's select -> layer-2 select, held for the window (t+3,5)..(t+4,4)
  //   (t+4,1)  B -> C
  //   (t+4,4)  layer-2 window ends (row 2): layer-2 flags into C
  //   (t+4,8)  C -> output; lat.valid at (t+4,9)
  localparam logic [PHASE_BITS-1:0] PH_ACT = PHASE_BITS'(1);
  localparam logic [PHASE_BITS-1:0] PH_L1_FIRST = PHASE_BITS'(2);  // row 0
  localparam logic [PHASE_BITS-1:0] PH_L2_LAST = PHASE_BITS'(4);  // row 2
  localparam logic [PHASE_BITS-1:0] PH_L2_FIRST = PHASE_BITS'(5);  // row 3
  localparam logic [PHASE_BITS-1:0] PH_LAT = PHASE_BITS'(8);
  // Parameter rows read per view (Context bank and image, Streams and selects).
  localparam logic [CTX_ROWS-1:0] L1_PARAM_ROWS = 10'b01_0000_0011;  // rows 0, 1, 8
  localparam logic [CTX_ROWS-1:0] L2_PARAM_ROWS = 10'b11_1111_1100;  // rows 2..9
  localparam int unsigned L1_FLAG_WORD = 0;  // ctx.l1_corr / l1_uncorr: [0] word 0, [1] param
  localparam int unsigned L1_FLAG_PARAM = 1;
  localparam int unsigned L2_FLAG_PARAM = CTX_L2_WORDS;  // l2 flags: [15:0] words, [16] param

  typedef logic [NUM_MODULES-1:0] mod_mask_t;

  typedef struct packed {
    logic      valid;
    mod_mask_t quarantined;
    mod_mask_t sel_staging;
    mod_mask_t poison;
    mod_mask_t corrected;
  } frame_ctl_t;

  typedef struct packed {
    mod_mask_t poison;
    mod_mask_t corrected;
  } view_flags_t;

  localparam int unsigned CTL_BITS = $bits(frame_ctl_t);
  localparam int unsigned FLAG_BITS = $bits(view_flags_t);
  localparam int unsigned VOTERS = 7;

  logic [CTX_ROWS-1:0] row_now;
  logic [VOTERS-1:0] mismatch;
  logic [3:0] xmeta_mismatch;  // one per crossing-metadata stage, see below

  always_comb begin
    for (int r = 0; r < CTX_ROWS; r++) begin
      row_now[r] = timing.phase == PHASE_BITS'((r + STREAM_LAT) % CYCLES_PER_XING);
    end
  end

  // ------------------------------------------------------------ frame control, triplicated
  frame_ctl_t ctl_a_d, ctl_a_q;  // frame in the layer-1 window
  frame_ctl_t ctl_b_d, ctl_b_q;  // (t+3,2)..(t+4,1)
  frame_ctl_t ctl_c_d, ctl_c_q;  // (t+4,2)..(t+5,1)
  mod_mask_t l2_sel_q;  // frame in the layer-2 window
  view_flags_t l1_flags_new, l1_flags_d, l1_flags_q;
  view_flags_t l2_flags_new, l2_flags_d, l2_flags_q;
  frame_ctl_t lat_ctl_d, lat_ctl_q;
  logic ctl_c_en;
  logic unlocked;

  // Frames in flight at a phase trip are dropped: A, B and C are cleared while unlocked.
  assign unlocked = !timing.locked;

  always_comb begin
    ctl_a_d = '0;
    ctl_a_d.valid = act.valid;
    for (int m = 0; m < NUM_MODULES; m++) begin
      ctl_a_d.quarantined[m] = act.valid & act.fmeta[m].quarantined;
      ctl_a_d.sel_staging[m] = act.valid & act.fmeta[m].sel_staging;
    end
  end

  trl_tmr_reg #(
      .WIDTH(CTL_BITS)
  ) u_ctl_a (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (unlocked || (timing.phase == PH_ACT)),  // act.valid is 0 while unlocked
      .d_i       (ctl_a_d),
      .q_o       (ctl_a_q),
      .mismatch_o(mismatch[0])
  );

  // Flags of the words each view shows in its window, per module.
  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      l1_flags_new.poison[m] = ctx.l1_uncorr[m][L1_FLAG_WORD]
          | (|(row_now & L1_PARAM_ROWS) & ctx.l1_uncorr[m][L1_FLAG_PARAM]);
      l1_flags_new.corrected[m] = ctx.l1_corr[m][L1_FLAG_WORD]
          | (|(row_now & L1_PARAM_ROWS) & ctx.l1_corr[m][L1_FLAG_PARAM]);
      l2_flags_new.poison[m] = (|ctx.l2_uncorr[m][CTX_L2_WORDS-1:0])
          | (|(row_now & L2_PARAM_ROWS) & ctx.l2_uncorr[m][L2_FLAG_PARAM]);
      l2_flags_new.corrected[m] = (|ctx.l2_corr[m][CTX_L2_WORDS-1:0])
          | (|(row_now & L2_PARAM_ROWS) & ctx.l2_corr[m][L2_FLAG_PARAM]);
    end
  end

  assign l1_flags_d = (timing.phase == PH_L1_FIRST) ? l1_flags_new : l1_flags_q | l1_flags_new;
  assign l2_flags_d = (timing.phase == PH_L2_FIRST) ? l2_flags_new : l2_flags_q | l2_flags_new;

  trl_tmr_reg #(
      .WIDTH(FLAG_BITS)
  ) u_l1_flags (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (l1_flags_d),
      .q_o       (l1_flags_q),
      .mismatch_o(mismatch[1])
  );

  trl_tmr_reg #(
      .WIDTH(FLAG_BITS)
  ) u_l2_flags (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (l2_flags_d),
      .q_o       (l2_flags_q),
      .mismatch_o(mismatch[2])
  );

  // At (t+3,1) l1_flags_d is frame t's complete layer-1 gather (row 9 included); A's flags are 0.
  always_comb begin
    ctl_b_d = ctl_a_q;
    ctl_b_d.poison = l1_flags_d.poison;
    ctl_b_d.corrected = l1_flags_d.corrected;
    if (unlocked) begin
      ctl_b_d = '0;
    end
  end

  trl_tmr_reg #(
      .WIDTH(CTL_BITS)
  ) u_ctl_b (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (unlocked || (timing.phase == PH_ACT)),
      .d_i       (ctl_b_d),
      .q_o       (ctl_b_q),
      .mismatch_o(mismatch[3])
  );

  trl_tmr_reg #(
      .WIDTH(NUM_MODULES)
  ) u_l2_sel (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (timing.phase == PH_L2_LAST),
      .d_i       (ctl_b_q.sel_staging),
      .q_o       (l2_sel_q),
      .mismatch_o(mismatch[4])
  );

  // C takes B at (t+4,1) and the complete layer-2 gather at (t+4,4).
  always_comb begin
    ctl_c_d  = ctl_b_q;
    ctl_c_en = 1'b0;
    if (unlocked) begin
      ctl_c_d  = '0;
      ctl_c_en = 1'b1;
    end else if (timing.phase == PH_ACT) begin
      ctl_c_en = 1'b1;
    end else if (timing.phase == PH_L2_LAST) begin
      ctl_c_d = ctl_c_q;
      ctl_c_d.poison = ctl_c_q.poison | l2_flags_d.poison;
      ctl_c_d.corrected = ctl_c_q.corrected | l2_flags_d.corrected;
      ctl_c_en = 1'b1;
    end
  end

  trl_tmr_reg #(
      .WIDTH(CTL_BITS)
  ) u_ctl_c (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (ctl_c_en),
      .d_i       (ctl_c_d),
      .q_o       (ctl_c_q),
      .mismatch_o(mismatch[5])
  );

  // Output: loaded at (t+4,8); valid is cleared one cycle later, the rest is held.
  always_comb begin
    lat_ctl_d = lat_ctl_q;
    lat_ctl_d.valid = 1'b0;
    if (timing.phase == PH_LAT) begin
      lat_ctl_d = ctl_c_q;
    end
  end

  trl_tmr_reg #(
      .WIDTH(CTL_BITS)
  ) u_lat_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_tmr_ni),
      .en_i      (1'b1),
      .d_i       (lat_ctl_d),
      .q_o       (lat_ctl_q),
      .mismatch_o(mismatch[6])
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      health.mismatch_mac <= 1'b0;
    end else begin
      health.mismatch_mac <= (|mismatch) || (|xmeta_mismatch);
    end
  end

  assign ctx.l1_sel_staging = ctl_a_q.sel_staging;
  assign ctx.l2_sel_staging = l2_sel_q;

  // ------------------------------------------------------------ crossing metadata
  // Triplicated: its valid and RESYNC flags steer the packer's start and level state, so an
  // upset here would outlast the crossing.
  localparam int unsigned XMETA_STAGES = $bits(xmeta_mismatch);  // a, b, c, lat
  localparam int unsigned XMETA_BITS = $bits(xing_meta_t);

  xing_meta_t [XMETA_STAGES-1:0] xmeta_q;
  xing_meta_t [XMETA_STAGES-1:0] xmeta_d;
  logic       [XMETA_STAGES-1:0] xmeta_en;

  assign xmeta_d  = {xmeta_q[2], xmeta_q[1], xmeta_q[0], act.xmeta};
  assign xmeta_en = {timing.phase == PH_LAT, {3{timing.phase == PH_ACT}}};

  for (genvar i = 0; i < XMETA_STAGES; i++) begin : g_xmeta
    trl_tmr_reg #(
        .WIDTH(XMETA_BITS)
    ) u_xmeta (
        .clk_i     (clk_i),
        .rst_ni    (rst_tmr_ni),
        .en_i      (xmeta_en[i]),
        .d_i       (xmeta_d[i]),
        .q_o       (xmeta_q[i]),
        .mismatch_o(xmeta_mismatch[i])
    );
  end

  // ------------------------------------------------------------ lanes' phase control
  // One-hot phase of the next cycle, registered in every trl_mac_l1 and trl_mac_l2, so these nets
  // end in the 2 N copy flops and in no lane logic: phase 1 while unlocked (phase 0), as after a
  // locking strobe now; phase 0 after a forced value. A copy equals the decode of its own cycle's
  // phase on every locked cycle but F; where it differs, no lane result is used:
  //   unlocked   the lanes run phase 1, on the locking cycle (0, 0) too; A, B and C are cleared,
  //              frame -1 runs through the lanes but its event is not valid, so it is dropped;
  //              frame 0's first load is at (2, 1).
  //   forced F   the lanes run the phase due, where the decode runs none (a jump shows 15 too:
  //              Timing, Phase restart). What they load at F's edge is read only with
  //              lat.valid, 0 from F + 1 (lat_ctl loads on phase 8 only, and C is cleared while
  //              unlocked) until (4, 9) of the new lock, and frame 0's schedule reloads every
  //              lane register before that.
  //   F + 1      phase 0, as the decode.
  // One copy per instance, datapath: it reloads every cycle, so an upset spoils one frame of one
  // module.
  logic [     PHASE_BITS-1:0] next_phase;
  logic [CYCLES_PER_XING-1:0] next_phase_hot;

  assign next_phase = (timing.phase >= PHASE_BITS'(CYCLES_PER_XING - 1)) ? '0 :
      timing.phase + PHASE_BITS'(1);

  always_comb begin
    for (int p = 0; p < CYCLES_PER_XING; p++) begin
      next_phase_hot[p] = next_phase == PHASE_BITS'(p);
    end
  end

  // ------------------------------------------------------------ lanes, per module
  logic [NUM_MODULES-1:0][NUM_LATENTS-1:0][LATENT_BITS-1:0] latent;
  logic [NUM_MODULES-1:0][LATENT_BITS-1:0] threshold;

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_module
    logic [L1_OUTPUTS-1:0][ACT_BITS-1:0] l1_out;

    trl_mac_l1 u_l1 (
        .clk_i        (clk_i),
        .next_phase_i (next_phase_hot),
        .valid_next_i (act.valid_next),
        .act_i        (act.act[m]),
        .weight_word_i(ctx.l1_word[m]),
        .param_word_i (ctx.l1_param[m]),
        .out_o        (l1_out)
    );

    trl_mac_l2 u_l2 (
        .clk_i        (clk_i),
        .next_phase_i (next_phase_hot),
        .in_i         (l1_out),
        .weight_word_i(ctx.l2_word[m]),
        .param_word_i (ctx.l2_param[m]),
        .latent_o     (latent[m]),
        .threshold_o  (threshold[m])
    );
  end

  // ------------------------------------------------------------ hand-over to trl_fmt
  assign lat.valid = lat_ctl_q.valid;
  assign lat.latent = latent;
  assign lat.threshold = threshold;
  assign lat.xmeta = xmeta_q[XMETA_STAGES-1];

  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      lat.fmeta[m].quarantined = lat_ctl_q.quarantined[m];
      lat.fmeta[m].sel_staging = lat_ctl_q.sel_staging[m];
      lat.fmeta[m].poison = lat_ctl_q.poison[m];
      lat.fmeta[m].corrected = lat_ctl_q.corrected[m];
    end
  end
endmodule
