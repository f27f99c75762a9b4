// Port and write-back queue invariants shared by the arithmetic and permute units, bound through each unit's checker.
module pv_common_unit_chk
  import pv_pkg::*;
#(
    parameter int WBQ_DEPTH = 8,
    parameter bit FP_FLAGS = 1'b0,  // completions carry fflags rather than vxsat
    parameter bit SCALAR = 1'b0,  // completions may carry a scalar or its poison trap
    localparam int NOPS = 3,
    localparam int CNT_W = $clog2(WBQ_DEPTH + 1)
) (
    input logic                         clk_i,
    input logic                         rst_i,
    input logic                         fu_valid,
    input logic                         fu_ready,
    input uop_t                         fu_uop,
    input logic                         req_valid,
    input logic                         req_grant,
    input logic [SLOT_W-1:0]            req_slot,
    input logic [  NOPS-1:0]            req_en,
    input logic [  NOPS-1:0][GRP_W-1:0] req_grp,
    input logic [  NOPS-1:0]            req_last,
    input logic                         req_mask_en,
    input logic [ELEM_W-1:0]            req_mask_elem,
    input logic                         rsp_valid,
    input logic                         wb_valid,
    input logic                         wb_grant,
    input logic [SLOT_W-1:0]            wb_slot,
    input logic [ GRP_W-1:0]            wb_grp,
    input logic [  DLEN-1:0]            wb_data,
    input logic [DLEN_B-1:0]            wb_be,
    input logic [ LANES-1:0]            wb_poison,
    input logic                         wb_last,
    input logic                         cpl_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // scalar and fault values are not checked
    input cpl_t                         cpl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         squash_valid,
    input logic [ SLOTS-1:0]            squash_mask,
    input logic                         stop_valid,
    input logic [SLOT_W-1:0]            stop_slot,
    input logic                         wbq_reserve,
    input logic                         wbq_room,
    input logic [ CNT_W-1:0]            wbq_count
);

  // SLOT TRACKING
  logic [ SLOTS-1:0] open_slot;  // accepted, not yet completed or squashed
  logic              accept;
  logic [SLOT_W-1:0] req_slot_q;
  logic [SLOT_W-1:0] wb_slot_q;

  assign accept = fu_valid && fu_ready && !(squash_valid && squash_mask[fu_uop.slot]);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      open_slot <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (squash_valid && squash_mask[s]) open_slot[s] <= 1'b0;
      end
      if (cpl_valid) open_slot[cpl.slot] <= 1'b0;
      if (accept) open_slot[fu_uop.slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    req_slot_q <= req_slot;
    wb_slot_q  <= wb_slot;
  end

  // HANDSHAKES
  // A request may only be withdrawn by a squash of its own slot.
  a_fu_stable :
  assert property (@(posedge clk_i) disable iff (rst_i)
    fu_valid && !fu_ready && !(squash_valid && squash_mask[fu_uop.slot]) |=>
      squash_valid || (fu_valid && $stable(
      fu_uop
  )));

  // The first reset cycle still shows the power-up state.
  a_reset_quiet :
  assert property (@(posedge clk_i)
    rst_i ##1 rst_i |-> !fu_ready && !req_valid && !wb_valid && !cpl_valid);

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (rst_i)
    req_valid && !req_grant |=> (squash_valid && squash_mask[req_slot_q]) ||
      (req_valid && $stable(
      req_slot
  ) && $stable(
      req_en
  ) && $stable(
      req_grp
  ) && $stable(
      req_last
  ) && $stable(
      req_mask_en
  ) && $stable(
      req_mask_elem
  )));

  a_wb_stable :
  assert property (@(posedge clk_i) disable iff (rst_i)
    wb_valid && !wb_grant |=> (squash_valid && squash_mask[wb_slot_q]) ||
      (wb_valid && $stable(
      wb_slot
  ) && $stable(
      wb_grp
  ) && $stable(
      wb_data
  ) && $stable(
      wb_be
  ) && $stable(
      wb_poison
  ) && $stable(
      wb_last
  )));

  a_rsp_timing :
  assert property (@(posedge clk_i) disable iff (rst_i) rsp_valid |-> $past(
      req_valid && req_grant, RD_LAT
  ));

  // SLOTS
  a_accept_free :
  assert property (@(posedge clk_i) disable iff (rst_i) accept |-> !open_slot[fu_uop.slot]);

  a_cpl_once :
  assert property (@(posedge clk_i) disable iff (rst_i) cpl_valid |-> open_slot[cpl.slot]);

  a_cpl_squash :
  assert property (@(posedge clk_i) disable iff (rst_i)
    cpl_valid && squash_valid |-> !squash_mask[cpl.slot]);

  a_req_open :
  assert property (@(posedge clk_i) disable iff (rst_i)
    req_valid |-> open_slot[req_slot] && !(squash_valid && squash_mask[req_slot]));

  a_wb_open :
  assert property (@(posedge clk_i) disable iff (rst_i)
    wb_valid |-> open_slot[wb_slot] && !(squash_valid && squash_mask[wb_slot]));

  a_cpl_clean :
  assert property (@(posedge clk_i) disable iff (rst_i)
    cpl_valid |-> !cpl.stopped && !cpl.trim && (SCALAR || (!cpl.trap && !cpl.has_scalar)) &&
      (FP_FLAGS ? !cpl.vxsat : cpl.fflags == '0));

  // Interrupts stop loads and stores only, never an instruction held here.
  a_no_stop :
  assert property (@(posedge clk_i) disable iff (rst_i) stop_valid |-> !open_slot[stop_slot]);

  // WRITE-BACK QUEUE
  a_wbq_room :
  assert property (@(posedge clk_i) disable iff (rst_i)
    wbq_reserve |-> wbq_room && wbq_count < CNT_W'(WBQ_DEPTH));

  a_wbq_bound :
  assert property (@(posedge clk_i) disable iff (rst_i) wbq_count <= CNT_W'(WBQ_DEPTH));

endmodule
