// Write-back queue of the permute unit with per-entry squash and the completion report.
module pv_perm_wbq
  import pv_pkg::*;
  import pv_perm_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_i,
    input  logic                    push_i,
    input  logic                    push_live_i,     // entry carries a register write
    input  logic                    push_cpl_i,      // entry ends its instruction
    input  perm_wb_t                push_data_i,
    output logic                    pop_o,
    input  logic                    squash_valid_i,
    input  logic        [SLOTS-1:0] squash_mask_i,
           pv_wb_if.fu              wb,
           pv_cpl_if.fu             cpl
);

  localparam int PTR_W = $clog2(WBQ_DEPTH);

  perm_wb_t [WBQ_DEPTH-1:0] storage;
  logic     [WBQ_DEPTH-1:0] live;
  logic     [WBQ_DEPTH-1:0] ends;
  logic     [    PTR_W-1:0] wr_ptr;
  logic     [    PTR_W-1:0] rd_ptr;
  logic     [ CREDIT_W-1:0] count;
  logic                     head_valid;
  perm_wb_t                 head;
  logic                     head_squashed;
  logic                     cpl_fire;
  logic                     cpl_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the write fields are not reported
  perm_wb_t                 cpl_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_valid    = (count != '0);
  assign head          = storage[rd_ptr];
  assign head_squashed = squash_valid_i && squash_mask_i[head.slot];

  // WRITE PORT
  assign wb.valid      = head_valid && live[rd_ptr] && !head_squashed;
  assign wb.slot       = head.slot;
  assign wb.grp        = head.grp;
  assign wb.data       = head.data;
  assign wb.be         = head.be;
  assign wb.poison     = head.poison;
  assign wb.last       = 1'b1;

  assign pop_o         = head_valid && (!live[rd_ptr] || wb.grant);
  assign cpl_fire      = pop_o && ends[rd_ptr] && !head_squashed;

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
      if (push_i) begin
        live[wr_ptr] <= push_live_i;
        ends[wr_ptr] <= push_cpl_i;
        wr_ptr       <= wr_ptr + 1'b1;
      end
      if (pop_o) rd_ptr <= rd_ptr + 1'b1;
      count <= count + CREDIT_W'(push_i) - CREDIT_W'(pop_o);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i) storage[wr_ptr] <= push_data_i;
  end

  // COMPLETION
  always_ff @(posedge clk_i) begin
    if (rst_i) cpl_valid_q <= 1'b0;
    else cpl_valid_q <= cpl_fire;
  end

  always_ff @(posedge clk_i) begin
    if (cpl_fire) cpl_entry_q <= head;
  end

  always_comb begin
    cpl.valid          = cpl_valid_q && !(squash_valid_i && squash_mask_i[cpl_entry_q.slot]);
    cpl.cpl            = '0;
    cpl.cpl.slot       = cpl_entry_q.slot;
    cpl.cpl.has_scalar = cpl_entry_q.has_scalar;
    cpl.cpl.scalar     = cpl_entry_q.data[XLEN-1:0];
    cpl.cpl.fflags     = cpl_entry_q.fflags;
    cpl.cpl.trap       = cpl_entry_q.has_scalar && cpl_entry_q.trap;
    cpl.cpl.cause      = (cpl_entry_q.has_scalar && cpl_entry_q.trap) ? CAUSE_HW_ERROR : '0;
  end

endmodule
