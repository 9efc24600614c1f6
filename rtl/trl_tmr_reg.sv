// Triplicated self-correcting register: three copies, a majority voter, and a mismatch flag.
// Each copy reloads the voted value every cycle, so a single upset is gone one cycle later.
module trl_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,       // load d_i, else hold the voted value
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,        // voted
    output logic             mismatch_o  // copies disagree in this cycle
);
  localparam int unsigned COPIES = 3;

  logic [WIDTH-1:0] copy_q[COPIES];
  logic [WIDTH-1:0] voted;

  assign voted = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);
  assign q_o = voted;
  assign mismatch_o = |((copy_q[0] ^ copy_q[1]) | (copy_q[1] ^ copy_q[2]));

  for (genvar i = 0; i < COPIES; i++) begin : g_copy
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        copy_q[i] <= RESET_VALUE;
      end else if (en_i) begin
        copy_q[i] <= d_i;
      end else begin
        copy_q[i] <= voted;
      end
    end
  end
endmodule
