// Reset synchronizer wrapper: rst_ni is asynchronous at the port; the core sees it two flops later.
module trl_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);
  logic [1:0] sync_q;

  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[0], rst_ni};
  end
  assign rst_no = sync_q[1];
endmodule
