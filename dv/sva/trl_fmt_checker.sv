// Formatter checker, bound to trl_fmt: latents on phase 9, descriptors two cycles later and built
// from those latents (presence against the threshold, header-only and C flag from the metadata).
module trl_fmt_checker
  import trl_pkg::*;
(
    input logic                                                            clk_i,
    input logic                                                            rst_ni,
    input logic                                                            locked_i,
    input logic        [ PHASE_BITS-1:0]                                   phase_i,
    input logic                                                            lat_valid_i,
    input logic        [NUM_MODULES-1:0][NUM_LATENTS-1:0][LATENT_BITS-1:0] lat_latent_i,
    input logic        [NUM_MODULES-1:0][LATENT_BITS-1:0]                  lat_threshold_i,
    input frame_meta_t [NUM_MODULES-1:0]                                   lat_fmeta_i,
    input xing_meta_t                                                      lat_xmeta_i,
    input logic                                                            desc_valid_i,
    input pkt_desc_t   [NUM_MODULES-1:0]                                   desc_i,
    input xing_meta_t                                                      desc_xmeta_i
);
  localparam int unsigned LAT_PHASE = 9;
  localparam int unsigned DESC_DELAY = 2;  // (t+4, 9) to (t+5, 1)

  logic        [ DESC_DELAY-1:0]                                   lat_sr_q;
  logic                                                            running_q;
  logic        [NUM_MODULES-1:0][NUM_LATENTS-1:0][LATENT_BITS-1:0] latent_q;
  logic        [NUM_MODULES-1:0][LATENT_BITS-1:0]                  threshold_q;
  frame_meta_t [NUM_MODULES-1:0]                                   fmeta_q;
  xing_meta_t                                                      xmeta_q;
  logic                                                            paused;

  // Phase restart: latents and descriptors in flight are dropped; from the new lock's first
  // latents (4, 9) on, the checks run as after reset.
  trl_sva_relock #(
      .RESUME_XING (4),
      .RESUME_PHASE(LAT_PHASE)
  ) u_relock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .locked_i(locked_i),
      .phase_i (phase_i),
      .paused_o(paused)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || paused) begin
      lat_sr_q <= '0;
      running_q <= 1'b0;
      latent_q <= '0;
      threshold_q <= '0;
      fmeta_q <= '0;
      xmeta_q <= '0;
    end else begin
      lat_sr_q <= {lat_sr_q[DESC_DELAY-2:0], lat_valid_i};
      if (lat_valid_i) begin
        running_q <= 1'b1;
        latent_q <= lat_latent_i;
        threshold_q <= lat_threshold_i;
        fmeta_q <= lat_fmeta_i;
        xmeta_q <= lat_xmeta_i;
      end
    end
  end

  // Bit m set when descriptor m does not follow from the latched latents and metadata.
  function automatic logic [NUM_MODULES-1:0] map_bad(
      input pkt_desc_t [NUM_MODULES-1:0] desc,
      input logic [NUM_MODULES-1:0][NUM_LATENTS-1:0][LATENT_BITS-1:0] lat,
      input logic [NUM_MODULES-1:0][LATENT_BITS-1:0] thr,
      input frame_meta_t [NUM_MODULES-1:0] fmeta, input logic report_corrected);
    logic [NUM_MODULES-1:0] bad;
    bad = '0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (desc[m].latent != lat[m]) bad[m] = 1'b1;
      for (int n = 0; n < NUM_LATENTS; n++) begin
        if (desc[m].present[n] != (lat[m][n] > thr[m])) bad[m] = 1'b1;
      end
      if (desc[m].header_only != (fmeta[m].quarantined || fmeta[m].poison)) bad[m] = 1'b1;
      if (desc[m].c_flag != (report_corrected && fmeta[m].corrected)) bad[m] = 1'b1;
    end
    return bad;
  endfunction

  a_lat_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused)
      lat_valid_i |-> locked_i && phase_i == PHASE_BITS'(LAT_PHASE))
  else $error("lat.valid on phase %0d, locked %0d", phase_i, locked_i);

  a_lat_every_xing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused)
      running_q && phase_i == PHASE_BITS'(LAT_PHASE) |-> lat_valid_i)
  else $error("lat.valid missing in a crossing");

  a_desc_after_lat :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused) desc_valid_i == lat_sr_q[DESC_DELAY-1])
  else $error("desc.valid %0d, lat.valid two cycles ago %0d", desc_valid_i, lat_sr_q[DESC_DELAY-1]);

  a_desc_xmeta :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused) desc_valid_i |-> desc_xmeta_i == xmeta_q)
  else $error("desc.xmeta differs from lat.xmeta");

  a_desc_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni || paused) desc_valid_i |-> map_bad(
      desc_i, latent_q, threshold_q, fmeta_q, xmeta_q.report_corrected
  ) == '0)
  else
    $error(
        "descriptor does not follow from the latents, modules %b",
        map_bad(
            desc_i, latent_q, threshold_q, fmeta_q, xmeta_q.report_corrected
        )
    );
endmodule
