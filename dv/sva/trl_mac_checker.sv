// MAC checker, bound to trl_mac: activations on phase 1, latents 28 cycles later on phase 9 with
// the same metadata, and no staging view while no module selects staging.
module trl_mac_checker
  import trl_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          locked_i,
    input logic        [ PHASE_BITS-1:0] phase_i,
    input logic                          act_valid_i,
    input frame_meta_t [NUM_MODULES-1:0] act_fmeta_i,
    input xing_meta_t                    act_xmeta_i,
    input logic                          lat_valid_i,
    input frame_meta_t [NUM_MODULES-1:0] lat_fmeta_i,
    input xing_meta_t                    lat_xmeta_i,
    input logic        [NUM_MODULES-1:0] l1_sel_staging_i,
    input logic        [NUM_MODULES-1:0] l2_sel_staging_i,
    input logic        [NUM_MODULES-1:0] sel_staging_voted_i  // trl_ctx module state
);
  localparam int unsigned ACT_PHASE = 1;
  localparam int unsigned LAT_DELAY = 28;  // (t+2, 1) to (t+4, 9)
  localparam int unsigned IN_FLIGHT = 3;  // frames between act and lat
  localparam int unsigned SEL_SETTLE = 60;  // cycles from a stamp to the end of its layer-2 view, with margin
  localparam int unsigned SETTLE_BITS = $clog2(SEL_SETTLE + 1);

  logic        [  LAT_DELAY-1:0]                  act_sr_q;
  logic                                           running_q;
  xing_meta_t  [  IN_FLIGHT-1:0]                  xmeta_q;  // [0] latest
  frame_meta_t [  IN_FLIGHT-1:0][NUM_MODULES-1:0] fmeta_q;
  logic        [SETTLE_BITS-1:0]                  sel_zero_cnt_q;  // cycles with no staging select
  logic        [NUM_MODULES-1:0]                  q_changed;
  logic        [NUM_MODULES-1:0]                  sel_changed;
  logic        [NUM_MODULES-1:0]                  ecc_flag;
  logic                                           act_paused;  // phase restart, to (2, 1)
  logic                                           lat_paused;  // to (4, 9): old latents drained

  trl_sva_relock #(
      .RESUME_XING (2),
      .RESUME_PHASE(ACT_PHASE)
  ) u_act_relock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .locked_i(locked_i),
      .phase_i (phase_i),
      .paused_o(act_paused)
  );

  trl_sva_relock #(
      .RESUME_XING (4),
      .RESUME_PHASE(9)
  ) u_lat_relock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .locked_i(locked_i),
      .phase_i (phase_i),
      .paused_o(lat_paused)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sel_zero_cnt_q <= '0;
    end else if (sel_staging_voted_i != '0) begin
      sel_zero_cnt_q <= '0;
    end else if (sel_zero_cnt_q != SETTLE_BITS'(SEL_SETTLE)) begin
      sel_zero_cnt_q <= sel_zero_cnt_q + 1'b1;
    end
  end

  // Tracking starts again with the new lock's first activations.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || act_paused) begin
      act_sr_q <= '0;
      running_q <= 1'b0;
      xmeta_q <= '0;
      fmeta_q <= '0;
    end else begin
      act_sr_q <= {act_sr_q[LAT_DELAY-2:0], act_valid_i};
      if (act_valid_i) begin
        running_q <= 1'b1;
        xmeta_q   <= {xmeta_q[IN_FLIGHT-2:0], act_xmeta_i};
        fmeta_q   <= {fmeta_q[IN_FLIGHT-2:0], act_fmeta_i};
      end
    end
  end

  // Module state bits (quarantined, staging select) must pass from act to lat unchanged.
  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      q_changed[m] = lat_fmeta_i[m].quarantined ^ fmeta_q[IN_FLIGHT-1][m].quarantined;
      sel_changed[m] = lat_fmeta_i[m].sel_staging ^ fmeta_q[IN_FLIGHT-1][m].sel_staging;
      ecc_flag[m] = act_fmeta_i[m].poison | act_fmeta_i[m].corrected;
    end
  end

  a_act_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || act_paused)
      act_valid_i |-> locked_i && phase_i == PHASE_BITS'(ACT_PHASE))
  else $error("act.valid on phase %0d, locked %0d", phase_i, locked_i);

  a_act_every_xing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || act_paused)
      running_q && phase_i == PHASE_BITS'(ACT_PHASE) |-> act_valid_i)
  else $error("act.valid missing in a crossing");

  a_lat_after_act :
  assert property (@(posedge clk_i) disable iff (!rst_ni || lat_paused) lat_valid_i == act_sr_q[LAT_DELAY-1])
  else $error("lat.valid %0d, act.valid 28 cycles ago %0d", lat_valid_i, act_sr_q[LAT_DELAY-1]);

  a_lat_xmeta :
  assert property (@(posedge clk_i) disable iff (!rst_ni || lat_paused) lat_valid_i |-> lat_xmeta_i == xmeta_q[IN_FLIGHT-1])
  else $error("lat.xmeta differs from the act.xmeta of its frame");

  a_lat_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni || lat_paused)
      lat_valid_i |-> q_changed == '0 && sel_changed == '0)
  else $error("module state changed between act and lat: q %b sel %b", q_changed, sel_changed);

  a_act_no_ecc_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni || act_paused) act_valid_i |-> ecc_flag == '0)
  else $error("act.fmeta carries poison or corrected");

  // No path between contexts: while no module has selected staging for long enough that every
  // frame in flight was stamped without it, neither view may ask for the staging bank.
  a_no_staging_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_zero_cnt_q == SETTLE_BITS'(SEL_SETTLE) |-> l1_sel_staging_i == '0 && l2_sel_staging_i == '0)
  else
    $error(
        "staging view selected (l1 %b, l2 %b) with no staging select",
        l1_sel_staging_i,
        l2_sel_staging_i
    );
endmodule
