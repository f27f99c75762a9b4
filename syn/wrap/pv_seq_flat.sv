// Flat-port wrapper that lets the sequencer be synthesized and timed alone.
module pv_seq_flat
  import pv_pkg::*;
#(
    localparam int NOPS       = 3,
    localparam int ARITH      = 4,                      // ALU, MUL, FPU, PERM
    localparam int WRITERS    = 5,                      // the arithmetic units and the load
    localparam int DQ_CNT_W   = $clog2(DQ_DEPTH + 1),
    localparam int UNDO_CNT_W = $clog2(UNDO_DEPTH + 1)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_i,
    // DISPATCH
    input  logic                                           disp_valid_i,
    input  uop_t                                           disp_uop_i,
    output logic                                           disp_ready_o,
    output logic [    SLOT_W-1:0]                          disp_alloc_slot_o,
    output logic [     MID_W-1:0]                          disp_alloc_mid_o,
    output logic                                           enter_valid_o,
    output uop_t                                           enter_uop_o,
    output logic [     MID_W-1:0]                          enter_mid_o,
    output logic                                           mdisp_valid_o,
    output uop_t                                           mdisp_uop_o,
    output logic [     MID_W-1:0]                          mdisp_mid_o,
    input  logic                                           mdisp_ready_i,
    // WINDOW CONTROL
    input  logic [      SLOT_W:0]                          head_ptr_i,
    input  logic [     SLOTS-1:0][  SLOT_W-1:0]            head_age_i,
    input  logic [     SLOTS-1:0][  SLOT_W-1:0]            older_i,
    output logic [      SLOT_W:0]                          tail_ptr_o,
    input  logic                                           oldest_uc_valid_i,
    input  logic [    SLOT_W-1:0]                          oldest_uc_slot_i,
    input  logic [     SLOTS-1:0]                          committed_i,
    input  logic                                           squash_valid_i,
    input  logic [    SLOT_W-1:0]                          squash_slot_i,
    input  logic [     SLOTS-1:0]                          squash_mask_i,
    input  logic                                           squash_queued_i,
    input  logic [  DQ_CNT_W-1:0]                          squash_dq_keep_i,
    input  logic [      MIDS-1:0]                          squash_mids_i,
    input  logic                                           enter_hold_i,
    input  logic                                           stop_valid_i,
    input  logic [    SLOT_W-1:0]                          stop_slot_i,
    input  logic [     MID_W-1:0]                          stop_mid_i,
    // FUNCTIONAL UNIT QUEUES
    output logic [     ARITH-1:0]                          fu_valid_o,
    output uop_t [     ARITH-1:0]                          fu_uop_o,
    input  logic [     ARITH-1:0]                          fu_ready_i,
    // OPERAND REQUESTS, IN FU ORDER
    input  logic [    NUM_FU-1:0]                          req_valid_i,
    output logic [    NUM_FU-1:0]                          req_grant_o,
    input  logic [    NUM_FU-1:0][  SLOT_W-1:0]            req_slot_i,
    input  logic [    NUM_FU-1:0][    NOPS-1:0]            req_en_i,
    input  logic [    NUM_FU-1:0][    NOPS-1:0][GRP_W-1:0] req_grp_i,
    input  logic [    NUM_FU-1:0][    NOPS-1:0]            req_last_i,
    input  logic [    NUM_FU-1:0]                          req_mask_en_i,
    input  logic [    NUM_FU-1:0][  ELEM_W-1:0]            req_mask_elem_i,
    output logic [    NUM_FU-1:0]                          rsp_valid_o,
    output logic [    NUM_FU-1:0][    NOPS-1:0][ DLEN-1:0] rsp_data_o,
    output logic [    NUM_FU-1:0][    NOPS-1:0][LANES-1:0] rsp_poison_o,
    output logic [    NUM_FU-1:0][  MASK_W-1:0]            rsp_mask_o,
    output logic [    NUM_FU-1:0]                          rsp_mask_poison_o,
    // WRITE-BACK
    input  logic [   WRITERS-1:0]                          wb_valid_i,
    output logic [   WRITERS-1:0]                          wb_grant_o,
    input  logic [   WRITERS-1:0][  SLOT_W-1:0]            wb_slot_i,
    input  logic [   WRITERS-1:0][   GRP_W-1:0]            wb_grp_i,
    input  logic [   WRITERS-1:0][    DLEN-1:0]            wb_data_i,
    input  logic [   WRITERS-1:0][  DLEN_B-1:0]            wb_be_i,
    input  logic [   WRITERS-1:0][   LANES-1:0]            wb_poison_i,
    input  logic [   WRITERS-1:0]                          wb_last_i,
    // COMPLETIONS, IN FU ORDER
    input  logic [    NUM_FU-1:0]                          cpl_valid_i,
    input  cpl_t [    NUM_FU-1:0]                          cpl_data_i,
    // REGISTER FILE
    output logic [     BANKS-1:0][RD_PORTS-1:0]            rd_req_valid_o,
    output logic [     BANKS-1:0][RD_PORTS-1:0][ROW_W-1:0] rd_req_row_o,
    input  logic [     BANKS-1:0][RD_PORTS-1:0][ DLEN-1:0] rd_rsp_data_i,
    input  logic [     BANKS-1:0][RD_PORTS-1:0][LANES-1:0] rd_rsp_poison_i,
    output logic [     BANKS-1:0]                          wr_valid_o,
    output logic [     BANKS-1:0][   ROW_W-1:0]            wr_row_o,
    output logic [     BANKS-1:0][    DLEN-1:0]            wr_data_o,
    output logic [     BANKS-1:0][  DLEN_B-1:0]            wr_be_o,
    output logic [     BANKS-1:0][   LANES-1:0]            wr_poison_o,
    output logic [     BANKS-1:0]                          wr_raw_o,
    output logic [     BANKS-1:0][   LANES-1:0][ CW_W-1:0] wr_raw_cw_o,
    output logic [     BANKS-1:0]                          wr_log_o,
    output logic [     BANKS-1:0][  SLOT_W-1:0]            wr_slot_o,
    output logic [    NUM_FU-1:0]                          mask_req_valid_o,
    output logic [    NUM_FU-1:0][  ELEM_W-1:0]            mask_req_elem_o,
    input  logic [    NUM_FU-1:0][  MASK_W-1:0]            mask_rsp_mask_i,
    input  logic [    NUM_FU-1:0]                          mask_rsp_poison_i,
    // UNDO LOG
    output logic [     BANKS-1:0]                          undo_alloc_o,
    input  logic [UNDO_CNT_W-1:0]                          undo_free_count_i,
    input  logic                                           restore_valid_i,
    output logic                                           restore_ready_o,
    input  logic [     GRP_W-1:0]                          restore_grp_i,
    input  logic [     LANES-1:0][    CW_W-1:0]            restore_cw_i
);
  // INTERFACES
  pv_dispatch_if disp ();
  pv_enter_if enter ();
  pv_mdisp_if mdisp ();
  pv_ctl_if ctl ();
  pv_fu_if fu[ARITH] ();
  pv_opreq_if op[NUM_FU] ();
  pv_wb_if wb[WRITERS] ();
  pv_cpl_if cpl[NUM_FU] ();
  pv_vrf_rd_if vrf_rd ();
  pv_vrf_wr_if vrf_wr ();
  pv_mask_if mask ();
  pv_undo_if undo ();

  // FLAT PORTS
  assign disp.valid = disp_valid_i;
  assign disp.uop = disp_uop_i;
  assign disp_ready_o = disp.ready;
  assign disp_alloc_slot_o = disp.alloc_slot;
  assign disp_alloc_mid_o = disp.alloc_mid;
  assign enter_valid_o = enter.valid;
  assign enter_uop_o = enter.uop;
  assign enter_mid_o = enter.mid;
  assign mdisp_valid_o = mdisp.valid;
  assign mdisp_uop_o = mdisp.uop;
  assign mdisp_mid_o = mdisp.mid;
  assign mdisp.ready = mdisp_ready_i;
  assign ctl.head_ptr = head_ptr_i;
  assign ctl.head_age = head_age_i;
  assign ctl.older = older_i;
  assign tail_ptr_o = ctl.tail_ptr;
  assign ctl.oldest_uc_valid = oldest_uc_valid_i;
  assign ctl.oldest_uc_slot = oldest_uc_slot_i;
  assign ctl.committed = committed_i;
  assign ctl.squash_valid = squash_valid_i;
  assign ctl.squash_slot = squash_slot_i;
  assign ctl.squash_mask = squash_mask_i;
  assign ctl.squash_queued = squash_queued_i;
  assign ctl.squash_dq_keep = squash_dq_keep_i;
  assign ctl.squash_mids = squash_mids_i;
  assign ctl.enter_hold = enter_hold_i;
  assign ctl.stop_valid = stop_valid_i;
  assign ctl.stop_slot = stop_slot_i;
  assign ctl.stop_mid = stop_mid_i;

  for (genvar unit = 0; unit < ARITH; unit++) begin : g_fu
    assign fu_valid_o[unit] = fu[unit].valid;
    assign fu_uop_o[unit]   = fu[unit].uop;
    assign fu[unit].ready   = fu_ready_i[unit];
  end

  for (genvar unit = 0; unit < NUM_FU; unit++) begin : g_op
    assign op[unit].req_valid = req_valid_i[unit];
    assign req_grant_o[unit] = op[unit].req_grant;
    assign op[unit].req_slot = req_slot_i[unit];
    assign op[unit].req_en = req_en_i[unit];
    assign op[unit].req_grp = req_grp_i[unit];
    assign op[unit].req_last = req_last_i[unit];
    assign op[unit].req_mask_en = req_mask_en_i[unit];
    assign op[unit].req_mask_elem = req_mask_elem_i[unit];
    assign rsp_valid_o[unit] = op[unit].rsp_valid;
    assign rsp_data_o[unit] = op[unit].rsp_data;
    assign rsp_poison_o[unit] = op[unit].rsp_poison;
    assign rsp_mask_o[unit] = op[unit].rsp_mask;
    assign rsp_mask_poison_o[unit] = op[unit].rsp_mask_poison;
    assign cpl[unit].valid = cpl_valid_i[unit];
    assign cpl[unit].cpl = cpl_data_i[unit];
  end

  for (genvar unit = 0; unit < WRITERS; unit++) begin : g_wb
    assign wb[unit].valid = wb_valid_i[unit];
    assign wb_grant_o[unit] = wb[unit].grant;
    assign wb[unit].slot = wb_slot_i[unit];
    assign wb[unit].grp = wb_grp_i[unit];
    assign wb[unit].data = wb_data_i[unit];
    assign wb[unit].be = wb_be_i[unit];
    assign wb[unit].poison = wb_poison_i[unit];
    assign wb[unit].last = wb_last_i[unit];
  end

  assign rd_req_valid_o = vrf_rd.req_valid;
  assign rd_req_row_o = vrf_rd.req_row;
  assign vrf_rd.rsp_data = rd_rsp_data_i;
  assign vrf_rd.rsp_poison = rd_rsp_poison_i;
  assign wr_valid_o = vrf_wr.valid;
  assign wr_row_o = vrf_wr.row;
  assign wr_data_o = vrf_wr.data;
  assign wr_be_o = vrf_wr.be;
  assign wr_poison_o = vrf_wr.poison;
  assign wr_raw_o = vrf_wr.raw;
  assign wr_raw_cw_o = vrf_wr.raw_cw;
  assign wr_log_o = vrf_wr.log;
  assign wr_slot_o = vrf_wr.slot;
  assign mask_req_valid_o = mask.req_valid;
  assign mask_req_elem_o = mask.req_elem;
  assign mask.rsp_mask = mask_rsp_mask_i;
  assign mask.rsp_poison = mask_rsp_poison_i;
  assign undo_alloc_o = undo.alloc;
  assign undo.free_count = undo_free_count_i;
  assign undo.rst_valid = restore_valid_i;
  assign restore_ready_o = undo.rst_ready;
  assign undo.rst_grp = restore_grp_i;
  assign undo.rst_cw = restore_cw_i;

  pv_seq u_seq (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .disp    (disp),
      .enter   (enter),
      .mdisp   (mdisp),
      .ctl     (ctl),
      .fu_alu  (fu[FU_ALU]),
      .fu_mul  (fu[FU_MUL]),
      .fu_fpu  (fu[FU_FPU]),
      .fu_perm (fu[FU_PERM]),
      .op_alu  (op[FU_ALU]),
      .op_mul  (op[FU_MUL]),
      .op_fpu  (op[FU_FPU]),
      .op_perm (op[FU_PERM]),
      .op_ld   (op[FU_LD]),
      .op_st   (op[FU_ST]),
      .wb_alu  (wb[FU_ALU]),
      .wb_mul  (wb[FU_MUL]),
      .wb_fpu  (wb[FU_FPU]),
      .wb_perm (wb[FU_PERM]),
      .wb_ld   (wb[FU_LD]),
      .cpl_alu (cpl[FU_ALU]),
      .cpl_mul (cpl[FU_MUL]),
      .cpl_fpu (cpl[FU_FPU]),
      .cpl_perm(cpl[FU_PERM]),
      .cpl_ld  (cpl[FU_LD]),
      .cpl_st  (cpl[FU_ST]),
      .vrf_rd  (vrf_rd),
      .vrf_wr  (vrf_wr),
      .mask    (mask),
      .undo    (undo)
  );

endmodule
