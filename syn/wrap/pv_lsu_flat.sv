// Flat-port wrapper that lets the load-store unit be synthesized and timed alone.
module pv_lsu_flat
  import pv_pkg::*;
#(
    localparam int NOPS     = 3,
    localparam int DQ_CNT_W = $clog2(DQ_DEPTH + 1),
    localparam int WR_CNT_W = $clog2(AXI_MAX_BURSTS + 1),
    localparam int RDE_W    = AXI_MAX_BEATS * ELEM_W
) (
    input  logic                                 clk_i,
    input  logic                                 rst_i,
    // MEMORY DISPATCH
    input  logic                                 mdisp_valid_i,
    input  uop_t                                 mdisp_uop_i,
    input  logic       [   MID_W-1:0]            mdisp_mid_i,
    output logic                                 mdisp_ready_o,
    // LOAD OPERAND READS
    output logic                                 op_ld_req_valid_o,
    output logic       [  SLOT_W-1:0]            op_ld_req_slot_o,
    output logic       [    NOPS-1:0]            op_ld_req_en_o,
    output logic       [    NOPS-1:0][GRP_W-1:0] op_ld_req_grp_o,
    output logic       [    NOPS-1:0]            op_ld_req_last_o,
    output logic                                 op_ld_req_mask_en_o,
    output logic       [  ELEM_W-1:0]            op_ld_req_mask_elem_o,
    input  logic                                 op_ld_req_grant_i,
    input  logic                                 op_ld_rsp_valid_i,
    input  logic       [    NOPS-1:0][ DLEN-1:0] op_ld_rsp_data_i,
    input  logic       [    NOPS-1:0][LANES-1:0] op_ld_rsp_poison_i,
    input  logic       [  MASK_W-1:0]            op_ld_rsp_mask_i,
    input  logic                                 op_ld_rsp_mask_poison_i,
    // STORE OPERAND READS
    output logic                                 op_st_req_valid_o,
    output logic       [  SLOT_W-1:0]            op_st_req_slot_o,
    output logic       [    NOPS-1:0]            op_st_req_en_o,
    output logic       [    NOPS-1:0][GRP_W-1:0] op_st_req_grp_o,
    output logic       [    NOPS-1:0]            op_st_req_last_o,
    output logic                                 op_st_req_mask_en_o,
    output logic       [  ELEM_W-1:0]            op_st_req_mask_elem_o,
    input  logic                                 op_st_req_grant_i,
    input  logic                                 op_st_rsp_valid_i,
    input  logic       [    NOPS-1:0][ DLEN-1:0] op_st_rsp_data_i,
    input  logic       [    NOPS-1:0][LANES-1:0] op_st_rsp_poison_i,
    input  logic       [  MASK_W-1:0]            op_st_rsp_mask_i,
    input  logic                                 op_st_rsp_mask_poison_i,
    // LOAD WRITE-BACK
    output logic                                 wb_ld_valid_o,
    output logic       [  SLOT_W-1:0]            wb_ld_slot_o,
    output logic       [   GRP_W-1:0]            wb_ld_grp_o,
    output logic       [    DLEN-1:0]            wb_ld_data_o,
    output logic       [  DLEN_B-1:0]            wb_ld_be_o,
    output logic       [   LANES-1:0]            wb_ld_poison_o,
    output logic                                 wb_ld_last_o,
    input  logic                                 wb_ld_grant_i,
    // LOAD COMPLETION
    output logic                                 cpl_ld_valid_o,
    output cpl_t                                 cpl_ld_cpl_o,
    // STORE COMPLETION
    output logic                                 cpl_st_valid_o,
    output cpl_t                                 cpl_st_cpl_o,
    // WINDOW CONTROL
    input  logic       [    SLOT_W:0]            ctl_head_ptr_i,
    input  logic       [    SLOT_W:0]            ctl_tail_ptr_i,
    input  logic                                 ctl_oldest_uc_valid_i,
    input  logic       [  SLOT_W-1:0]            ctl_oldest_uc_slot_i,
    input  logic       [   SLOTS-1:0]            ctl_committed_i,
    input  logic                                 ctl_squash_valid_i,
    input  logic       [  SLOT_W-1:0]            ctl_squash_slot_i,
    input  logic       [   SLOTS-1:0]            ctl_squash_mask_i,
    input  logic                                 ctl_squash_queued_i,
    input  logic       [DQ_CNT_W-1:0]            ctl_squash_dq_keep_i,
    input  logic       [    MIDS-1:0]            ctl_squash_mids_i,
    input  logic                                 ctl_enter_hold_i,
    input  logic                                 ctl_stop_valid_i,
    input  logic       [  SLOT_W-1:0]            ctl_stop_slot_i,
    input  logic       [   MID_W-1:0]            ctl_stop_mid_i,
    // COMMIT STATUS
    output logic                                 mctl_st_prog_valid_o,
    output logic       [  SLOT_W-1:0]            mctl_st_prog_slot_o,
    output logic       [    VL_W-1:0]            mctl_st_prog_count_o,
    output logic                                 mctl_st_prog_done_o,
    output logic                                 mctl_ld_done_valid_o,
    output logic       [  SLOT_W-1:0]            mctl_ld_done_slot_o,
    input  logic       [   MID_W-1:0]            mctl_q_mid_i,
    output logic                                 mctl_q_started_o,
    output logic                                 mctl_q_end_o,
    output logic                                 mctl_q_clean_o,
    output logic                                 mctl_q_fault_o,
    output logic                                 mctl_q_stop_o,
    output logic       [         5:0]            mctl_q_cause_o,
    output logic       [    VA_W-1:0]            mctl_q_tval_o,
    output logic       [  ELEM_W-1:0]            mctl_q_vstart_o,
    output logic                                 mctl_q_trim_o,
    output logic                                 mctl_q_err_o,
    input  logic                                 mctl_rd_err_valid_i,
    input  logic       [   MID_W-1:0]            mctl_rd_err_mid_i,
    input  logic       [  ELEM_W-1:0]            mctl_rd_err_elem_i,
    input  logic       [    VA_W-1:0]            mctl_rd_err_va_i,
    // TRANSLATION
    output logic                                 xl_req_valid_o,
    output logic       [    VA_W-1:0]            xl_req_vaddr_o,
    output logic       [         7:0]            xl_req_bytes_o,
    output logic                                 xl_req_store_o,
    output logic       [  SLOT_W-1:0]            xl_req_slot_o,
    input  logic                                 xl_req_ready_i,
    input  logic                                 xl_rsp_valid_i,
    input  logic       [    PA_W-1:0]            xl_rsp_paddr_i,
    input  mmu_fault_e                           xl_rsp_fault_i,
    output logic                                 xl_rsp_ready_o,
    // MEMORY PORT
    output logic                                 mem_rd_valid_o,
    output logic       [    PA_W-1:0]            mem_rd_addr_o,
    output logic       [         2:0]            mem_rd_beats_o,
    output logic       [   MID_W-1:0]            mem_rd_mid_o,
    output logic       [   RDE_W-1:0]            mem_rd_elem_o,
    output logic       [    VA_W-1:0]            mem_rd_elem_va_o,
    input  logic                                 mem_rd_ready_i,
    input  logic                                 mem_rdat_valid_i,
    input  logic       [  MEM_DW-1:0]            mem_rdat_data_i,
    input  logic                                 mem_rdat_err_i,
    input  logic                                 mem_rdat_last_i,
    input  logic       [   MID_W-1:0]            mem_rdat_mid_i,
    output logic                                 mem_rdat_ready_o,
    output logic                                 mem_sa_valid_o,
    output logic       [    PA_W-1:0]            mem_sa_addr_o,
    output logic       [         2:0]            mem_sa_beats_o,
    output logic       [   MID_W-1:0]            mem_sa_mid_o,
    output logic       [   TAG_W-1:0]            mem_sa_tag_o,
    output logic       [    VA_W-1:0]            mem_sa_vaddr_o,
    input  logic                                 mem_sa_ready_i,
    output logic                                 mem_sd_valid_o,
    output logic       [  MEM_DW-1:0]            mem_sd_data_o,
    output logic       [  MEM_DB-1:0]            mem_sd_strb_o,
    output logic       [  ELEM_W-1:0]            mem_sd_elem_last_o,
    output logic                                 mem_sd_last_o,
    output logic       [   MID_W-1:0]            mem_sd_mid_o,
    input  logic                                 mem_sd_ready_i,
    // STORE DRAIN
    input  logic                                 sdrain_req_i,
    output logic                                 sdrain_mem_req_o,
    output logic                                 sdrain_lsu_done_o,
    // ERROR LOG
    output logic                                 err_valid_o,
    output err_rec_t                             err_rec_o,
    input  logic                                 err_ready_i
);
  // INTERFACES
  pv_mdisp_if mdisp ();
  pv_opreq_if op_ld ();
  pv_opreq_if op_st ();
  pv_wb_if wb_ld ();
  pv_cpl_if cpl_ld ();
  pv_cpl_if cpl_st ();
  pv_ctl_if ctl ();
  pv_memctl_if mctl ();
  pv_xlate_if xl ();
  pv_mem_if mem ();
  pv_sdrain_if sdrain ();
  pv_err_if err ();

  // FLAT PORTS
  assign mdisp.valid = mdisp_valid_i;
  assign mdisp.uop = mdisp_uop_i;
  assign mdisp.mid = mdisp_mid_i;
  assign mdisp_ready_o = mdisp.ready;
  assign op_ld_req_valid_o = op_ld.req_valid;
  assign op_ld_req_slot_o = op_ld.req_slot;
  assign op_ld_req_en_o = op_ld.req_en;
  assign op_ld_req_grp_o = op_ld.req_grp;
  assign op_ld_req_last_o = op_ld.req_last;
  assign op_ld_req_mask_en_o = op_ld.req_mask_en;
  assign op_ld_req_mask_elem_o = op_ld.req_mask_elem;
  assign op_ld.req_grant = op_ld_req_grant_i;
  assign op_ld.rsp_valid = op_ld_rsp_valid_i;
  assign op_ld.rsp_data = op_ld_rsp_data_i;
  assign op_ld.rsp_poison = op_ld_rsp_poison_i;
  assign op_ld.rsp_mask = op_ld_rsp_mask_i;
  assign op_ld.rsp_mask_poison = op_ld_rsp_mask_poison_i;
  assign op_st_req_valid_o = op_st.req_valid;
  assign op_st_req_slot_o = op_st.req_slot;
  assign op_st_req_en_o = op_st.req_en;
  assign op_st_req_grp_o = op_st.req_grp;
  assign op_st_req_last_o = op_st.req_last;
  assign op_st_req_mask_en_o = op_st.req_mask_en;
  assign op_st_req_mask_elem_o = op_st.req_mask_elem;
  assign op_st.req_grant = op_st_req_grant_i;
  assign op_st.rsp_valid = op_st_rsp_valid_i;
  assign op_st.rsp_data = op_st_rsp_data_i;
  assign op_st.rsp_poison = op_st_rsp_poison_i;
  assign op_st.rsp_mask = op_st_rsp_mask_i;
  assign op_st.rsp_mask_poison = op_st_rsp_mask_poison_i;
  assign wb_ld_valid_o = wb_ld.valid;
  assign wb_ld_slot_o = wb_ld.slot;
  assign wb_ld_grp_o = wb_ld.grp;
  assign wb_ld_data_o = wb_ld.data;
  assign wb_ld_be_o = wb_ld.be;
  assign wb_ld_poison_o = wb_ld.poison;
  assign wb_ld_last_o = wb_ld.last;
  assign wb_ld.grant = wb_ld_grant_i;
  assign cpl_ld_valid_o = cpl_ld.valid;
  assign cpl_ld_cpl_o = cpl_ld.cpl;
  assign cpl_st_valid_o = cpl_st.valid;
  assign cpl_st_cpl_o = cpl_st.cpl;
  assign ctl.head_ptr = ctl_head_ptr_i;
  assign ctl.tail_ptr = ctl_tail_ptr_i;
  assign ctl.oldest_uc_valid = ctl_oldest_uc_valid_i;
  assign ctl.oldest_uc_slot = ctl_oldest_uc_slot_i;
  assign ctl.committed = ctl_committed_i;
  assign ctl.squash_valid = ctl_squash_valid_i;
  assign ctl.squash_slot = ctl_squash_slot_i;
  assign ctl.squash_mask = ctl_squash_mask_i;
  assign ctl.squash_queued = ctl_squash_queued_i;
  assign ctl.squash_dq_keep = ctl_squash_dq_keep_i;
  assign ctl.squash_mids = ctl_squash_mids_i;
  assign ctl.enter_hold = ctl_enter_hold_i;
  assign ctl.stop_valid = ctl_stop_valid_i;
  assign ctl.stop_slot = ctl_stop_slot_i;
  assign ctl.stop_mid = ctl_stop_mid_i;
  assign mctl_st_prog_valid_o = mctl.st_prog_valid;
  assign mctl_st_prog_slot_o = mctl.st_prog_slot;
  assign mctl_st_prog_count_o = mctl.st_prog_count;
  assign mctl_st_prog_done_o = mctl.st_prog_done;
  assign mctl_ld_done_valid_o = mctl.ld_done_valid;
  assign mctl_ld_done_slot_o = mctl.ld_done_slot;
  assign mctl.q_mid = mctl_q_mid_i;
  assign mctl_q_started_o = mctl.q_started;
  assign mctl_q_end_o = mctl.q_end;
  assign mctl_q_clean_o = mctl.q_clean;
  assign mctl_q_fault_o = mctl.q_fault;
  assign mctl_q_stop_o = mctl.q_stop;
  assign mctl_q_cause_o = mctl.q_cause;
  assign mctl_q_tval_o = mctl.q_tval;
  assign mctl_q_vstart_o = mctl.q_vstart;
  assign mctl_q_trim_o = mctl.q_trim;
  assign mctl_q_err_o = mctl.q_err;
  assign mctl.rd_err_valid = mctl_rd_err_valid_i;
  assign mctl.rd_err_mid = mctl_rd_err_mid_i;
  assign mctl.rd_err_elem = mctl_rd_err_elem_i;
  assign mctl.rd_err_va = mctl_rd_err_va_i;
  assign xl_req_valid_o = xl.req_valid;
  assign xl_req_vaddr_o = xl.req_vaddr;
  assign xl_req_bytes_o = xl.req_bytes;
  assign xl_req_store_o = xl.req_store;
  assign xl_req_slot_o = xl.req_slot;
  assign xl.req_ready = xl_req_ready_i;
  assign xl.rsp_valid = xl_rsp_valid_i;
  assign xl.rsp_paddr = xl_rsp_paddr_i;
  assign xl.rsp_fault = xl_rsp_fault_i;
  assign xl_rsp_ready_o = xl.rsp_ready;
  assign mem_rd_valid_o = mem.rd_valid;
  assign mem_rd_addr_o = mem.rd_addr;
  assign mem_rd_beats_o = mem.rd_beats;
  assign mem_rd_mid_o = mem.rd_mid;
  assign mem_rd_elem_o = mem.rd_elem;
  assign mem_rd_elem_va_o = mem.rd_elem_va;
  assign mem.rd_ready = mem_rd_ready_i;
  assign mem.rdat_valid = mem_rdat_valid_i;
  assign mem.rdat_data = mem_rdat_data_i;
  assign mem.rdat_err = mem_rdat_err_i;
  assign mem.rdat_last = mem_rdat_last_i;
  assign mem.rdat_mid = mem_rdat_mid_i;
  assign mem_rdat_ready_o = mem.rdat_ready;
  assign mem_sa_valid_o = mem.sa_valid;
  assign mem_sa_addr_o = mem.sa_addr;
  assign mem_sa_beats_o = mem.sa_beats;
  assign mem_sa_mid_o = mem.sa_mid;
  assign mem_sa_tag_o = mem.sa_tag;
  assign mem_sa_vaddr_o = mem.sa_vaddr;
  assign mem.sa_ready = mem_sa_ready_i;
  assign mem_sd_valid_o = mem.sd_valid;
  assign mem_sd_data_o = mem.sd_data;
  assign mem_sd_strb_o = mem.sd_strb;
  assign mem_sd_elem_last_o = mem.sd_elem_last;
  assign mem_sd_last_o = mem.sd_last;
  assign mem_sd_mid_o = mem.sd_mid;
  assign mem.sd_ready = mem_sd_ready_i;
  assign sdrain.req = sdrain_req_i;
  assign sdrain_mem_req_o = sdrain.mem_req;
  assign sdrain_lsu_done_o = sdrain.lsu_done;
  assign err_valid_o = err.valid;
  assign err_rec_o = err.rec;
  assign err.ready = err_ready_i;

  pv_lsu u_lsu (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .mdisp(mdisp),
      .op_ld(op_ld),
      .op_st(op_st),
      .wb_ld(wb_ld),
      .cpl_ld(cpl_ld),
      .cpl_st(cpl_st),
      .ctl(ctl),
      .mctl(mctl),
      .xl(xl),
      .mem(mem),
      .sdrain(sdrain),
      .err(err)
  );

endmodule
