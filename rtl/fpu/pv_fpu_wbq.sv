// Write-back queue of the floating-point unit with per-entry squash and the completion report.
module pv_fpu_wbq
  import pv_pkg::*;
  import pv_fpu_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_i,
    input  logic                    push_i,
    input  logic                    push_live_i,     // entry carries a register write
    input  logic                    push_cpl_i,      // entry ends its instruction
    input  fpu_wb_t                 push_data_i,
    output logic                    pop_o,
    input  logic                    squash_valid_i,
    input  logic        [SLOTS-1:0] squash_mask_i,
           pv_wb_if.fu              wb,
           pv_cpl_if.fu             cpl
);

  localparam int PTR_W = $clog2(WBQ_DEPTH);

  fpu_wb_t [WBQ_DEPTH-1:0] storage;
  logic    [WBQ_DEPTH-1:0] live;
  logic    [WBQ_DEPTH-1:0] ends;
  logic    [    PTR_W-1:0] wr_ptr;
  logic    [    PTR_W-1:0] rd_ptr;
  logic    [ CREDIT_W-1:0] count;
  logic                    bypass;
  logic                    head_valid;
  fpu_wb_t                 head;
  logic                    head_live;
  logic                    head_ends;
  logic                    head_squashed;
  logic                    store;
  logic                    cpl_fire;
  logic                    cpl_valid_q;
  logic    [   SLOT_W-1:0] cpl_slot_q;
  logic    [          4:0] cpl_fflags_q;

  // An entry pushed into the empty queue is offered in the same cycle, so a
  // chained result loses no cycle here. The lane results are registered, so
  // only the entry multiplexers lie in front of the write grant.
  assign bypass        = (count == '0) && push_i;
  assign head_valid    = (count != '0) || push_i;
  assign head          = bypass ? push_data_i : storage[rd_ptr];
  assign head_live     = bypass ? push_live_i : live[rd_ptr];
  assign head_ends     = bypass ? push_cpl_i : ends[rd_ptr];
  assign head_squashed = squash_valid_i && squash_mask_i[head.slot];

  // WRITE PORT
  assign wb.valid      = head_valid && head_live && !head_squashed;
  assign wb.slot       = head.slot;
  assign wb.grp        = head.grp;
  assign wb.data       = head.data;
  assign wb.be         = head.be;
  assign wb.poison     = head.poison;
  assign wb.last       = head.last;

  // Entries without a write (squashed steps and completion-only entries)
  // leave at once.
  assign pop_o         = head_valid && (!head_live || wb.grant);
  assign cpl_fire      = pop_o && head_ends && !head_squashed;
  assign store         = push_i && !(bypass && pop_o);

  // POINTERS AND FLAGS
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
      live   <= '0;
      ends   <= '0;
    end else begin
      if (squash_valid_i) begin
        for (int e = 0; e < WBQ_DEPTH; e++) begin
          if (squash_mask_i[storage[e].slot]) begin
            live[e] <= 1'b0;
            ends[e] <= 1'b0;
          end
        end
      end
      if (store) begin
        live[wr_ptr] <= push_live_i;
        ends[wr_ptr] <= push_cpl_i;
        wr_ptr       <= wr_ptr + 1'b1;
      end
      if (pop_o && !bypass) rd_ptr <= rd_ptr + 1'b1;
      count <= count + CREDIT_W'(store) - CREDIT_W'(pop_o && !bypass);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (store) storage[wr_ptr] <= push_data_i;
  end

  // COMPLETION
  always_ff @(posedge clk_i) begin
    if (rst_i) cpl_valid_q <= 1'b0;
    else cpl_valid_q <= cpl_fire;
  end

  always_ff @(posedge clk_i) begin
    if (cpl_fire) begin
      cpl_slot_q   <= head.slot;
      cpl_fflags_q <= head.fflags;
    end
  end

  always_comb begin
    cpl.valid      = cpl_valid_q && !(squash_valid_i && squash_mask_i[cpl_slot_q]);
    cpl.cpl        = '0;
    cpl.cpl.slot   = cpl_slot_q;
    cpl.cpl.fflags = cpl_fflags_q;
  end

endmodule
