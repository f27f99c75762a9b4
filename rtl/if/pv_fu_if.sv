// Instruction handoff from a sequencer queue to one functional unit.
interface pv_fu_if;
  import pv_pkg::*;

  logic valid;
  logic ready;
  uop_t uop;

  modport seq(output valid, output uop, input ready);
  modport fu(input valid, input uop, output ready);
  modport mon(input valid, input uop, input ready);
endinterface
