// Frame hand-over trl_fmt -> trl_pack: one packet descriptor per module.
interface trl_desc_if;
  import trl_pkg::*;

  logic                        valid;  // one cycle: phase 1 of crossing t+5
  pkt_desc_t [NUM_MODULES-1:0] desc;
  xing_meta_t                  xmeta;

  modport src(output valid, output desc, output xmeta);
  modport dst(input valid, input desc, input xmeta);
endinterface
