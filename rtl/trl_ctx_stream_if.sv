// Context stream trl_ctx -> trl_mac and module state trl_ctx -> trl_in.
// In a cycle of phase p every bank presents its row (p - STREAM_LAT) mod 10, decoded and corrected.
// Each module has two views of that row: the layer-1 view (word 0 and the parameter word) and the
// layer-2 view (words 1..16 and the parameter word). A view shows the staging bank only when its
// select is high and the triplicated commit state names the module as target; otherwise its own bank.
interface trl_ctx_stream_if;
  import trl_pkg::*;

  logic [ROW_BITS-1:0] row;  // row presented in this cycle
  // consumer -> ctx, same cycle as the data
  logic [NUM_MODULES-1:0] l1_sel_staging;
  logic [NUM_MODULES-1:0] l2_sel_staging;
  // ctx -> consumer: layer-1 view
  logic [NUM_MODULES-1:0][DATA_BITS-1:0] l1_word;   // word 0
  logic [NUM_MODULES-1:0][DATA_BITS-1:0] l1_param;  // word 17
  logic [NUM_MODULES-1:0][1:0]           l1_corr;   // [0] word 0, [1] word 17
  logic [NUM_MODULES-1:0][1:0]           l1_uncorr;
  // ctx -> consumer: layer-2 view
  logic [NUM_MODULES-1:0][CTX_L2_WORDS-1:0][DATA_BITS-1:0] l2_word;  // words 1..16
  logic [NUM_MODULES-1:0][DATA_BITS-1:0]                   l2_param;  // word 17
  logic [NUM_MODULES-1:0][CTX_L2_WORDS:0]                  l2_corr;   // [15:0] words 1..16, [16] word 17
  logic [NUM_MODULES-1:0][CTX_L2_WORDS:0]                  l2_uncorr;
  // module state, voted, for the frame stamp
  logic [NUM_MODULES-1:0] quarantined;
  logic [NUM_MODULES-1:0] sel_staging;  // new frames of the module read staging

  modport ctx(
      output row,
      input l1_sel_staging,
      input l2_sel_staging,
      output l1_word,
      output l1_param,
      output l1_corr,
      output l1_uncorr,
      output l2_word,
      output l2_param,
      output l2_corr,
      output l2_uncorr,
      output quarantined,
      output sel_staging
  );
  modport mac(
      input row,
      output l1_sel_staging,
      output l2_sel_staging,
      input l1_word,
      input l1_param,
      input l1_corr,
      input l1_uncorr,
      input l2_word,
      input l2_param,
      input l2_corr,
      input l2_uncorr
  );
  modport in(input quarantined, input sel_staging);
endinterface
