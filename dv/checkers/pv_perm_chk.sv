// Write and completion invariants of the permute unit, bound to pv_perm beside the shared unit checker.
module pv_perm_chk
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic fu_valid,
    input logic fu_ready,
    input uop_t fu_uop,
    input logic wb_valid,
    input logic wb_last,
    input logic cpl_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the scalar and trap fields are checked here
    input cpl_t cpl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic squash_valid,
    input logic [SLOTS-1:0] squash_mask,
    input logic s1_push,
    input logic red_push,
    input logic [pv_perm_pkg::FRED_CREDIT_W-1:0] fred_credits,
    input logic fred_valid,
    input logic fred_pop,
    input logic [pv_perm_pkg::FRED_CREDIT_W-1:0] fred_count
);

  // SCALAR SLOTS
  logic [SLOTS-1:0] scalar_slot;  // returns a scalar
  logic             accept;
  logic             scalar_op;

  assign accept = fu_valid && fu_ready && !(squash_valid && squash_mask[fu_uop.slot]);
  assign scalar_op = !fu_uop.illegal && (((fu_uop.funct3 == OPMVV || fu_uop.funct3 == OPFVV) &&
      fu_uop.funct6 == F6_VWXUNARY0));

  always_ff @(posedge clk_i) begin
    if (accept) scalar_slot[fu_uop.slot] <= scalar_op;
  end

  // Every permute destination group is written once, so every write is its last.
  a_wb_last :
  assert property (@(posedge clk_i) disable iff (rst_i) wb_valid |-> wb_last);

  // SCALAR RESULTS
  // Only scalar-returning instructions report a scalar, and their poison
  // trap reports vstart 0.
  a_cpl_scalar :
  assert property (@(posedge clk_i) disable iff (rst_i)
    cpl_valid |-> cpl.has_scalar == scalar_slot[cpl.slot]);

  a_cpl_trap :
  assert property (@(posedge clk_i) disable iff (rst_i)
    cpl_valid && cpl.trap |-> cpl.has_scalar && cpl.cause == CAUSE_HW_ERROR && cpl.vstart == '0);

  // FP REDUCTION BUFFER
  // Paced groups hold a credit from the read. Other groups leave the buffer
  // in the cycle after they arrive, so they never find it full.
  a_fred_credit_bound :
  assert property (@(posedge clk_i) disable iff (rst_i)
    fred_credits <= pv_perm_pkg::FRED_CREDIT_W'(pv_perm_pkg::FRED_DEPTH));

  a_fred_room :
  assert property (@(posedge clk_i) disable iff (rst_i)
    fred_valid && fred_count == pv_perm_pkg::FRED_CREDIT_W'(pv_perm_pkg::FRED_DEPTH) |-> fred_pop);

  // The reduction result and the network results never reach the queue together.
  a_one_push :
  assert property (@(posedge clk_i) disable iff (rst_i) !(s1_push && red_push));

endmodule

bind pv_perm pv_perm_chk u_perm_chk (
    .clk_i       (clk_i),
    .rst_i       (rst_i),
    .fu_valid    (fu.valid),
    .fu_ready    (fu.ready),
    .fu_uop      (fu.uop),
    .wb_valid    (wb.valid),
    .wb_last     (wb.last),
    .cpl_valid   (cpl.valid),
    .cpl         (cpl.cpl),
    .squash_valid(ctl.squash_valid),
    .squash_mask (ctl.squash_mask),
    .s1_push     (s1_push),
    .red_push    (red_push),
    .fred_credits(fred_credits),
    .fred_valid  (fred_valid),
    .fred_pop    (u_fred.pop),
    .fred_count  (u_fred.count_q)
);

bind pv_perm pv_common_unit_chk #(
    .WBQ_DEPTH(pv_perm_pkg::WBQ_DEPTH),
    .FP_FLAGS (1'b1),
    .SCALAR   (1'b1)
) u_unit_chk (
    .clk_i        (clk_i),
    .rst_i        (rst_i),
    .fu_valid     (fu.valid),
    .fu_ready     (fu.ready),
    .fu_uop       (fu.uop),
    .req_valid    (op.req_valid),
    .req_grant    (op.req_grant),
    .req_slot     (op.req_slot),
    .req_en       (op.req_en),
    .req_grp      (op.req_grp),
    .req_last     (op.req_last),
    .req_mask_en  (op.req_mask_en),
    .req_mask_elem(op.req_mask_elem),
    .rsp_valid    (op.rsp_valid),
    .wb_valid     (wb.valid),
    .wb_grant     (wb.grant),
    .wb_slot      (wb.slot),
    .wb_grp       (wb.grp),
    .wb_data      (wb.data),
    .wb_be        (wb.be),
    .wb_poison    (wb.poison),
    .wb_last      (wb.last),
    .cpl_valid    (cpl.valid),
    .cpl          (cpl.cpl),
    .squash_valid (ctl.squash_valid),
    .squash_mask  (ctl.squash_mask),
    .stop_valid   (ctl.stop_valid && ctl.oldest_uc_valid),
    .stop_slot    (ctl.stop_slot),
    .wbq_reserve  (u_wbq.reserve_i),
    .wbq_room     (u_wbq.room_o),
    .wbq_count    (u_wbq.count)
);
