// Flat-port wrapper that lets the issue unit be synthesized and timed alone.
module pv_issue_flat
  import pv_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_i,
    input  logic                             issue_valid_i,
    output logic                             issue_ready_o,
    input  logic   [        31:0]            issue_insn_i,
    input  logic   [    XLEN-1:0]            issue_rs1_i,
    input  logic   [    XLEN-1:0]            issue_rs2_i,
    input  logic   [         2:0]            issue_frm_i,
    input  logic   [   TAG_W-1:0]            issue_tag_i,
    input  logic                             commit_valid_i,
    input  logic   [   TAG_W-1:0]            commit_tag_i,
    input  logic                             kill_valid_i,
    input  logic   [   TAG_W-1:0]            kill_tag_i,
    input  logic                             vrf_ready_i,
    output logic                             disp_valid_o,
    input  logic                             disp_ready_i,
    input  logic   [  SLOT_W-1:0]            disp_alloc_slot_i,
    output uop_t                             disp_uop_o,
    input  logic                             flush_i,
    input  logic                             hold_i,
    input  logic                             irq_stop_next_i,
    input  logic                             window_empty_i,
    output logic   [IQ_DEPTH-1:0][TAG_W-1:0] queue_tag_o,
    output logic   [IQ_PTR_W-1:0]            queue_head_o,
    output logic   [IQ_CNT_W-1:0]            queue_count_o,
    output logic                             accept_killed_o,
    output logic   [   TAG_W-1:0]            accept_killed_tag_o,
    input  logic                             restore_i,
    input  vtype_t                           arch_vtype_i,
    input  logic   [    VL_W-1:0]            arch_vl_i,
    input  logic   [  ELEM_W-1:0]            arch_vstart_i,
    output logic                             csr_commit_valid_o,
    output logic   [        11:0]            csr_commit_addr_o,
    output logic                             csr_commit_wen_o,
    output logic   [    XLEN-1:0]            csr_commit_wdata_o,
    input  logic                             csr_commit_hit_i,
    input  logic   [    XLEN-1:0]            csr_commit_rdata_i,
    output logic                             csr_vrf_valid_o,
    output logic   [        11:0]            csr_vrf_addr_o,
    output logic                             csr_vrf_wen_o,
    output logic   [    XLEN-1:0]            csr_vrf_wdata_o,
    input  logic                             csr_vrf_hit_i,
    input  logic   [    XLEN-1:0]            csr_vrf_rdata_i,
    output logic                             csr_err_valid_o,
    output logic   [        11:0]            csr_err_addr_o,
    output logic                             csr_err_wen_o,
    output logic   [    XLEN-1:0]            csr_err_wdata_o,
    input  logic                             csr_err_hit_i,
    input  logic   [    XLEN-1:0]            csr_err_rdata_i
);
  // INTERFACES
  pv_dispatch_if disp ();
  pv_issue_ctl_if ctl ();
  pv_csr_if csr_commit ();
  pv_csr_if csr_vrf ();
  pv_csr_if csr_err ();

  // FLAT PORTS
  assign disp_valid_o = disp.valid;
  assign disp.ready = disp_ready_i;
  assign disp.alloc_slot = disp_alloc_slot_i;
  assign disp_uop_o = disp.uop;
  assign ctl.flush = flush_i;
  assign ctl.hold = hold_i;
  assign ctl.irq_stop_next = irq_stop_next_i;
  assign ctl.window_empty = window_empty_i;
  assign queue_tag_o = ctl.queue_tag;
  assign queue_head_o = ctl.queue_head;
  assign queue_count_o = ctl.queue_count;
  assign accept_killed_o = ctl.accept_killed;
  assign accept_killed_tag_o = ctl.accept_killed_tag;
  assign ctl.restore = restore_i;
  assign ctl.arch_vtype = arch_vtype_i;
  assign ctl.arch_vl = arch_vl_i;
  assign ctl.arch_vstart = arch_vstart_i;
  assign csr_commit_valid_o = csr_commit.valid;
  assign csr_commit_addr_o = csr_commit.addr;
  assign csr_commit_wen_o = csr_commit.wen;
  assign csr_commit_wdata_o = csr_commit.wdata;
  assign csr_commit.hit = csr_commit_hit_i;
  assign csr_commit.rdata = csr_commit_rdata_i;
  assign csr_vrf_valid_o = csr_vrf.valid;
  assign csr_vrf_addr_o = csr_vrf.addr;
  assign csr_vrf_wen_o = csr_vrf.wen;
  assign csr_vrf_wdata_o = csr_vrf.wdata;
  assign csr_vrf.hit = csr_vrf_hit_i;
  assign csr_vrf.rdata = csr_vrf_rdata_i;
  assign csr_err_valid_o = csr_err.valid;
  assign csr_err_addr_o = csr_err.addr;
  assign csr_err_wen_o = csr_err.wen;
  assign csr_err_wdata_o = csr_err.wdata;
  assign csr_err.hit = csr_err_hit_i;
  assign csr_err.rdata = csr_err_rdata_i;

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
      .vrf_ready_i   (vrf_ready_i),
      .disp          (disp),
      .ctl           (ctl),
      .csr_commit    (csr_commit),
      .csr_vrf       (csr_vrf),
      .csr_err       (csr_err)
  );

endmodule
