// Triplicated self-correcting register: three copies, a majority voter, and a mismatch flag.
// Each copy reloads the voted value every cycle, so a single upset is gone one cycle later.
// Copy i has its own reset rst_ni[i], so one upset in the reset tree resets at most one copy.
// keep and keep_hierarchy stop synthesis from merging the copies (equal inputs) into one flop.
(* keep_hierarchy *)
module trl_tmr_reg
  import trl_pkg::*;
#(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic                 clk_i,
    input  tmr_rst_t             rst_ni,
    input  logic                 en_i,       // load d_i, else hold the voted value
    input  logic     [WIDTH-1:0] d_i,
    output logic     [WIDTH-1:0] q_o,        // voted
    output logic                 mismatch_o  // copies disagree in this cycle
);
  // Packed, so each copy is its own flop cell rather than a memory row.
  (* keep *) logic [TMR_COPIES-1:0][WIDTH-1:0] copy_q;
  (* keep *) logic [WIDTH-1:0] voted;

  assign voted = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);
  assign q_o = voted;
  assign mismatch_o = |((copy_q[0] ^ copy_q[1]) | (copy_q[1] ^ copy_q[2]));

  for (genvar i = 0; i < TMR_COPIES; i++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (!rst_ni[i]) begin
        copy_q[i] <= RESET_VALUE;
      end else if (en_i) begin
        copy_q[i] <= d_i;
      end else begin
        copy_q[i] <= voted;
      end
    end
  end
endmodule
