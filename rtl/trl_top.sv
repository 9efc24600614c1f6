// Trelleborg-AE top level: eight units joined by interfaces, flat ports only.
// The build (N = 12 or 4 modules) comes from trl_pkg::NUM_MODULES.
module trl_top
  import trl_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [NUM_MODULES-1:0]                in_valid_i,
    input  logic [NUM_MODULES-1:0][BEAT_BITS-1:0] in_data_i,
    input  logic                                  fc_strobe_i,
    input  logic [            7:0]                fc_code_i,
    output logic [  NUM_LANES-1:0][LANE_BITS-1:0] lane_data_o,
    output logic                                  lane_sof_o,
    input  logic                                  i2c_scl_i,
    input  logic                                  i2c_sda_i,
    output logic                                  i2c_sda_oe_o,
    input  logic [            6:0]                i2c_addr_i,
    output logic                                  alarm_o
);
  tmr_rst_t rst_sync_n;  // synchronizer outputs
  tmr_rst_t rst_tmr_n;  // voted, one per copy of the triplicated state
  logic     rst_n;  // voted, single-copy flops

  trl_timing_if timing ();
  trl_cfg_if cfg ();
  trl_act_if act_frame ();
  trl_lat_if lat_frame ();
  trl_desc_if desc_frame ();
  trl_ctx_stream_if ctx_stream ();
  trl_ctx_acc_if ctx_acc ();
  trl_health_if health ();

  // Reset tree: three synchronizers, each voted 2-of-3 separately for every copy of the
  // triplicated state and once for the single-copy flops. An upset in one synchronizer flop is
  // outvoted; an upset in one voter resets only its own domain.
  for (genvar i = 0; i < TMR_COPIES; i++) begin : g_rst
    trl_rst_sync u_sync (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .rst_no(rst_sync_n[i])
    );

    trl_rst_vote u_vote (
        .rst_ni(rst_sync_n),
        .rst_no(rst_tmr_n[i])
    );
  end

  trl_rst_vote u_rst_vote (
      .rst_ni(rst_sync_n),
      .rst_no(rst_n)
  );

  trl_fc u_fc (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .rst_tmr_ni (rst_tmr_n),
      .fc_strobe_i(fc_strobe_i),
      .fc_code_i  (fc_code_i),
      .cfg        (cfg),
      .timing     (timing),
      .health     (health)
  );

  trl_in u_in (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .rst_tmr_ni(rst_tmr_n),
      .in_valid_i(in_valid_i),
      .in_data_i (in_data_i),
      .timing    (timing),
      .cfg       (cfg),
      .ctx_state (ctx_stream),
      .act       (act_frame),
      .health    (health)
  );

  trl_mac u_mac (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .rst_tmr_ni(rst_tmr_n),
      .timing    (timing),
      .act       (act_frame),
      .ctx       (ctx_stream),
      .lat       (lat_frame),
      .health    (health)
  );

  trl_fmt u_fmt (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .rst_tmr_ni(rst_tmr_n),
      .timing    (timing),
      .lat       (lat_frame),
      .desc      (desc_frame),
      .health    (health)
  );

  trl_pack u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .rst_tmr_ni (rst_tmr_n),
      .timing     (timing),
      .desc       (desc_frame),
      .lane_data_o(lane_data_o),
      .lane_sof_o (lane_sof_o),
      .health     (health)
  );

  trl_ctx u_ctx (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .rst_tmr_ni(rst_tmr_n),
      .timing    (timing),
      .cfg       (cfg),
      .stream    (ctx_stream),
      .acc       (ctx_acc),
      .health    (health)
  );

  trl_i2c u_i2c (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .rst_tmr_ni  (rst_tmr_n),
      .i2c_scl_i   (i2c_scl_i),
      .i2c_sda_i   (i2c_sda_i),
      .i2c_sda_oe_o(i2c_sda_oe_o),
      .i2c_addr_i  (i2c_addr_i),
      .timing      (timing),
      .cfg         (cfg),
      .ctx         (ctx_acc),
      .health      (health)
  );

  trl_health u_health (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .rst_tmr_ni(rst_tmr_n),
      .health    (health),
      .alarm_o   (alarm_o)
  );
endmodule
