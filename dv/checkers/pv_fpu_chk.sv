// Divide path invariant of the floating-point unit, bound to pv_fpu beside the shared unit checker.
module pv_fpu_chk (
    input logic clk_i,
    input logic rst_i,
    input logic div_push,
    input logic fma_out_valid
);

  // DIVIDE PATH
  // A divide group enters the write-back queue only when no FMA step leaves.
  a_div_alone :
  assert property (@(posedge clk_i) disable iff (rst_i) div_push |-> !fma_out_valid);

endmodule

bind pv_fpu pv_fpu_chk u_fpu_chk (
    .clk_i        (clk_i),
    .rst_i        (rst_i),
    .div_push     (div_push),
    .fma_out_valid(pipe_valid[FMA_LATENCY-1])
);

bind pv_fpu pv_common_unit_chk #(
    .WBQ_DEPTH(pv_fpu_pkg::WBQ_DEPTH),
    .FP_FLAGS (1'b1)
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
