// Assertions on the PV-A ports in reset.
module pv_vpu_a_chk (
    input logic clk_i,
    input logic rst_i,
    input logic issue_ready_o,
    input logic rsp_valid_o,
    input logic fence_ack_o,
    input logic err_irq_o,
    input logic mmu_req_valid_o,
    input logic sfence_ack_o,
    input logic m_axi_awvalid_o,
    input logic m_axi_wvalid_o,
    input logic m_axi_bready_o,
    input logic m_axi_arvalid_o,
    input logic m_axi_rready_o
);

  // QUIET OUTPUTS IN RESET
  // Checked with no disable and from the first cycle of a reset, before any
  // register has cleared.
  logic [10:0] high;

  assign high = {
    issue_ready_o,
    rsp_valid_o,
    fence_ack_o,
    err_irq_o,
    mmu_req_valid_o,
    sfence_ack_o,
    m_axi_awvalid_o,
    m_axi_wvalid_o,
    m_axi_bready_o,
    m_axi_arvalid_o,
    m_axi_rready_o
  };

  a_reset_quiet :
  assert property (@(posedge clk_i) rst_i |-> high == '0)
  else $error("valid, ready, ack or request output high in reset: %b", high);

endmodule

bind pv_vpu_a pv_vpu_a_chk u_pv_vpu_a_chk (
    .clk_i          (clk_i),
    .rst_i          (rst_i),
    .issue_ready_o  (issue_ready_o),
    .rsp_valid_o    (rsp_valid_o),
    .fence_ack_o    (fence_ack_o),
    .err_irq_o      (err_irq_o),
    .mmu_req_valid_o(mmu_req_valid_o),
    .sfence_ack_o   (sfence_ack_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_bready_o (m_axi_bready_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_rready_o (m_axi_rready_o)
);
