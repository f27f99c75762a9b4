// Window state, squash and interrupt stop broadcast by commit.
interface pv_ctl_if;
  import pv_pkg::*;

  localparam int DQ_CNT_W = $clog2(DQ_DEPTH + 1);

  // WINDOW
  logic [    SLOT_W:0]             head_ptr;  // oldest allocated slot, with wrap bit
  logic [    SLOT_W:0]             tail_ptr;  // next slot to allocate, with wrap bit
  logic                            oldest_uc_valid;  // at least one slot is uncommitted
  logic [  SLOT_W-1:0]             oldest_uc_slot;  // oldest uncommitted slot
  logic [   SLOTS-1:0]             committed;  // slot has committed in full
  logic [   SLOTS-1:0][SLOT_W-1:0] head_age;  // age of each slot from head_ptr, from a register
  logic [   SLOTS-1:0][ SLOTS-1:0] older;  // older[s][t]: slot t is older than slot s, the same

  // SQUASH
  // squash_mask holds the trapping or stopped slot and every younger one.
  logic                            squash_valid;
  logic [  SLOT_W-1:0]             squash_slot;
  logic [   SLOTS-1:0]             squash_mask;

  // A trap taken in the dispatch queue squashes only the entries behind the
  // trapping one, which keeps its entry when it still has elements to write.
  logic                            squash_queued;
  logic [DQ_CNT_W-1:0]             squash_dq_keep;  // dispatch queue entries left
  logic [    MIDS-1:0]             squash_mids;  // memory ids the squash removes
  logic                            enter_hold;  // no window entry while a trap is taken

  // INTERRUPT STOP
  // The unit running stop_slot stops at its next element-group boundary and
  // completes with cpl.stopped set. The stop comes from registers, a cycle
  // after the commit point asks for it. stop_mid names the stopped access in
  // the window or in the dispatch queue, and stop_slot is the slot that it
  // holds or will take.
  logic                            stop_valid;
  logic [  SLOT_W-1:0]             stop_slot;
  logic [   MID_W-1:0]             stop_mid;  // memory id of the stopped instruction, queued or not

  modport commit(
      output head_ptr,
      output head_age,
      output older,
      input tail_ptr,
      output oldest_uc_valid,
      output oldest_uc_slot,
      output committed,
      output squash_valid,
      output squash_slot,
      output squash_mask,
      output squash_queued,
      output squash_dq_keep,
      output squash_mids,
      output enter_hold,
      output stop_valid,
      output stop_slot,
      output stop_mid
  );
  modport seq(
      input head_ptr,
      input head_age,
      input older,
      output tail_ptr,
      input oldest_uc_valid,
      input oldest_uc_slot,
      input committed,
      input squash_valid,
      input squash_slot,
      input squash_mask,
      input squash_queued,
      input squash_dq_keep,
      input squash_mids,
      input enter_hold,
      input stop_valid,
      input stop_slot,
      input stop_mid
  );
  modport unit(
      input head_ptr,
      input head_age,
      input older,
      input tail_ptr,
      input oldest_uc_valid,
      input oldest_uc_slot,
      input committed,
      input squash_valid,
      input squash_slot,
      input squash_mask,
      input squash_queued,
      input squash_dq_keep,
      input squash_mids,
      input enter_hold,
      input stop_valid,
      input stop_slot,
      input stop_mid
  );
endinterface
