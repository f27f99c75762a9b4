// Flat-port wrapper that lets the commit unit be synthesized and timed alone.
module pv_commit_flat
  import pv_pkg::*;
#(
    localparam int DQ_CNT_W   = $clog2(DQ_DEPTH + 1),
    localparam int UNDO_CNT_W = $clog2(UNDO_DEPTH + 1),
    localparam int WR_CNT_W   = $clog2(AXI_MAX_BURSTS + 1)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_i,
    output logic                                          rsp_valid_o,
    input  logic                                          rsp_ready_i,
    output logic   [           1:0]                       rsp_kind_o,
    output logic   [     TAG_W-1:0]                       rsp_tag_o,
    output logic   [           1:0]                       rsp_status_o,
    output logic   [      XLEN-1:0]                       rsp_scalar_o,
    output logic   [          15:0]                       rsp_vl_o,
    output logic   [           5:0]                       rsp_cause_o,
    output logic   [      XLEN-1:0]                       rsp_tval_o,
    output logic   [          15:0]                       rsp_vstart_o,
    output logic   [           4:0]                       rsp_fflags_o,
    output logic                                          flags_pending_o,
    input  logic                                          irq_req_i,
    input  logic                                          fence_req_i,
    input  logic                                          fence_has_tag_i,
    input  logic   [     TAG_W-1:0]                       fence_tag_i,
    output logic                                          fence_ack_o,
    output logic                                          trim_end_valid_o,
    output logic   [     TAG_W-1:0]                       trim_end_tag_o,
    input  logic                                          disp_valid_i,
    input  uop_t                                          disp_uop_i,
    input  logic                                          disp_ready_i,
    input  logic   [    SLOT_W-1:0]                       disp_alloc_slot_i,
    input  logic   [     MID_W-1:0]                       disp_alloc_mid_i,
    input  logic                                          enter_valid_i,
    input  uop_t                                          enter_uop_i,
    input  logic   [     MID_W-1:0]                       enter_mid_i,
    output logic   [      SLOT_W:0]                       head_ptr_o,
    output logic   [     SLOTS-1:0][SLOT_W-1:0]           head_age_o,
    output logic   [     SLOTS-1:0][SLOT_W-1:0]           older_o,
    input  logic   [      SLOT_W:0]                       tail_ptr_i,
    output logic                                          oldest_uc_valid_o,
    output logic   [    SLOT_W-1:0]                       oldest_uc_slot_o,
    output logic   [     SLOTS-1:0]                       committed_o,
    output logic                                          squash_valid_o,
    output logic   [    SLOT_W-1:0]                       squash_slot_o,
    output logic   [     SLOTS-1:0]                       squash_mask_o,
    output logic                                          squash_queued_o,
    output logic   [  DQ_CNT_W-1:0]                       squash_dq_keep_o,
    output logic   [      MIDS-1:0]                       squash_mids_o,
    output logic                                          enter_hold_o,
    output logic                                          stop_valid_o,
    output logic   [    SLOT_W-1:0]                       stop_slot_o,
    output logic   [     MID_W-1:0]                       stop_mid_o,
    output logic                                          flush_o,
    output logic                                          hold_o,
    output logic                                          irq_stop_next_o,
    output logic                                          window_empty_o,
    input  logic   [  IQ_DEPTH-1:0][ TAG_W-1:0]           queue_tag_i,
    input  logic   [  IQ_PTR_W-1:0]                       queue_head_i,
    input  logic   [  IQ_CNT_W-1:0]                       queue_count_i,
    input  logic                                          accept_killed_i,
    input  logic   [     TAG_W-1:0]                       accept_killed_tag_i,
    output logic                                          restore_o,
    output vtype_t                                        arch_vtype_o,
    output logic   [      VL_W-1:0]                       arch_vl_o,
    output logic   [    ELEM_W-1:0]                       arch_vstart_o,
    input  logic   [    NUM_FU-1:0]                       cpl_valid_i,
    input  cpl_t   [    NUM_FU-1:0]                       cpl_data_i,
    input  logic   [     BANKS-1:0]                       undo_alloc_i,
    output logic   [UNDO_CNT_W-1:0]                       undo_free_count_o,
    input  logic   [     BANKS-1:0]                       cap_valid_i,
    input  logic   [     BANKS-1:0][SLOT_W-1:0]           cap_slot_i,
    input  logic   [     BANKS-1:0][ GRP_W-1:0]           cap_grp_i,
    input  logic   [     BANKS-1:0][ LANES-1:0][CW_W-1:0] cap_cw_i,
    output logic                                          restore_valid_o,
    input  logic                                          restore_ready_i,
    output logic   [     GRP_W-1:0]                       restore_grp_o,
    output logic   [     LANES-1:0][  CW_W-1:0]           restore_cw_o,
    input  logic                                          st_prog_valid_i,
    input  logic   [    SLOT_W-1:0]                       st_prog_slot_i,
    input  logic   [      VL_W-1:0]                       st_prog_count_i,
    input  logic                                          st_prog_done_i,
    input  logic                                          ld_done_valid_i,
    input  logic   [    SLOT_W-1:0]                       ld_done_slot_i,
    output logic                                          rel_valid_o,
    output logic   [    SLOT_W-1:0]                       rel_slot_o,
    output logic   [      VL_W-1:0]                       rel_count_o,
    input  logic                                          wr_idle_i,
    input  logic                                          rd_idle_i,
    input  logic   [  WR_CNT_W-1:0]                       wr_unsent_i,
    input  logic                                          wr_burst_out_i,
    input  logic                                          wr_beat_held_i,
    output logic   [     MID_W-1:0]                       q_mid_o,
    input  logic                                          q_started_i,
    input  logic                                          q_end_i,
    input  logic                                          q_clean_i,
    input  logic                                          q_fault_i,
    input  logic                                          q_stop_i,
    input  logic   [           5:0]                       q_cause_i,
    input  logic   [      VA_W-1:0]                       q_tval_i,
    input  logic   [    ELEM_W-1:0]                       q_vstart_i,
    input  logic                                          q_trim_i,
    input  logic                                          q_err_i,
    input  logic   [      MIDS-1:0]                       rd_open_i,
    input  logic   [      MIDS-1:0]                       rd_fail_i,
    input  logic                                          csr_valid_i,
    input  logic   [          11:0]                       csr_addr_i,
    input  logic                                          csr_wen_i,
    input  logic   [      XLEN-1:0]                       csr_wdata_i,
    output logic                                          csr_hit_o,
    output logic   [      XLEN-1:0]                       csr_rdata_o
);
  // INTERFACES
  pv_dispatch_if disp ();
  pv_enter_if enter ();
  pv_ctl_if ctl ();
  pv_issue_ctl_if ictl ();
  pv_cpl_if cpl[NUM_FU] ();
  pv_undo_if undo ();
  pv_memctl_if mctl ();
  pv_csr_if csr ();

  // FLAT PORTS
  assign disp.valid = disp_valid_i;
  assign disp.uop = disp_uop_i;
  assign disp.ready = disp_ready_i;
  assign disp.alloc_slot = disp_alloc_slot_i;
  assign disp.alloc_mid = disp_alloc_mid_i;
  assign enter.valid = enter_valid_i;
  assign enter.uop = enter_uop_i;
  assign enter.mid = enter_mid_i;
  assign head_ptr_o = ctl.head_ptr;
  assign head_age_o = ctl.head_age;
  assign older_o = ctl.older;
  assign ctl.tail_ptr = tail_ptr_i;
  assign oldest_uc_valid_o = ctl.oldest_uc_valid;
  assign oldest_uc_slot_o = ctl.oldest_uc_slot;
  assign committed_o = ctl.committed;
  assign squash_valid_o = ctl.squash_valid;
  assign squash_slot_o = ctl.squash_slot;
  assign squash_mask_o = ctl.squash_mask;
  assign squash_queued_o = ctl.squash_queued;
  assign squash_dq_keep_o = ctl.squash_dq_keep;
  assign squash_mids_o = ctl.squash_mids;
  assign enter_hold_o = ctl.enter_hold;
  assign stop_valid_o = ctl.stop_valid;
  assign stop_slot_o = ctl.stop_slot;
  assign stop_mid_o = ctl.stop_mid;
  assign flush_o = ictl.flush;
  assign hold_o = ictl.hold;
  assign irq_stop_next_o = ictl.irq_stop_next;
  assign window_empty_o = ictl.window_empty;
  assign ictl.queue_tag = queue_tag_i;
  assign ictl.queue_head = queue_head_i;
  assign ictl.queue_count = queue_count_i;
  assign ictl.accept_killed = accept_killed_i;
  assign ictl.accept_killed_tag = accept_killed_tag_i;
  assign restore_o = ictl.restore;
  assign arch_vtype_o = ictl.arch_vtype;
  assign arch_vl_o = ictl.arch_vl;
  assign arch_vstart_o = ictl.arch_vstart;
  for (genvar unit = 0; unit < NUM_FU; unit++) begin : g_cpl
    assign cpl[unit].valid = cpl_valid_i[unit];
    assign cpl[unit].cpl   = cpl_data_i[unit];
  end
  assign undo.alloc = undo_alloc_i;
  assign undo_free_count_o = undo.free_count;
  assign undo.cap_valid = cap_valid_i;
  assign undo.cap_slot = cap_slot_i;
  assign undo.cap_grp = cap_grp_i;
  assign undo.cap_cw = cap_cw_i;
  assign restore_valid_o = undo.rst_valid;
  assign undo.rst_ready = restore_ready_i;
  assign restore_grp_o = undo.rst_grp;
  assign restore_cw_o = undo.rst_cw;
  assign mctl.st_prog_valid = st_prog_valid_i;
  assign mctl.st_prog_slot = st_prog_slot_i;
  assign mctl.st_prog_count = st_prog_count_i;
  assign mctl.st_prog_done = st_prog_done_i;
  assign mctl.ld_done_valid = ld_done_valid_i;
  assign mctl.ld_done_slot = ld_done_slot_i;
  assign rel_valid_o = mctl.rel_valid;
  assign rel_slot_o = mctl.rel_slot;
  assign rel_count_o = mctl.rel_count;
  assign mctl.wr_idle = wr_idle_i;
  assign mctl.rd_idle = rd_idle_i;
  assign mctl.wr_unsent = wr_unsent_i;
  assign mctl.wr_burst_out = wr_burst_out_i;
  assign mctl.wr_beat_held = wr_beat_held_i;
  assign q_mid_o = mctl.q_mid;
  assign mctl.q_started = q_started_i;
  assign mctl.q_end = q_end_i;
  assign mctl.q_clean = q_clean_i;
  assign mctl.q_fault = q_fault_i;
  assign mctl.q_stop = q_stop_i;
  assign mctl.q_cause = q_cause_i;
  assign mctl.q_tval = q_tval_i;
  assign mctl.q_vstart = q_vstart_i;
  assign mctl.q_trim = q_trim_i;
  assign mctl.q_err = q_err_i;
  assign mctl.rd_open = rd_open_i;
  assign mctl.rd_fail = rd_fail_i;
  assign csr.valid = csr_valid_i;
  assign csr.addr = csr_addr_i;
  assign csr.wen = csr_wen_i;
  assign csr.wdata = csr_wdata_i;
  assign csr_hit_o = csr.hit;
  assign csr_rdata_o = csr.rdata;

  pv_commit u_commit (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_ready_i     (rsp_ready_i),
      .rsp_kind_o      (rsp_kind_o),
      .rsp_tag_o       (rsp_tag_o),
      .rsp_status_o    (rsp_status_o),
      .rsp_scalar_o    (rsp_scalar_o),
      .rsp_vl_o        (rsp_vl_o),
      .rsp_cause_o     (rsp_cause_o),
      .rsp_tval_o      (rsp_tval_o),
      .rsp_vstart_o    (rsp_vstart_o),
      .rsp_fflags_o    (rsp_fflags_o),
      .flags_pending_o (flags_pending_o),
      .irq_req_i       (irq_req_i),
      .fence_req_i     (fence_req_i),
      .fence_has_tag_i (fence_has_tag_i),
      .fence_tag_i     (fence_tag_i),
      .fence_ack_o     (fence_ack_o),
      .trim_end_valid_o(trim_end_valid_o),
      .trim_end_tag_o  (trim_end_tag_o),
      .disp            (disp),
      .enter           (enter),
      .ctl             (ctl),
      .ictl            (ictl),
      .cpl_alu         (cpl[FU_ALU]),
      .cpl_mul         (cpl[FU_MUL]),
      .cpl_fpu         (cpl[FU_FPU]),
      .cpl_perm        (cpl[FU_PERM]),
      .cpl_ld          (cpl[FU_LD]),
      .cpl_st          (cpl[FU_ST]),
      .undo            (undo),
      .mctl            (mctl),
      .csr             (csr)
  );

endmodule
