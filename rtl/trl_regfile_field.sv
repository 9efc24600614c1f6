// One register-file field: triplicated storage, written when the pending write commits to it.
module trl_regfile_field
  import trl_pkg::*;
#(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic                 clk_i,
    input  tmr_rst_t             rst_ni,     // one reset per copy
    input  logic                 commit_i,   // the pending write commits to this field
    input  logic     [WIDTH-1:0] data_i,
    output logic     [WIDTH-1:0] q_o,        // voted, in force
    output logic                 mismatch_o
);
  trl_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (commit_i),
      .d_i       (data_i),
      .q_o       (q_o),
      .mismatch_o(mismatch_o)
  );
endmodule
