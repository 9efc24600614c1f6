// Reset voter: 2-of-3 majority of the three synchronized resets. One instance per reset domain
// (each TMR copy, and the single-copy datapath), so one upset reaches at most one domain.
// keep_hierarchy keeps the four instances apart: merged, one voter would reset every copy.
(* keep_hierarchy *)
module trl_rst_vote
  import trl_pkg::*;
(
    input  tmr_rst_t rst_ni,  // the three synchronizer outputs, active low
    output logic     rst_no
);
  (* keep *) logic voted;

  // Reset asserted (low) when at least two synchronizers say so.
  assign voted  = (rst_ni[0] & rst_ni[1]) | (rst_ni[1] & rst_ni[2]) | (rst_ni[0] & rst_ni[2]);
  assign rst_no = voted;
endmodule
