// Frame hand-over trl_in -> trl_mac: the 48 activations of every module for one aligned crossing.
interface trl_act_if;
  import trl_pkg::*;

  logic                                               valid;  // one cycle: phase 1 of crossing t+2
  logic                                               valid_next;  // valid of the next cycle
  logic [NUM_MODULES-1:0][NUM_CELLS-1:0][ACT_BITS-1:0] act;
  frame_meta_t [NUM_MODULES-1:0]                      fmeta;  // poison and corrected are 0 here
  xing_meta_t                                         xmeta;

  modport src(output valid, output valid_next, output act, output fmeta, output xmeta);
  modport dst(input valid, input valid_next, input act, input fmeta, input xmeta);
endinterface
