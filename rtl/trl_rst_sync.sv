// Reset synchronizer wrapper: rst_ni is asynchronous at the port; the core sees it two flops later.
// Three of these are voted 2-of-3 (trl_rst_vote); keep stops synthesis from merging them.
(* keep_hierarchy *)
module trl_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);
  (* keep *) logic [1:0] sync_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[0], rst_ni};
  end
  assign rst_no = sync_q[1];
endmodule
