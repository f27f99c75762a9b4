// Undo log of register groups overwritten in the shadow of an uncommitted instruction.
module pv_commit_undo
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    pv_undo_if.commit undo,

    // WINDOW STATE
    input logic [ SLOTS-1:0] slot_alloc_i,       // slot is allocated
    input logic [ SLOTS-1:0] slot_committed_i,
    input logic              oldest_uc_valid_i,
    input logic [SLOT_W-1:0] oldest_uc_slot_i,

    // RESTORE AFTER A SQUASH
    input  logic             keep_i,         // hold entries of keep_mask_i until restored
    input  logic [SLOTS-1:0] keep_mask_i,
    input  logic             restore_en_i,
    output logic             restore_done_o
);

  localparam int CNT_W = $clog2(UNDO_DEPTH + 1);
  localparam int IDX_W = $clog2(UNDO_DEPTH);

  // ENTRIES
  logic [UNDO_DEPTH-1:0]                           entry_valid;
  logic [UNDO_DEPTH-1:0][    SLOT_W-1:0]           entry_slot;
  logic [UNDO_DEPTH-1:0][     GRP_W-1:0]           entry_grp;
  logic [UNDO_DEPTH-1:0][     LANES-1:0][CW_W-1:0] entry_cw;
  logic [UNDO_DEPTH-1:0][UNDO_DEPTH-1:0]           entry_newer;  // [i][j]: i captured after j
  logic [     CNT_W-1:0]                           reserved;  // reservations awaiting capture
  logic [     CNT_W-1:0]                           free_count;

  // CAPTURE FILTER
  // A capture is kept only while its writer can still be squashed. A writer
  // that has committed, or has left the window and been replaced within the
  // capture delay, must not leave an entry behind for the next occupant. The
  // filter gates only the valid bit, so the window head stays out of the
  // write enables of the codeword storage.
  logic [     BANKS-1:0]                           cap_store;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      cap_store[b] = undo.cap_valid[b] &&
          ((slot_alloc_i[undo.cap_slot[b]] && !slot_committed_i[undo.cap_slot[b]] &&
            !(oldest_uc_valid_i && oldest_uc_slot_i == undo.cap_slot[b])) ||
           (keep_i && keep_mask_i[undo.cap_slot[b]]));
    end
  end

  // CAPTURE PLACEMENT
  // Bank 0 takes the first free entry and bank 1 the next one, so a bank 1
  // capture counts as younger than a bank 0 capture of the same cycle.
  logic [UNDO_DEPTH-1:0]            free_entries;
  logic [     IDX_W-1:0]            first_free;
  logic [     IDX_W-1:0]            second_free;
  logic [     BANKS-1:0][IDX_W-1:0] cap_index;

  always_comb begin
    free_entries = ~entry_valid;
    first_free   = '0;
    second_free  = '0;
    for (int i = UNDO_DEPTH - 1; i >= 0; i--) begin
      if (free_entries[i]) first_free = IDX_W'(i);
    end
    for (int i = UNDO_DEPTH - 1; i >= 0; i--) begin
      if (free_entries[i] && IDX_W'(i) != first_free) second_free = IDX_W'(i);
    end
    cap_index[0] = first_free;
    cap_index[1] = undo.cap_valid[0] ? second_free : first_free;
  end

  // RELEASE
  // An entry is no longer needed once its writer commits or becomes the oldest
  // uncommitted slot. Entries of slots that are no longer allocated are stale
  // unless a squash keeps them for the restore.
  logic [UNDO_DEPTH-1:0] release_entry;

  always_comb begin
    for (int i = 0; i < UNDO_DEPTH; i++) begin
      release_entry[i] = entry_valid[i] &&
          (slot_committed_i[entry_slot[i]] ||
           (oldest_uc_valid_i && oldest_uc_slot_i == entry_slot[i]) ||
           (!slot_alloc_i[entry_slot[i]] && !(keep_i && keep_mask_i[entry_slot[i]])));
    end
  end

  // YOUNGEST RESTORABLE ENTRY
  logic [UNDO_DEPTH-1:0] candidate;
  logic [UNDO_DEPTH-1:0] youngest;
  logic                  restore_fire;

  always_comb begin
    for (int i = 0; i < UNDO_DEPTH; i++) begin
      candidate[i] = entry_valid[i] && keep_mask_i[entry_slot[i]];
    end
    for (int i = 0; i < UNDO_DEPTH; i++) begin
      youngest[i] = candidate[i];
      for (int j = 0; j < UNDO_DEPTH; j++) begin
        if (j != i && candidate[j] && !entry_newer[i][j]) youngest[i] = 1'b0;
      end
    end
  end

  always_comb begin
    undo.rst_grp = '0;
    undo.rst_cw  = '0;
    for (int i = 0; i < UNDO_DEPTH; i++) begin
      if (youngest[i]) begin
        undo.rst_grp = undo.rst_grp | entry_grp[i];
        undo.rst_cw  = undo.rst_cw | entry_cw[i];
      end
    end
  end

  assign undo.rst_valid = restore_en_i && (|candidate);
  assign restore_fire   = undo.rst_valid && undo.rst_ready;
  assign restore_done_o = !(|candidate);

  // ENTRY STATE
  logic [UNDO_DEPTH-1:0] valid_next;

  always_comb begin
    valid_next = entry_valid & ~release_entry;
    if (restore_fire) valid_next = valid_next & ~youngest;
    for (int b = 0; b < BANKS; b++) begin
      if (cap_store[b]) valid_next[cap_index[b]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      entry_valid <= '0;
      entry_newer <= '0;
    end else begin
      entry_valid <= valid_next;
      for (int b = 0; b < BANKS; b++) begin
        if (undo.cap_valid[b]) begin
          for (int j = 0; j < UNDO_DEPTH; j++) begin
            entry_newer[cap_index[b]][j] <= (IDX_W'(j) != cap_index[b]);
            entry_newer[j][cap_index[b]] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BANKS; b++) begin
      if (undo.cap_valid[b]) begin
        entry_slot[cap_index[b]] <= undo.cap_slot[b];
        entry_grp[cap_index[b]]  <= undo.cap_grp[b];
        entry_cw[cap_index[b]]   <= undo.cap_cw[b];
      end
    end
  end

  // RESERVATION COUNT
  // free_count is computed from registered occupancy only, so it lags releases
  // by a cycle and counts a capture that is dropped as used for that cycle.
  // Both err on the safe side and keep the window head out of this path.
  // The sums without this cycle's reservations are formed first, and the
  // reservations, which come last from the write grant, only pick one of them.
  logic [CNT_W-1:0] used;
  logic [CNT_W-1:0] cap_count;
  logic [BANKS:0][CNT_W-1:0] reserved_next;  // by the number of reservations
  logic [BANKS:0][CNT_W-1:0] free_next;
  logic [$clog2(BANKS+1)-1:0] alloc_count;

  always_comb begin
    used        = '0;
    alloc_count = '0;
    cap_count   = '0;
    for (int i = 0; i < UNDO_DEPTH; i++) used = used + CNT_W'(entry_valid[i]);
    for (int b = 0; b < BANKS; b++) begin
      alloc_count = alloc_count + ($clog2(BANKS + 1))'(undo.alloc[b]);
      cap_count   = cap_count + CNT_W'(undo.cap_valid[b]);
    end
    for (int n = 0; n <= BANKS; n++) begin
      reserved_next[n] = reserved - cap_count + CNT_W'(n);
      free_next[n]     = CNT_W'(UNDO_DEPTH) - used - reserved - CNT_W'(n);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      reserved   <= '0;
      free_count <= CNT_W'(UNDO_DEPTH);
    end else begin
      reserved   <= reserved_next[alloc_count];
      free_count <= free_next[alloc_count];
    end
  end

  assign undo.free_count = free_count;

endmodule
