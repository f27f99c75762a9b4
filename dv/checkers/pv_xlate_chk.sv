// Assertions on the micro-TLB: single hits, MMU flow control and shootdown handshake.
module pv_xlate_chk
  import pv_pkg::*;
(
    input logic             clk_i,
    input logic             rst_i,
    input logic             l2_valid,
    input logic [     15:0] l2_hit_vec,
    input logic             mmu_req_valid_o,
    input logic             mmu_req_ready_i,
    input logic [VPN_W-1:0] mmu_req_vpn_o,
    input logic [      2:0] mmu_inflight,
    input logic             sfence_req_i,
    input logic             sfence_ack_o,
    input logic             rsp_valid,
    input logic             rsp_ready,
    input logic [ PA_W-1:0] rsp_paddr
);

  // A page is never held twice, so a lookup hits at most one entry.
  one_hit :
  assert property (@(posedge clk_i) disable iff (rst_i) l2_valid |-> $onehot0(l2_hit_vec));

  mmu_hold :
  assert property (@(posedge clk_i) disable iff (rst_i)
      mmu_req_valid_o && !mmu_req_ready_i |=> mmu_req_valid_o && $stable(
      mmu_req_vpn_o
  ));
  mmu_bound :
  assert property (@(posedge clk_i) disable iff (rst_i) mmu_inflight <= 3'd4);

  rsp_hold :
  assert property (@(posedge clk_i) disable iff (rst_i)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_paddr
  ));

  ack_pulse :
  assert property (@(posedge clk_i) disable iff (rst_i) sfence_ack_o |=> !sfence_ack_o);
  ack_asked :
  assert property (@(posedge clk_i) disable iff (rst_i) sfence_ack_o |-> sfence_req_i);

  reset_quiet :
  assert property (@(posedge clk_i) rst_i |-> !mmu_req_valid_o && !sfence_ack_o);

endmodule

bind pv_xlate pv_xlate_chk u_pv_xlate_chk (
    .clk_i          (clk_i),
    .rst_i          (rst_i),
    .l2_valid       (l2_valid),
    .l2_hit_vec     (l2_hit_vec),
    .mmu_req_valid_o(mmu_req_valid_o),
    .mmu_req_ready_i(mmu_req_ready_i),
    .mmu_req_vpn_o  (mmu_req_vpn_o),
    .mmu_inflight   (mmu_inflight),
    .sfence_req_i   (sfence_req_i),
    .sfence_ack_o   (sfence_ack_o),
    .rsp_valid      (xl.rsp_valid),
    .rsp_ready      (xl.rsp_ready),
    .rsp_paddr      (xl.rsp_paddr)
);
