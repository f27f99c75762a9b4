// Undo log reservation, capture and restore traffic.
interface pv_undo_if;
  import pv_pkg::*;

  localparam int CNT_W = $clog2(UNDO_DEPTH + 1);

  // RESERVATION (sequencer, at the write grant)
  logic [BANKS-1:0]                       alloc;
  logic [CNT_W-1:0]                       free_count;  // entries neither used nor reserved

  // CAPTURE (register file, old codewords of a logged write)
  logic [BANKS-1:0]                       cap_valid;
  logic [BANKS-1:0][SLOT_W-1:0]           cap_slot;
  logic [BANKS-1:0][ GRP_W-1:0]           cap_grp;
  logic [BANKS-1:0][ LANES-1:0][CW_W-1:0] cap_cw;

  // RESTORE (commit, youngest entry first, through the sequencer's write arbiter)
  logic                                   rst_valid;
  logic                                   rst_ready;
  logic [GRP_W-1:0]                       rst_grp;
  logic [LANES-1:0][  CW_W-1:0]           rst_cw;

  modport seq(
      output alloc,
      input free_count,
      input rst_valid,
      output rst_ready,
      input rst_grp,
      input rst_cw
  );
  modport vrf(output cap_valid, output cap_slot, output cap_grp, output cap_cw);
  modport commit(
      input alloc,
      output free_count,
      input cap_valid,
      input cap_slot,
      input cap_grp,
      input cap_cw,
      output rst_valid,
      input rst_ready,
      output rst_grp,
      output rst_cw
  );
endinterface
