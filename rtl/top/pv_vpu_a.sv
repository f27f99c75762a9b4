// PV-A vector unit: full V at ELEN 64, host MMU port and AXI4 master.
module pv_vpu_a
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    // ISSUE
    input  logic             issue_valid_i,
    output logic             issue_ready_o,
    input  logic [     31:0] issue_insn_i,
    input  logic [ XLEN-1:0] issue_rs1_i,
    input  logic [ XLEN-1:0] issue_rs2_i,
    input  logic [      2:0] issue_frm_i,
    input  logic [TAG_W-1:0] issue_tag_i,

    // COMMIT AND KILL
    input logic             commit_valid_i,
    input logic [TAG_W-1:0] commit_tag_i,
    input logic             kill_valid_i,
    input logic [TAG_W-1:0] kill_tag_i,

    // RESPONSE
    output logic             rsp_valid_o,
    input  logic             rsp_ready_i,
    output logic [      1:0] rsp_kind_o,
    output logic [TAG_W-1:0] rsp_tag_o,
    output logic [      1:0] rsp_status_o,
    output logic [ XLEN-1:0] rsp_scalar_o,
    output logic [     15:0] rsp_vl_o,
    output logic [      5:0] rsp_cause_o,
    output logic [ XLEN-1:0] rsp_tval_o,
    output logic [     15:0] rsp_vstart_o,
    output logic [      4:0] rsp_fflags_o,
    output logic             flags_pending_o,

    // INTERRUPTS AND FENCE
    input  logic             irq_req_i,
    input  logic             fence_req_i,
    input  logic             fence_has_tag_i,
    input  logic [TAG_W-1:0] fence_tag_i,
    output logic             fence_ack_o,
    output logic             err_irq_o,

    // MMU
    output logic             mmu_req_valid_o,
    input  logic             mmu_req_ready_i,
    output logic [VPN_W-1:0] mmu_req_vpn_o,
    output logic             mmu_req_store_o,
    input  logic             mmu_rsp_valid_i,
    input  logic [PPN_W-1:0] mmu_rsp_ppn_i,
    input  logic [      1:0] mmu_rsp_size_i,
    input  logic [      1:0] mmu_rsp_fault_i,

    // SHOOTDOWN
    input  logic             sfence_req_i,
    input  logic [      1:0] sfence_kind_i,
    input  logic [     15:0] sfence_asid_i,
    input  logic [VPN_W-1:0] sfence_vpn_i,
    output logic             sfence_ack_o,

    // AXI4 MASTER
    output logic [AXI_ID_W-1:0] m_axi_awid_o,
    output logic [    PA_W-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  MEM_DW-1:0] m_axi_wdata_o,
    output logic [  MEM_DB-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [AXI_ID_W-1:0] m_axi_arid_o,
    output logic [    PA_W-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [  MEM_DW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  // UNIT INTERFACES
  pv_dispatch_if disp ();
  pv_ctl_if ctl ();
  pv_issue_ctl_if ictl ();
  pv_csr_if csr_commit ();
  pv_csr_if csr_vrf ();
  pv_csr_if csr_err ();

  pv_fu_if fu_alu ();
  pv_fu_if fu_mul ();
  pv_fu_if fu_fpu ();
  pv_fu_if fu_perm ();
  pv_enter_if enter ();
  pv_mdisp_if mdisp ();

  pv_opreq_if op_alu ();
  pv_opreq_if op_mul ();
  pv_opreq_if op_fpu ();
  pv_opreq_if op_perm ();
  pv_opreq_if op_ld ();
  pv_opreq_if op_st ();

  pv_wb_if wb_alu ();
  pv_wb_if wb_mul ();
  pv_wb_if wb_fpu ();
  pv_wb_if wb_perm ();
  pv_wb_if wb_ld ();

  pv_cpl_if cpl_alu ();
  pv_cpl_if cpl_mul ();
  pv_cpl_if cpl_fpu ();
  pv_cpl_if cpl_perm ();
  pv_cpl_if cpl_ld ();
  pv_cpl_if cpl_st ();

  pv_vrf_rd_if vrf_rd ();
  pv_vrf_wr_if vrf_wr ();
  pv_mask_if vrf_mask ();
  pv_undo_if undo ();

  pv_xlate_if xl ();
  pv_mem_if mem ();
  pv_memctl_if mctl ();
  pv_sdrain_if sdrain ();

  pv_err_if err_vrf ();
  pv_err_if err_lsu ();
  pv_err_if err_mem ();

  logic vrf_ready;

  // ISSUE AND DECODE
  pv_issue u_issue (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .issue_valid_i (issue_valid_i),
      .issue_ready_o (issue_ready_o),
      .issue_insn_i  (issue_insn_i),
      .issue_rs1_i   (issue_rs1_i),
      .issue_rs2_i   (issue_rs2_i),
      .issue_frm_i   (issue_frm_i),
      .issue_tag_i   (issue_tag_i),
      .commit_valid_i(commit_valid_i),
      .commit_tag_i  (commit_tag_i),
      .kill_valid_i  (kill_valid_i),
      .kill_tag_i    (kill_tag_i),
      .vrf_ready_i   (vrf_ready),
      .disp          (disp),
      .ctl           (ictl),
      .csr_commit    (csr_commit),
      .csr_vrf       (csr_vrf),
      .csr_err       (csr_err)
  );

  // SEQUENCER AND SCOREBOARD
  pv_seq u_seq (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .disp    (disp),
      .enter   (enter),
      .mdisp   (mdisp),
      .ctl     (ctl),
      .fu_alu  (fu_alu),
      .fu_mul  (fu_mul),
      .fu_fpu  (fu_fpu),
      .fu_perm (fu_perm),
      .op_alu  (op_alu),
      .op_mul  (op_mul),
      .op_fpu  (op_fpu),
      .op_perm (op_perm),
      .op_ld   (op_ld),
      .op_st   (op_st),
      .wb_alu  (wb_alu),
      .wb_mul  (wb_mul),
      .wb_fpu  (wb_fpu),
      .wb_perm (wb_perm),
      .wb_ld   (wb_ld),
      .cpl_alu (cpl_alu),
      .cpl_mul (cpl_mul),
      .cpl_fpu (cpl_fpu),
      .cpl_perm(cpl_perm),
      .cpl_ld  (cpl_ld),
      .cpl_st  (cpl_st),
      .vrf_rd  (vrf_rd),
      .vrf_wr  (vrf_wr),
      .mask    (vrf_mask),
      .undo    (undo)
  );

  // REGISTER FILE
  pv_vrf u_vrf (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .ready_o(vrf_ready),
      .rd     (vrf_rd),
      .wr     (vrf_wr),
      .mask   (vrf_mask),
      .undo   (undo),
      .err    (err_vrf),
      .csr    (csr_vrf)
  );

  // INTEGER AND FIXED-POINT LANES
  pv_alu u_alu (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .fu   (fu_alu),
      .op   (op_alu),
      .wb   (wb_alu),
      .cpl  (cpl_alu),
      .ctl  (ctl)
  );

  // MULTIPLY AND DIVIDE
  pv_mul u_mul (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .fu   (fu_mul),
      .op   (op_mul),
      .wb   (wb_mul),
      .cpl  (cpl_mul),
      .ctl  (ctl)
  );

  // FLOATING POINT
  pv_fpu u_fpu (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .fu   (fu_fpu),
      .op   (op_fpu),
      .wb   (wb_fpu),
      .cpl  (cpl_fpu),
      .ctl  (ctl)
  );

  // LOAD-STORE
  pv_lsu u_lsu (
      .clk_i (clk_i),
      .rst_i (rst_i),
      .mdisp (mdisp),
      .op_ld (op_ld),
      .op_st (op_st),
      .wb_ld (wb_ld),
      .cpl_ld(cpl_ld),
      .cpl_st(cpl_st),
      .ctl   (ctl),
      .mctl  (mctl),
      .xl    (xl),
      .mem   (mem),
      .sdrain(sdrain),
      .err   (err_lsu)
  );

  // TRANSLATION
  pv_xlate u_xlate (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .xl             (xl),
      .sdrain         (sdrain),
      .mmu_req_valid_o(mmu_req_valid_o),
      .mmu_req_ready_i(mmu_req_ready_i),
      .mmu_req_vpn_o  (mmu_req_vpn_o),
      .mmu_req_store_o(mmu_req_store_o),
      .mmu_rsp_valid_i(mmu_rsp_valid_i),
      .mmu_rsp_ppn_i  (mmu_rsp_ppn_i),
      .mmu_rsp_size_i (mmu_rsp_size_i),
      .mmu_rsp_fault_i(mmu_rsp_fault_i),
      .sfence_req_i   (sfence_req_i),
      .sfence_kind_i  (sfence_kind_i),
      .sfence_asid_i  (sfence_asid_i),
      .sfence_vpn_i   (sfence_vpn_i),
      .sfence_ack_o   (sfence_ack_o)
  );

  // AXI MEMORY INTERFACE
  pv_axi u_axi (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .mem            (mem),
      .mctl           (mctl),
      .ctl            (ctl),
      .sdrain         (sdrain),
      .err            (err_mem),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  // COMMIT AND TRAP
  logic             trim_end_valid;  // observed by the testbench
  logic [TAG_W-1:0] trim_end_tag;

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
      .trim_end_valid_o(trim_end_valid),
      .trim_end_tag_o  (trim_end_tag),
      .disp            (disp),
      .enter           (enter),
      .ctl             (ctl),
      .ictl            (ictl),
      .cpl_alu         (cpl_alu),
      .cpl_mul         (cpl_mul),
      .cpl_fpu         (cpl_fpu),
      .cpl_perm        (cpl_perm),
      .cpl_ld          (cpl_ld),
      .cpl_st          (cpl_st),
      .undo            (undo),
      .mctl            (mctl),
      .csr             (csr_commit)
  );

  // ERROR LOG
  pv_errlog u_errlog (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .src_vrf  (err_vrf),
      .src_lsu  (err_lsu),
      .src_mem  (err_mem),
      .csr      (csr_err),
      .err_irq_o(err_irq_o)
  );

  // PERMUTE AND REDUCE
  pv_perm u_perm (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .fu   (fu_perm),
      .op   (op_perm),
      .wb   (wb_perm),
      .cpl  (cpl_perm),
      .ctl  (ctl)
  );

endmodule
