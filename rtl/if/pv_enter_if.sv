// Dispatch-queue head taking its window slot, seen by commit.
interface pv_enter_if;
  import pv_pkg::*;

  logic             valid;
  uop_t             uop;  // uop.slot is the slot taken
  logic [MID_W-1:0] mid;

  modport seq(output valid, output uop, output mid);
  modport mon(input valid, input uop, input mid);
endinterface
