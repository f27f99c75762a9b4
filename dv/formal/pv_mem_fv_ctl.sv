// Formal environment of the memory side: reset, the window and the memory ids a squash kills.
module pv_mem_fv_ctl
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    input logic [ SLOT_W:0] head_ptr_i,
    input logic [ SLOT_W:0] tail_ptr_i,
    input logic [SLOTS-1:0] committed_i,
    input logic             squash_valid_i,
    input logic [SLOTS-1:0] squash_mask_i,
    input logic             squash_queued_i,
    input logic [MID_W-1:0] squash_from_i,    // first queued id it kills, counted from the tail

    output logic [MIDS-1:0] killed_o
);

  // RESET
  // The proof starts in reset and reset is not raised again.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (rst_i);
    end else begin
      assume (!rst_i);
    end
  end

  // POINTERS
  // The window is empty after reset. The head only retires slots of the
  // window. The tail takes at most one slot a cycle, or falls back into the
  // window after a squash there.
  logic [MID_W-1:0] head_q;
  logic [MID_W-1:0] tail_q;
  logic             squash_q;

  always_ff @(posedge clk_i) begin
    head_q   <= head_ptr_i;
    tail_q   <= tail_ptr_i;
    squash_q <= squash_valid_i && !squash_queued_i && !rst_i;
  end

  always_comb begin
    if (init_q) begin
      assume (head_ptr_i == '0 && tail_ptr_i == '0);
    end
    if (!rst_i && !init_q) begin
      assume (MID_W'(head_ptr_i - head_q) <= MID_W'(tail_q - head_q));
      if (squash_q) begin
        assume (MID_W'(tail_ptr_i - head_ptr_i) <= MID_W'(tail_q - head_ptr_i));
      end else begin
        assume (MID_W'(tail_ptr_i - tail_q) <= MID_W'(1));
      end
    end
  end

  // KILLED IDS
  // A squash in the window kills the squashed slots and every queued id. A
  // trap taken in the dispatch queue kills the queued ids from squash_from on
  // and no slot of the window. An id that leaves the window in the squash
  // cycle is never named, because it can still own buffer space.
  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      logic [MID_W-1:0] mid;
      logic             left;
      mid  = MID_W'(m);
      left = MID_W'(mid - head_q) < MID_W'(head_ptr_i - head_q);
      if (MID_W'(mid - head_ptr_i) < MID_W'(tail_ptr_i - head_ptr_i)) begin
        killed_o[m] = squash_valid_i && !squash_queued_i && squash_mask_i[m%SLOTS];
      end else begin
        killed_o[m] = squash_valid_i && !left &&
            (!squash_queued_i || MID_W'(mid - tail_ptr_i) >= squash_from_i);
      end
    end
  end

  // WINDOW
  // The window is a ring of SLOTS. A squash in the window removes a slot and
  // every younger one, and never a committed slot.
  always_comb begin
    if (!rst_i) begin
      assume (MID_W'(tail_ptr_i - head_ptr_i) <= MID_W'(SLOTS));
      for (int s = 0; s < SLOTS; s++) begin
        if (squash_valid_i && squash_mask_i[s]) assume (!committed_i[s]);
      end
      for (int age = 0; age < SLOTS - 1; age++) begin
        logic [SLOT_W-1:0] slot;
        slot = SLOT_W'(head_ptr_i) + SLOT_W'(age);
        if (squash_valid_i && !squash_queued_i && squash_mask_i[slot] &&
            MID_W'(age + 1) < MID_W'(tail_ptr_i - head_ptr_i)) begin
          assume (squash_mask_i[slot+1'b1]);
        end
      end
    end
  end

endmodule
