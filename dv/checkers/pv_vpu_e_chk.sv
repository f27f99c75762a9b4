// Assertions on the PV-E ports in reset.
module pv_vpu_e_chk (
    input logic clk_i,
    input logic rst_i,
    input logic issue_ready_o,
    input logic rsp_valid_o,
    input logic fence_ack_o,
    input logic err_irq_o,
    input logic tcm_req_valid_o
);

  // QUIET OUTPUTS IN RESET
  // Checked with no disable and from the first cycle of a reset, before any
  // register has cleared.
  logic [4:0] high;

  assign high = {issue_ready_o, rsp_valid_o, fence_ack_o, err_irq_o, tcm_req_valid_o};

  a_reset_quiet :
  assert property (@(posedge clk_i) rst_i |-> high == '0)
  else $error("valid, ready, ack or request output high in reset: %b", high);

endmodule

bind pv_vpu_e pv_vpu_e_chk u_pv_vpu_e_chk (
    .clk_i          (clk_i),
    .rst_i          (rst_i),
    .issue_ready_o  (issue_ready_o),
    .rsp_valid_o    (rsp_valid_o),
    .fence_ack_o    (fence_ack_o),
    .err_irq_o      (err_irq_o),
    .tcm_req_valid_o(tcm_req_valid_o)
);
