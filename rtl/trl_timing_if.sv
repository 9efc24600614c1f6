// Timing from trl_fc to every unit: phase, crossing slot and the per-crossing fast-command event.
interface trl_timing_if;
  import trl_pkg::*;

  logic                  locked;      // from phase 1 of the locking crossing until reset or a phase trip
  logic [PHASE_BITS-1:0] phase;       // 0..9; 0 while unlocked and on the locking cycle; 15 on a forced value
  logic                  xing_start;  // locked && phase == 0
  logic [SLOT_BITS-1:0]  xing_slot;   // current crossing number mod 16 (crossing 0 = lock)
  // Event of aligned crossing k, held from phase 1 of crossing k+1 to phase 0 of crossing k+2.
  // report_corrected is left 0 here; trl_in fills it from CTRL at the stamp.
  xing_meta_t            evt;
  // With xing_start of crossing k+1 (step k of the context store): crossing k is an orbit
  // boundary (BC(k) == 0, and a BCR applied since the last restart), from the event
  // being computed in that cycle (evt shows it from the next cycle).
  logic                  bc_zero_next;

  modport fc(
      output locked,
      output phase,
      output xing_start,
      output xing_slot,
      output evt,
      output bc_zero_next
  );
  modport unit(
      input locked,
      input phase,
      input xing_start,
      input xing_slot,
      input evt,
      input bc_zero_next
  );
endinterface
