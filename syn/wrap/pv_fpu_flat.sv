// Flat-port wrapper that lets the FPU be synthesized and timed alone.
module pv_fpu_flat
  import pv_pkg::*;
#(
    localparam int NOPS = 3
) (
    input  logic                         clk_i,
    input  logic                         rst_i,
    input  logic                         fu_valid_i,
    output logic                         fu_ready_o,
    input  uop_t                         fu_uop_i,
    output logic                         req_valid_o,
    input  logic                         req_grant_i,
    output logic [SLOT_W-1:0]            req_slot_o,
    output logic [  NOPS-1:0]            req_en_o,
    output logic [  NOPS-1:0][GRP_W-1:0] req_grp_o,
    output logic [  NOPS-1:0]            req_last_o,
    output logic                         req_mask_en_o,
    output logic [ELEM_W-1:0]            req_mask_elem_o,
    input  logic                         rsp_valid_i,
    input  logic [  NOPS-1:0][ DLEN-1:0] rsp_data_i,
    input  logic [  NOPS-1:0][LANES-1:0] rsp_poison_i,
    input  logic [MASK_W-1:0]            rsp_mask_i,
    input  logic                         rsp_mask_poison_i,
    output logic                         wb_valid_o,
    input  logic                         wb_grant_i,
    output logic [SLOT_W-1:0]            wb_slot_o,
    output logic [ GRP_W-1:0]            wb_grp_o,
    output logic [  DLEN-1:0]            wb_data_o,
    output logic [DLEN_B-1:0]            wb_be_o,
    output logic [ LANES-1:0]            wb_poison_o,
    output logic                         wb_last_o,
    output logic                         cpl_valid_o,
    output cpl_t                         cpl_data_o,
    input  logic [  SLOT_W:0]            head_ptr_i,
    input  logic [  SLOT_W:0]            tail_ptr_i,
    input  logic                         oldest_uc_valid_i,
    input  logic [SLOT_W-1:0]            oldest_uc_slot_i,
    input  logic [ SLOTS-1:0]            committed_i,
    input  logic                         squash_valid_i,
    input  logic [SLOT_W-1:0]            squash_slot_i,
    input  logic [ SLOTS-1:0]            squash_mask_i,
    input  logic                         stop_valid_i,
    input  logic [SLOT_W-1:0]            stop_slot_i
);
  // INTERFACES
  pv_fu_if fu ();
  pv_opreq_if op ();
  pv_wb_if wb ();
  pv_cpl_if cpl ();
  pv_ctl_if ctl ();

  // FLAT PORTS
  assign fu.valid = fu_valid_i;
  assign fu.uop = fu_uop_i;
  assign fu_ready_o = fu.ready;
  assign req_valid_o = op.req_valid;
  assign op.req_grant = req_grant_i;
  assign req_slot_o = op.req_slot;
  assign req_en_o = op.req_en;
  assign req_grp_o = op.req_grp;
  assign req_last_o = op.req_last;
  assign req_mask_en_o = op.req_mask_en;
  assign req_mask_elem_o = op.req_mask_elem;
  assign op.rsp_valid = rsp_valid_i;
  assign op.rsp_data = rsp_data_i;
  assign op.rsp_poison = rsp_poison_i;
  assign op.rsp_mask = rsp_mask_i;
  assign op.rsp_mask_poison = rsp_mask_poison_i;
  assign wb_valid_o = wb.valid;
  assign wb.grant = wb_grant_i;
  assign wb_slot_o = wb.slot;
  assign wb_grp_o = wb.grp;
  assign wb_data_o = wb.data;
  assign wb_be_o = wb.be;
  assign wb_poison_o = wb.poison;
  assign wb_last_o = wb.last;
  assign cpl_valid_o = cpl.valid;
  assign cpl_data_o = cpl.cpl;
  assign ctl.head_ptr = head_ptr_i;
  assign ctl.tail_ptr = tail_ptr_i;
  assign ctl.oldest_uc_valid = oldest_uc_valid_i;
  assign ctl.oldest_uc_slot = oldest_uc_slot_i;
  assign ctl.committed = committed_i;
  assign ctl.squash_valid = squash_valid_i;
  assign ctl.squash_slot = squash_slot_i;
  assign ctl.squash_mask = squash_mask_i;
  assign ctl.stop_valid = stop_valid_i;
  assign ctl.stop_slot = stop_slot_i;

  pv_fpu u_fpu (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .fu   (fu),
      .op   (op),
      .wb   (wb),
      .cpl  (cpl),
      .ctl  (ctl)
  );

endmodule
