// Register write-back of one functional unit, granted by the sequencer.
//
// The request holds until granted. A grant means the write-after-write and
// write-after-read checks passed, the bank write port is taken and, when the
// slot is not the oldest uncommitted one, an undo entry is reserved.
interface pv_wb_if;
  import pv_pkg::*;

  logic              valid;
  logic              grant;
  logic [SLOT_W-1:0] slot;
  logic [ GRP_W-1:0] grp;
  logic [  DLEN-1:0] data;
  logic [DLEN_B-1:0] be;  // byte enables, disabled bytes keep the old value
  logic [ LANES-1:0] poison;  // per lane word
  logic              last;  // last write of this group by this slot

  modport fu(
      output valid,
      output slot,
      output grp,
      output data,
      output be,
      output poison,
      output last,
      input grant
  );
  modport seq(
      input valid,
      input slot,
      input grp,
      input data,
      input be,
      input poison,
      input last,
      output grant
  );
  modport mon(
      input valid,
      input slot,
      input grp,
      input data,
      input be,
      input poison,
      input last,
      input grant
  );
endinterface
