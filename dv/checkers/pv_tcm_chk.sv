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
    input logic              rd_valid,
    input logic              rd_ready,
    input logic [       3:0] pq_count,
    input logic              rb_push,
    input logic [       3:0] rb_count,
    input logic              err_valid,
    input logic              err_ready,

    // PORTS OF THE STORE PATH
    input logic [ MID_W-1:0] head_ptr,
    input logic [ MID_W-1:0] tail_ptr,
    input logic [ SLOTS-1:0] committed,
    input logic              squash_valid,
    input logic [ SLOTS-1:0] squash_mask,
    input logic              squash_queued,
    input logic [ MID_W-1:0] squash_dq_keep,
    input logic              rel_valid,
    input logic [SLOT_W-1:0] rel_slot,
    input logic [  VL_W-1:0] rel_count,
    input logic              wr_idle,
    input logic              sa_valid,
    input logic              sa_ready,
    input logic [ MID_W-1:0] sa_mid,
    input logic [       2:0] sa_beats,
    input logic              sd_valid,
    input logic              sd_ready,
    input logic [ MID_W-1:0] sd_mid,
    input logic [ELEM_W-1:0] sd_elem_last,
    input logic              sd_last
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

  // The read ready falls only after a burst is taken.
  rd_ready_kept :
  assert property (@(posedge clk_i) disable iff (rst_i) rd_ready && !rd_valid |=> rd_ready);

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

  // STORE PATH
  logic [MIDS-1:0] mid_killed;

  pv_store_chk u_store (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .head_ptr      (head_ptr),
      .tail_ptr      (tail_ptr),
      .committed     (committed),
      .squash_valid  (squash_valid),
      .squash_mask   (squash_mask),
      .squash_queued (squash_queued),
      .squash_dq_keep(squash_dq_keep),
      .rel_valid     (rel_valid),
      .rel_slot      (rel_slot),
      .rel_count     (rel_count),
      .wr_idle       (wr_idle),
      .sa_valid      (sa_valid),
      .sa_ready      (sa_ready),
      .sa_mid        (sa_mid),
      .sa_beats      (sa_beats),
      .sd_valid      (sd_valid),
      .sd_ready      (sd_ready),
      .sd_mid        (sd_mid),
      .sd_elem_last  (sd_elem_last),
      .sd_last       (sd_last),
      .beat_out      (tcm_req_valid_o && tcm_req_ready_i && tcm_req_we_o),
      .killed_o      (mid_killed)
  );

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
    .rd_valid       (mem.rd_valid),
    .rd_ready       (mem.rd_ready),
    .pq_count       (pq_count),
    .rb_push        (rb_push),
    .rb_count       (rb_count),
    .err_valid      (err.valid),
    .err_ready      (err.ready),
    .head_ptr       (ctl.head_ptr),
    .tail_ptr       (ctl.tail_ptr),
    .committed      (ctl.committed),
    .squash_valid   (ctl.squash_valid),
    .squash_mask    (ctl.squash_mask),
    .squash_queued  (ctl.squash_queued),
    .squash_dq_keep (MID_W'(ctl.squash_dq_keep)),
    .rel_valid      (mctl.rel_valid),
    .rel_slot       (mctl.rel_slot),
    .rel_count      (mctl.rel_count),
    .wr_idle        (mctl.wr_idle),
    .sa_valid       (mem.sa_valid),
    .sa_ready       (mem.sa_ready),
    .sa_mid         (mem.sa_mid),
    .sa_beats       (mem.sa_beats),
    .sd_valid       (mem.sd_valid),
    .sd_ready       (mem.sd_ready),
    .sd_mid         (mem.sd_mid),
    .sd_elem_last   (mem.sd_elem_last),
    .sd_last        (mem.sd_last)
);
