// Register file write ports, one per bank, driven by the sequencer.
//
// The sequencer presents a write in the cycle after its grant. A normal write
// merges data into the word under byte enables. A raw write
// stores the codewords given, for undo restore. When log is set the old
// codewords of the group are sent to the undo log, at most two cycles after the
// write is presented.
interface pv_vrf_wr_if;
  import pv_pkg::*;

  logic [BANKS-1:0]                       valid;
  logic [BANKS-1:0][ ROW_W-1:0]           row;
  logic [BANKS-1:0][  DLEN-1:0]           data;
  logic [BANKS-1:0][DLEN_B-1:0]           be;
  logic [BANKS-1:0][ LANES-1:0]           poison;
  logic [BANKS-1:0]                       raw;
  logic [BANKS-1:0][ LANES-1:0][CW_W-1:0] raw_cw;
  logic [BANKS-1:0]                       log;
  logic [BANKS-1:0][SLOT_W-1:0]           slot;

  modport seq(
      output valid,
      output row,
      output data,
      output be,
      output poison,
      output raw,
      output raw_cw,
      output log,
      output slot
  );
  modport vrf(
      input valid,
      input row,
      input data,
      input be,
      input poison,
      input raw,
      input raw_cw,
      input log,
      input slot
  );
  modport mon(
      input valid,
      input row,
      input data,
      input be,
      input poison,
      input raw,
      input raw_cw,
      input log,
      input slot
  );
endinterface
