// Assertions on the TCM interface: request hold, response bounds and buffer room.
module pv_tcm_chk
  import pv_pkg::*;
(
    input logic              clk_i,
    input logic              rst_i,
    input logic              tcm_req_valid_o,
    input logic              tcm_req_ready_i,
    input logic [      31:0] tcm_req_addr_o,
    input logic              tcm_req_we_o,
    input logic [MEM_DW-1:0] tcm_req_wdata_o,
    input logic [MEM_DB-1:0] tcm_req_strb_o,
    input logic              tcm_rsp_valid_i,
    input logic [       3:0] pq_count,
    input logic              rb_push,
    input logic [       3:0] rb_count,
    input logic              err_valid,
    input logic              err_ready
);

  req_hold :
  assert property (@(posedge clk_i) disable iff (rst_i)
      tcm_req_valid_o && !tcm_req_ready_i |=> tcm_req_valid_o && $stable(
      tcm_req_addr_o
  ) && $stable(
      tcm_req_we_o
  ) && $stable(
      tcm_req_wdata_o
  ) && $stable(
      tcm_req_strb_o
  ));

  req_aligned :
  assert property (@(posedge clk_i) disable iff (rst_i)
      tcm_req_valid_o |-> tcm_req_addr_o[MEM_BEAT_OFS_W-1:0] == '0);

  reset_quiet :
  assert property (@(posedge clk_i) rst_i |-> !tcm_req_valid_o);

  // The TCM answers only requests it has taken.
  rsp_expected :
  assert property (@(posedge clk_i) disable iff (rst_i) tcm_rsp_valid_i |-> pq_count != '0);
  pending_bound :
  assert property (@(posedge clk_i) disable iff (rst_i) pq_count <= 4'd8);

  // Read responses have no ready, so every read beat holds a place in the buffer.
  rb_room :
  assert property (@(posedge clk_i) disable iff (rst_i) rb_push |-> rb_count < 4'd8);

  err_hold :
  assert property (@(posedge clk_i) disable iff (rst_i) err_valid && !err_ready |=> err_valid);

endmodule

bind pv_tcm pv_tcm_chk u_pv_tcm_chk (
    .clk_i          (clk_i),
    .rst_i          (rst_i),
    .tcm_req_valid_o(tcm_req_valid_o),
    .tcm_req_ready_i(tcm_req_ready_i),
    .tcm_req_addr_o (tcm_req_addr_o),
    .tcm_req_we_o   (tcm_req_we_o),
    .tcm_req_wdata_o(tcm_req_wdata_o),
    .tcm_req_strb_o (tcm_req_strb_o),
    .tcm_rsp_valid_i(tcm_rsp_valid_i),
    .pq_count       (pq_count),
    .rb_push        (rb_push),
    .rb_count       (rb_count),
    .err_valid      (err.valid),
    .err_ready      (err.ready)
);
