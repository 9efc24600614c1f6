// Simulation model of the platform's 1R1W fakeregfile_128x64 on its .lib pins (the platform's own
// Verilog model has other pins). Read data registered, held while ren_in is low, as trl_ram_1r1w.
module fakeregfile_128x64 (
    input             rclk,
    input             ren_in,
    input      [ 6:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);
  reg [63:0] mem[0:127];  // unknown until written, like every flop of the X-start

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end
endmodule
