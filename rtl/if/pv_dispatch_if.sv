// Dispatch from the issue queue into the dispatch queue, also seen by commit.
interface pv_dispatch_if;
  import pv_pkg::*;

  logic              valid;
  logic              ready;  // a queue entry is free, or the instruction takes none
  logic [SLOT_W-1:0] alloc_slot;  // slot the next slotted instruction will get
  logic [ MID_W-1:0] alloc_mid;  // its memory id, alloc_slot with the wrap bit
  uop_t              uop;  // uop.slot equals alloc_slot when uop.no_slot is clear

  modport issue(output valid, output uop, input ready, input alloc_slot);
  modport seq(input valid, input uop, output ready, output alloc_slot, output alloc_mid);
  modport mon(input valid, input uop, input ready, input alloc_slot, input alloc_mid);
endinterface
