// Assertions on the range checker: response hold, fixed latency and an idle drain.
module pv_range_chk
  import pv_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_i,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic                  rsp_valid,
    input logic                  rsp_ready,
    input logic       [PA_W-1:0] rsp_paddr,
    input mmu_fault_e            rsp_fault,
    input logic                  sdrain_req
);

  rsp_hold :
  assert property (@(posedge clk_i) disable iff (rst_i)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_paddr
  ) && $stable(
      rsp_fault
  ));

  // Only access faults are raised, and nothing is ever cached.
  no_page_fault :
  assert property (@(posedge clk_i) disable iff (rst_i) rsp_valid |-> rsp_fault != MMU_PAGE_FAULT);
  no_drain :
  assert property (@(posedge clk_i) !sdrain_req);

  // A request is answered two cycles after it is taken unless the response stage is held.
  fixed_latency :
  assert property (@(posedge clk_i) disable iff (rst_i)
      req_valid && req_ready ##1 (!rsp_valid || rsp_ready) |=> rsp_valid);

  // The request ready falls only after a request is taken.
  req_ready_kept :
  assert property (@(posedge clk_i) disable iff (rst_i) req_ready && !req_valid |=> req_ready);
  reset_quiet :
  assert property (@(posedge clk_i) rst_i |-> !req_ready && !rsp_valid);

endmodule

bind pv_range pv_range_chk u_pv_range_chk (
    .clk_i     (clk_i),
    .rst_i     (rst_i),
    .req_valid (xl.req_valid),
    .req_ready (xl.req_ready),
    .rsp_valid (xl.rsp_valid),
    .rsp_ready (xl.rsp_ready),
    .rsp_paddr (xl.rsp_paddr),
    .rsp_fault (xl.rsp_fault),
    .sdrain_req(sdrain.req)
);
