// Port and credit invariants of the floating-point unit, bound to pv_fpu.
module pv_fpu_chk
  import pv_pkg::*;
  import pv_fpu_pkg::*;
#(
    localparam int NOPS = 3
) (
    input logic                           clk_i,
    input logic                           rst_i,
    input logic                           fu_valid,
    input logic                           fu_ready,
    input uop_t                           fu_uop,
    input logic                           req_valid,
    input logic                           req_grant,
    input logic [  SLOT_W-1:0]            req_slot,
    input logic [    NOPS-1:0]            req_en,
    input logic [    NOPS-1:0][GRP_W-1:0] req_grp,
    input logic [    NOPS-1:0]            req_last,
    input logic                           req_mask_en,
    input logic [  ELEM_W-1:0]            req_mask_elem,
    input logic                           rsp_valid,
    input logic                           wb_valid,
    input logic                           wb_grant,
    input logic [  SLOT_W-1:0]            wb_slot,
    input logic [   GRP_W-1:0]            wb_grp,
    input logic [    DLEN-1:0]            wb_data,
    input logic [  DLEN_B-1:0]            wb_be,
    input logic [   LANES-1:0]            wb_poison,
    input logic                           wb_last,
    input logic                           cpl_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // flags and scalar values are not checked
    input cpl_t                           cpl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           squash_valid,
    input logic [   SLOTS-1:0]            squash_mask,
    input logic [CREDIT_W-1:0]            credits,
    input logic [CREDIT_W-1:0]            wbq_count,
    input logic                           wbq_push,
    input logic                           div_push,
    input logic                           fma_out_valid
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
    cpl_valid |-> !cpl.trap && !cpl.stopped && !cpl.trim && !cpl.has_scalar && !cpl.vxsat);

  // CREDITS
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (rst_i)
    credits + wbq_count <= CREDIT_W'(WBQ_DEPTH));

  // DIVIDE PATH
  // A divide group enters the write-back queue only when no FMA step leaves.
  a_div_alone :
  assert property (@(posedge clk_i) disable iff (rst_i) div_push |-> !fma_out_valid);

  a_wbq_room :
  assert property (@(posedge clk_i) disable iff (rst_i)
    wbq_push |-> wbq_count < CREDIT_W'(WBQ_DEPTH));

endmodule

bind pv_fpu pv_fpu_chk u_fpu_chk (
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
    .credits      (credits),
    .wbq_count    (u_wbq.count),
    .wbq_push     (out_valid && out_step.credit),
    .div_push     (div_push),
    .fma_out_valid(pipe_valid[FMA_LATENCY-1])
);
