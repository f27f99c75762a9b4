// Memory instructions handed to the load-store unit as they enter the dispatch queue.
interface pv_mdisp_if;
  import pv_pkg::*;

  logic             valid;
  logic             ready;
  uop_t             uop;
  logic [MID_W-1:0] mid;  // uop.slot is its low part

  modport seq(output valid, output uop, output mid, input ready);
  modport lsu(input valid, input uop, input mid, output ready);
  modport mon(input valid, input uop, input mid, input ready);
endinterface
