// Frame hand-over trl_mac -> trl_fmt: twelve latents and the threshold of every module.
interface trl_lat_if;
  import trl_pkg::*;

  logic                                                   valid;  // one cycle: phase 9 of crossing t+4
  logic [NUM_MODULES-1:0][NUM_LATENTS-1:0][LATENT_BITS-1:0] latent;
  logic [NUM_MODULES-1:0][LATENT_BITS-1:0]                threshold;
  frame_meta_t [NUM_MODULES-1:0]                          fmeta;  // poison, corrected gathered
  xing_meta_t                                             xmeta;

  modport src(output valid, output latent, output threshold, output fmeta, output xmeta);
  modport dst(input valid, input latent, input threshold, input fmeta, input xmeta);
endinterface
