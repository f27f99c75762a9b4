// Write-back queue of a functional unit, reserved in program order, filled by index and written from a head register.
module pv_common_wbq
  import pv_pkg::*;
#(
    parameter int DEPTH = 8,
    parameter int FILLS = 1,
    parameter int FLAG_W = 1,  // 1 for vxsat, 5 for fflags
    parameter bit RUN_FLAGS = 1'b0,  // flags gather here over the entries of an instruction
    parameter bit SCALAR = 1'b0,  // completions carry the low word of the entry as a scalar
    localparam int IDX_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_i,
    input  logic                                 reserve_i,
    input  logic        [SLOT_W-1:0]             reserve_slot_i,
    output logic        [ IDX_W-1:0]             reserve_index_o,
    output logic                                 room_o,
    input  logic        [ FILLS-1:0]             fill_i,
    input  logic        [ FILLS-1:0][ IDX_W-1:0] fill_index_i,
    input  logic        [ FILLS-1:0][ GRP_W-1:0] fill_grp_i,
    input  logic        [ FILLS-1:0][  DLEN-1:0] fill_data_i,
    input  logic        [ FILLS-1:0][DLEN_B-1:0] fill_be_i,
    input  logic        [ FILLS-1:0][ LANES-1:0] fill_poison_i,
    input  logic        [ FILLS-1:0]             fill_last_i,
    input  logic        [ FILLS-1:0]             fill_live_i,      // entry carries a register write
    input  logic        [ FILLS-1:0]             fill_ends_i,      // entry ends its instruction
    input  logic        [ FILLS-1:0]             fill_first_i,     // entry starts its instruction
    input  logic        [ FILLS-1:0][FLAG_W-1:0] fill_flags_i,
    input  logic        [ FILLS-1:0]             fill_scalar_i,
    input  logic        [ FILLS-1:0]             fill_trap_i,      // poisoned scalar
    input  logic                                 squash_valid_i,
    input  logic        [ SLOTS-1:0]             squash_mask_i,
           pv_wb_if.fu                           wb,
           pv_cpl_if.fu                          cpl
);

  typedef struct packed {
    logic [GRP_W-1:0]  grp;
    logic [DLEN-1:0]   data;
    logic [DLEN_B-1:0] be;
    logic [LANES-1:0]  poison;
    logic              last;
    logic              first;
    logic [FLAG_W-1:0] flags;
    logic              scalar;
    logic              trap;
  } entry_t;

  function automatic logic squashed(input logic [SLOT_W-1:0] slot);
    return squash_valid_i && squash_mask_i[slot];
  endfunction

  entry_t [DEPTH-1:0]             storage;
  logic   [DEPTH-1:0][SLOT_W-1:0] owner;
  logic   [DEPTH-1:0]             filled;
  logic   [DEPTH-1:0]             live;
  logic   [DEPTH-1:0]             ends;
  logic   [IDX_W-1:0]             wr_ptr;
  logic   [IDX_W-1:0]             rd_ptr;
  logic   [CNT_W-1:0]             count;

  assign reserve_index_o = wr_ptr;
  assign room_o          = count != CNT_W'(DEPTH);

  // NEXT ENTRY
  // The oldest entry is taken from storage, or from a fill port in the cycle
  // it is filled, so an empty queue adds no cycle.
  entry_t              next_entry;
  logic                next_filled;
  logic                next_live;
  logic                next_ends;
  logic   [SLOT_W-1:0] next_slot;
  logic                next_squashed;

  always_comb begin
    next_entry  = storage[rd_ptr];
    next_filled = filled[rd_ptr];
    next_live   = live[rd_ptr];
    next_ends   = ends[rd_ptr];
    for (int f = 0; f < FILLS; f++) begin
      if (!filled[rd_ptr] && fill_i[f] && fill_index_i[f] == rd_ptr) begin
        next_entry.grp    = fill_grp_i[f];
        next_entry.data   = fill_data_i[f];
        next_entry.be     = fill_be_i[f];
        next_entry.poison = fill_poison_i[f];
        next_entry.last   = fill_last_i[f];
        next_entry.first  = fill_first_i[f];
        next_entry.flags  = fill_flags_i[f];
        next_entry.scalar = fill_scalar_i[f];
        next_entry.trap   = fill_trap_i[f];
        next_filled       = 1'b1;
        next_live         = fill_live_i[f];
        next_ends         = fill_ends_i[f];
      end
    end
    next_slot     = owner[rd_ptr];
    next_squashed = squashed(next_slot);
  end

  // HEAD REGISTER
  logic                head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the start mark is read before the head
  entry_t              head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [SLOT_W-1:0] head_slot;
  logic                head_live;
  logic                head_ends;
  logic                head_squashed;
  logic                head_leave;
  logic                move;
  logic   [FLAG_W-1:0] flags_run;
  logic   [FLAG_W-1:0] flags_now;
  entry_t              head_next;

  assign head_squashed = squash_valid_i && squash_mask_i[head_slot];

  // Entries without a write (squashed steps and completion-only entries)
  // leave at once.
  assign head_leave = head_valid && (!head_live || wb.grant || head_squashed);
  assign move = (count != '0) && next_filled && (!head_valid || head_leave);
  assign flags_now     = (RUN_FLAGS && !next_entry.first) ? next_entry.flags | flags_run :
      next_entry.flags;

  always_comb begin
    head_next       = next_entry;
    head_next.flags = flags_now;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      head_valid <= 1'b0;
      flags_run  <= '0;
    end else begin
      if (move) head_valid <= 1'b1;
      else if (head_leave) head_valid <= 1'b0;
      if (move) flags_run <= flags_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      head      <= head_next;
      head_slot <= next_slot;
      head_live <= next_live && !next_squashed;
      head_ends <= next_ends && !next_squashed;
    end
  end

  // WRITE PORT
  assign wb.valid = head_valid && head_live && !head_squashed;
  assign wb.slot  = head_slot;
  assign wb.grp   = head.grp;
  assign wb.data  = head.data;
  assign wb.be    = head.be;
  assign wb.poison = head.poison;
  assign wb.last  = head.last;

  // FLAGS AND POINTERS
  // A squashed entry counts as filled, so a step killed before its result
  // arrives still leaves the queue in order.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
      filled <= '0;
      live   <= '0;
      ends   <= '0;
    end else begin
      if (squash_valid_i) begin
        for (int e = 0; e < DEPTH; e++) begin
          if (squash_mask_i[owner[e]]) begin
            filled[e] <= 1'b1;
            live[e]   <= 1'b0;
            ends[e]   <= 1'b0;
          end
        end
      end
      for (int f = 0; f < FILLS; f++) begin
        if (fill_i[f]) begin
          filled[fill_index_i[f]] <= 1'b1;
          live[fill_index_i[f]]   <= fill_live_i[f];
          ends[fill_index_i[f]]   <= fill_ends_i[f];
        end
      end
      if (reserve_i) begin
        filled[wr_ptr] <= 1'b0;
        wr_ptr         <= wr_ptr + 1'b1;
      end
      if (move) rd_ptr <= rd_ptr + 1'b1;
      count <= count + CNT_W'(reserve_i) - CNT_W'(move);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (reserve_i) owner[wr_ptr] <= reserve_slot_i;
    for (int f = 0; f < FILLS; f++) begin
      if (fill_i[f]) begin
        storage[fill_index_i[f]].grp    <= fill_grp_i[f];
        storage[fill_index_i[f]].data   <= fill_data_i[f];
        storage[fill_index_i[f]].be     <= fill_be_i[f];
        storage[fill_index_i[f]].poison <= fill_poison_i[f];
        storage[fill_index_i[f]].last   <= fill_last_i[f];
        storage[fill_index_i[f]].first  <= fill_first_i[f];
        storage[fill_index_i[f]].flags  <= fill_flags_i[f];
        storage[fill_index_i[f]].scalar <= fill_scalar_i[f];
        storage[fill_index_i[f]].trap   <= fill_trap_i[f];
      end
    end
  end

  // COMPLETION
  logic              cpl_fire;
  logic              cpl_valid_q;
  logic [SLOT_W-1:0] cpl_slot_q;
  logic [FLAG_W-1:0] cpl_flags_q;
  /* verilator lint_off UNUSEDSIGNAL */  // scalar results come from the permute unit only
  logic [  XLEN-1:0] cpl_scalar_q;
  logic              cpl_has_scalar_q;
  logic              cpl_trap_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cpl_fire = head_leave && head_ends && !head_squashed;

  always_ff @(posedge clk_i) begin
    if (rst_i) cpl_valid_q <= 1'b0;
    else cpl_valid_q <= cpl_fire;
  end

  always_ff @(posedge clk_i) begin
    if (cpl_fire) begin
      cpl_slot_q       <= head_slot;
      cpl_flags_q      <= head.flags;
      cpl_scalar_q     <= head.data[XLEN-1:0];
      cpl_has_scalar_q <= head.scalar;
      cpl_trap_q       <= head.scalar && head.trap;
    end
  end

  always_comb begin
    cpl.valid    = cpl_valid_q && !squashed(cpl_slot_q);
    cpl.cpl      = '0;
    cpl.cpl.slot = cpl_slot_q;
    if (FLAG_W == 5) cpl.cpl.fflags = 5'(cpl_flags_q);
    else cpl.cpl.vxsat = cpl_flags_q[0];
    if (SCALAR) begin
      cpl.cpl.has_scalar = cpl_has_scalar_q;
      cpl.cpl.scalar     = cpl_scalar_q;
      cpl.cpl.trap       = cpl_trap_q;
      cpl.cpl.cause      = cpl_trap_q ? CAUSE_HW_ERROR : '0;
    end
  end

endmodule
