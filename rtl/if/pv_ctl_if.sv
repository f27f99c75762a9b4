// Window state, squash and interrupt stop broadcast by commit.
interface pv_ctl_if;
  import pv_pkg::*;

  // WINDOW
  logic [  SLOT_W:0] head_ptr;  // oldest allocated slot, with wrap bit
  logic [  SLOT_W:0] tail_ptr;  // next slot to allocate, with wrap bit
  logic              oldest_uc_valid;  // at least one slot is uncommitted
  logic [SLOT_W-1:0] oldest_uc_slot;  // oldest uncommitted slot
  logic [ SLOTS-1:0] committed;  // slot has committed in full

  // SQUASH
  // squash_mask holds the trapping or stopped slot and every younger one.
  logic              squash_valid;
  logic [SLOT_W-1:0] squash_slot;
  logic [ SLOTS-1:0] squash_mask;

  // INTERRUPT STOP
  // The unit running stop_slot stops at its next element-group boundary and
  // completes with cpl.stopped set.
  logic              stop_valid;
  logic [SLOT_W-1:0] stop_slot;

  modport commit(
      output head_ptr,
      input tail_ptr,
      output oldest_uc_valid,
      output oldest_uc_slot,
      output committed,
      output squash_valid,
      output squash_slot,
      output squash_mask,
      output stop_valid,
      output stop_slot
  );
  modport seq(
      input head_ptr,
      output tail_ptr,
      input oldest_uc_valid,
      input oldest_uc_slot,
      input committed,
      input squash_valid,
      input squash_slot,
      input squash_mask,
      input stop_valid,
      input stop_slot
  );
  modport unit(
      input head_ptr,
      input tail_ptr,
      input oldest_uc_valid,
      input oldest_uc_slot,
      input committed,
      input squash_valid,
      input squash_slot,
      input squash_mask,
      input stop_valid,
      input stop_slot
  );
endinterface
