// Port, credit and completion invariants of the permute unit, bound to pv_perm.
module pv_perm_chk
  import pv_pkg::*;
  import pv_perm_pkg::*;
#(
    localparam int NOPS = 3
) (
    input logic                                clk_i,
    input logic                                rst_i,
    input logic                                fu_valid,
    input logic                                fu_ready,
    input uop_t                                fu_uop,
    input logic                                req_valid,
    input logic                                req_grant,
    input logic [       SLOT_W-1:0]            req_slot,
    input logic [         NOPS-1:0]            req_en,
    input logic [         NOPS-1:0][GRP_W-1:0] req_grp,
    input logic [         NOPS-1:0]            req_last,
    input logic                                req_mask_en,
    input logic [       ELEM_W-1:0]            req_mask_elem,
    input logic                                wb_valid,
    input logic                                wb_grant,
    input logic [       SLOT_W-1:0]            wb_slot,
    input logic [        GRP_W-1:0]            wb_grp,
    input logic [         DLEN-1:0]            wb_data,
    input logic [       DLEN_B-1:0]            wb_be,
    input logic [        LANES-1:0]            wb_poison,
    input logic                                wb_last,
    input logic                                cpl_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // report values are not checked
    input cpl_t                                cpl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                squash_valid,
    input logic [        SLOTS-1:0]            squash_mask,
    input logic                                stop_valid,
    input logic [       SLOT_W-1:0]            stop_slot,
    input logic [     CREDIT_W-1:0]            credits,
    input logic [     CREDIT_W-1:0]            wbq_count,
    input logic                                wbq_push,
    input logic                                s1_push,
    input logic                                red_push,
    input logic [FRED_CREDIT_W-1:0]            fred_credits,
    input logic                                fred_valid,
    input logic                                fred_pop,
    input logic [FRED_CREDIT_W-1:0]            fred_count
);

  // SLOT TRACKING
  logic [ SLOTS-1:0] open_slot;  // accepted, not yet completed or squashed
  logic [ SLOTS-1:0] scalar_slot;  // returns a scalar
  logic              accept;
  logic [SLOT_W-1:0] req_slot_q;
  logic [SLOT_W-1:0] wb_slot_q;
  logic              scalar_op;

  assign accept = fu_valid && fu_ready && !(squash_valid && squash_mask[fu_uop.slot]);
  assign scalar_op = !fu_uop.illegal && (((fu_uop.funct3 == OPMVV || fu_uop.funct3 == OPFVV) &&
      fu_uop.funct6 == F6_VWXUNARY0));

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
    if (accept) scalar_slot[fu_uop.slot] <= scalar_op;
    req_slot_q <= req_slot;
    wb_slot_q  <= wb_slot;
  end

  // HANDSHAKES
  a_fu_stable :
  assert property (@(posedge clk_i) disable iff (rst_i)
    fu_valid && !fu_ready && !(squash_valid && squash_mask[fu_uop.slot]) |=>
      squash_valid || (fu_valid && $stable(
      fu_uop
  )));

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

  // Every permute destination group is written once, so every write is its last.
  a_wb_last :
  assert property (@(posedge clk_i) disable iff (rst_i) wb_valid |-> wb_last);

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

  // SCALAR RESULTS
  // Only scalar-returning instructions report a scalar, and their poison
  // trap reports vstart 0.
  a_cpl_scalar :
  assert property (@(posedge clk_i) disable iff (rst_i)
    cpl_valid |-> cpl.has_scalar == scalar_slot[cpl.slot]);

  a_cpl_trap :
  assert property (@(posedge clk_i) disable iff (rst_i)
    cpl_valid && cpl.trap |-> cpl.has_scalar && cpl.cause == CAUSE_HW_ERROR && cpl.vstart == '0);

  a_cpl_clean :
  assert property (@(posedge clk_i) disable iff (rst_i) cpl_valid |-> !cpl.stopped && !cpl.trim);

  // Interrupts stop loads and stores only, never an instruction held here.
  a_no_stop :
  assert property (@(posedge clk_i) disable iff (rst_i) stop_valid |-> !open_slot[stop_slot]);

  // CREDITS
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (rst_i)
    credits + wbq_count <= CREDIT_W'(WBQ_DEPTH));

  a_wbq_room :
  assert property (@(posedge clk_i) disable iff (rst_i)
    wbq_push |-> wbq_count < CREDIT_W'(WBQ_DEPTH));

  // FP REDUCTION BUFFER
  // Paced groups hold a credit from the read. Other groups leave the buffer
  // in the cycle after they arrive, so they never find it full.
  a_fred_credit_bound :
  assert property (@(posedge clk_i) disable iff (rst_i) fred_credits <= FRED_CREDIT_W'(FRED_DEPTH));

  a_fred_room :
  assert property (@(posedge clk_i) disable iff (rst_i)
    fred_valid && fred_count == FRED_CREDIT_W'(FRED_DEPTH) |-> fred_pop);

  // The reduction result and the network results never reach the queue together.
  a_one_push :
  assert property (@(posedge clk_i) disable iff (rst_i) !(s1_push && red_push));

endmodule

bind pv_perm pv_perm_chk u_perm_chk (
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
    .stop_valid   (ctl.stop_valid),
    .stop_slot    (ctl.stop_slot),
    .credits      (credits),
    .wbq_count    (u_wbq.count),
    .wbq_push     (push),
    .s1_push      (s1_push),
    .red_push     (red_push),
    .fred_credits (fred_credits),
    .fred_valid   (fred_valid),
    .fred_pop     (u_fred.pop),
    .fred_count   (u_fred.count_q)
);
