// Divider invariants of the multiply and divide unit, bound to pv_mul beside the shared unit checker.
module pv_mul_chk
  import pv_pkg::*;
(
    input logic              clk_i,
    input logic              rst_i,
    input logic              squash_valid,
    input logic [ SLOTS-1:0] squash_mask,
    input logic              div_start,
    input logic              div_running,
    input logic [SLOT_W-1:0] div_slot,
    input logic [       1:0] div_sew
);

  // DIVIDER
  // Every element takes at most SEW/2 + 2 cycles, and the group one more.
  logic [9:0] div_cycles;
  logic [9:0] div_limit;

  always_ff @(posedge clk_i) begin
    if (rst_i || div_start) div_cycles <= '0;
    else if (div_running) div_cycles <= div_cycles + 1'b1;
  end

  assign div_limit = 10'((LANE_W >> (3 + div_sew)) * ((4 << div_sew) + 2) + 1);

  a_div_bound :
  assert property (@(posedge clk_i) disable iff (rst_i) div_running |-> div_cycles <= div_limit);

  a_div_squash :
  assert property (@(posedge clk_i) disable iff (rst_i)
    div_running && squash_valid && squash_mask[div_slot] |=> !div_running);

  a_div_single :
  assert property (@(posedge clk_i) disable iff (rst_i) div_start |-> !div_running);

endmodule

bind pv_mul pv_mul_chk u_mul_chk (
    .clk_i       (clk_i),
    .rst_i       (rst_i),
    .squash_valid(ctl.squash_valid),
    .squash_mask (ctl.squash_mask),
    .div_start   (div_start),
    .div_running (div_running),
    .div_slot    (div_record.slot),
    .div_sew     (u_div.g_lane[0].u_lane.sew)
);

bind pv_mul pv_common_unit_chk #(
    .WBQ_DEPTH(pv_mul_pkg::WBQ_DEPTH)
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
