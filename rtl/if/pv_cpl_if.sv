// Completion report of one instruction by a functional unit.
//
// Sent once per slot, after the last register write of the slot has been
// granted. Commit and the sequencer always accept it.
interface pv_cpl_if;
  import pv_pkg::*;

  logic valid;
  cpl_t cpl;

  modport fu(output valid, output cpl);
  modport sink(input valid, input cpl);
endinterface
