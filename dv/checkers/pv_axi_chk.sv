// Assertions on the AXI master: channel stability, burst shape and tracker bounds.
module pv_axi_chk
  import pv_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_i,
    input logic [$clog2(LDBUF_BEATS):0]             lb_space,
    input logic                                     m_axi_arvalid_o,
    input logic                                     m_axi_arready_i,
    input logic [             PA_W-1:0]             m_axi_araddr_o,
    input logic [                  7:0]             m_axi_arlen_o,
    input logic                                     m_axi_awvalid_o,
    input logic                                     m_axi_awready_i,
    input logic [             PA_W-1:0]             m_axi_awaddr_o,
    input logic [                  7:0]             m_axi_awlen_o,
    input logic                                     m_axi_wvalid_o,
    input logic                                     m_axi_wready_i,
    input logic [           MEM_DW-1:0]             m_axi_wdata_o,
    input logic [           MEM_DB-1:0]             m_axi_wstrb_o,
    input logic                                     m_axi_wlast_o,
    input logic                                     m_axi_bvalid_i,
    input logic                                     m_axi_bready_o,
    input logic                                     m_axi_rvalid_i,
    input logic                                     m_axi_rready_o,
    input logic [                  4:0]             rt_count,
    input logic [                  4:0]             aq_count,
    input logic [                  4:0]             db_count,
    input logic                                     rd_fire,
    input logic                                     sa_fire,
    input logic                                     sd_fire,
    input logic                                     aw_load,
    input logic                                     aw_released,
    input logic                                     aw_committed,
    input logic                                     aw_started,
    input logic                                     aw_dead,
    input logic [                  4:0]             aw_dist,
    input logic [                  4:0]             w_dist,
    input logic [                  4:0]             fill_dist,
    input logic [   AXI_MAX_BURSTS-1:0]             aq_complete,
    input logic [   AXI_MAX_BURSTS-1:0][ELEM_W-1:0] aq_elem_last,

    // PORTS OF THE STORE AND READ PATHS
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
    input logic              rd_idle,
    input logic              sa_valid,
    input logic              sa_ready,
    input logic [ MID_W-1:0] sa_mid,
    input logic [       2:0] sa_beats,
    input logic              sd_valid,
    input logic              sd_ready,
    input logic [ MID_W-1:0] sd_mid,
    input logic [ELEM_W-1:0] sd_elem_last,
    input logic              sd_last,
    input logic              rd_valid,
    input logic              rd_ready,
    input logic [ MID_W-1:0] rd_mid,
    input logic [       2:0] rd_beats,
    input logic              rdat_valid,
    input logic              rdat_ready,
    input logic [ MID_W-1:0] rdat_mid
);

  function automatic logic in_page(input logic [PA_W-1:0] addr, input logic [7:0] len);
    return (13'(addr[11:0]) + ((13'(len) + 13'd1) << 5)) <= 13'd4096;
  endfunction

  // CHANNEL STABILITY
  ar_hold :
  assert property (@(posedge clk_i) disable iff (rst_i)
      m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(
      m_axi_araddr_o
  ) && $stable(
      m_axi_arlen_o
  ));
  aw_hold :
  assert property (@(posedge clk_i) disable iff (rst_i)
      m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      m_axi_awaddr_o
  ) && $stable(
      m_axi_awlen_o
  ));
  w_hold :
  assert property (@(posedge clk_i) disable iff (rst_i)
      m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
      m_axi_wdata_o
  ) && $stable(
      m_axi_wstrb_o
  ) && $stable(
      m_axi_wlast_o
  ));

  // BURST SHAPE
  ar_shape :
  assert property (@(posedge clk_i) disable iff (rst_i)
      m_axi_arvalid_o |-> m_axi_arlen_o < 8'(AXI_MAX_BEATS) && m_axi_araddr_o[4:0] == '0
                          && in_page(
      m_axi_araddr_o, m_axi_arlen_o
  ));
  aw_shape :
  assert property (@(posedge clk_i) disable iff (rst_i)
      m_axi_awvalid_o |-> m_axi_awlen_o < 8'(AXI_MAX_BEATS) && m_axi_awaddr_o[4:0] == '0
                          && in_page(
      m_axi_awaddr_o, m_axi_awlen_o
  ));

  // TRACKERS
  rt_bound :
  assert property (@(posedge clk_i) disable iff (rst_i) rt_count <= 5'(AXI_MAX_BURSTS));
  aq_bound :
  assert property (@(posedge clk_i) disable iff (rst_i) aq_count <= 5'(AXI_MAX_BURSTS));
  db_bound :
  assert property (@(posedge clk_i) disable iff (rst_i) db_count <= 5'd16);
  r_expected :
  assert property (@(posedge clk_i) disable iff (rst_i)
      m_axi_rvalid_i && m_axi_rready_o |-> rt_count != '0);
  b_expected :
  assert property (@(posedge clk_i) disable iff (rst_i)
      m_axi_bvalid_i && m_axi_bready_o |-> aq_count != '0);

  // NOTHING ACCEPTED IN RESET
  // STORE RELEASE
  // A burst is announced on AW only once it is released and its first beat is in.
  aw_released_only :
  assert property (@(posedge clk_i) disable iff (rst_i)
      aw_load |-> (aw_released || aw_committed) && aw_started && !aw_dead);
  pointer_order :
  assert property (@(posedge clk_i) disable iff (rst_i)
      w_dist <= aw_dist && aw_dist <= aq_count && fill_dist <= aq_count);

  // The release point of a burst, its last element, is fixed once all its
  // data is in, so that the commit count it waits for cannot move.
  for (genvar i = 0; i < AXI_MAX_BURSTS; i++) begin : g_release_point
    release_point_stable :
    assert property (@(posedge clk_i) disable iff (rst_i)
        aq_complete[i] |=> !aq_complete[i] || $stable(
        aq_elem_last[i]
    ));
  end

  // LOAD DATA BUFFER
  // Space is reserved before a read leaves, so read data is never refused.
  rready_high :
  assert property (@(posedge clk_i) !rst_i |-> m_axi_rready_o);
  ldbuf_bound :
  assert property (@(posedge clk_i) disable iff (rst_i) lb_space <= ($clog2(
      LDBUF_BEATS
  ) + 1)'(LDBUF_BEATS));

  reset_quiet :
  assert property (@(posedge clk_i)
      rst_i |-> !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_rready_o &&
      !m_axi_bready_o && !rd_fire && !sa_fire && !sd_fire);

  // STORE PATH
  logic [MIDS-1:0] mid_killed;

  pv_store_chk #(
      .COMMIT_RELEASE(1'b1)
  ) u_store (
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
      .beat_out      (m_axi_wvalid_o && m_axi_wready_i),
      .killed_o      (mid_killed)
  );

  // LOAD DATA BUFFER
  // Each id holds the beats it has reserved and not yet handed to load
  // write-back. A squash gives them back. The space in use always equals
  // the beats held, no beat is handed over beyond those reserved, and the
  // read side is idle only when none is held.
  localparam int LB_W = $clog2(LDBUF_BEATS) + 1;

  logic [MIDS-1:0][LB_W-1:0] lb_held;
  logic [LB_W+3:0]           lb_held_sum;
  logic                      rd_fire_port;
  logic                      rdat_fire_port;

  assign rd_fire_port   = rd_valid && rd_ready;
  assign rdat_fire_port = rdat_valid && rdat_ready;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      lb_held <= '0;
    end else begin
      for (int m = 0; m < MIDS; m++) begin
        logic [LB_W-1:0] count;
        count = lb_held[m];
        if (rdat_fire_port && rdat_mid == MID_W'(m)) count = count - 1'b1;
        if (rd_fire_port && rd_mid == MID_W'(m)) count = count + LB_W'(rd_beats);
        lb_held[m] <= mid_killed[m] ? '0 : count;
      end
    end
  end

  always_comb begin
    lb_held_sum = '0;
    for (int m = 0; m < MIDS; m++) lb_held_sum = lb_held_sum + (LB_W + 4)'(lb_held[m]);
  end

  ldbuf_space :
  assert property (@(posedge clk_i) disable iff (rst_i)
      (LB_W + 4)'(LB_W'(LDBUF_BEATS) - lb_space) == lb_held_sum);
  ldbuf_once :
  assert property (@(posedge clk_i) disable iff (rst_i) rdat_fire_port |-> lb_held[rdat_mid] != '0);
  ldbuf_kept :
  assert property (@(posedge clk_i) disable iff (rst_i) rd_idle |-> lb_held_sum == '0);

endmodule

bind pv_axi pv_axi_chk u_pv_axi_chk (
    .lb_space       (lb_space),
    .clk_i          (clk_i),
    .rst_i          (rst_i),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_araddr_o (m_axi_araddr_o),
    .m_axi_arlen_o  (m_axi_arlen_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o),
    .rt_count       (rt_count),
    .aq_count       (aq_count),
    .db_count       (db_count),
    .rd_fire        (rd_fire),
    .sa_fire        (sa_fire),
    .sd_fire        (sd_fire),
    .aw_load        (aw_load),
    .aw_released    (aq_released[aq_aw]),
    .aw_committed   (mid_committed[aq_mid[aq_aw]]),
    .aw_started     (aq_filled[aq_aw] != '0),
    .aw_dead        (aq_dead[aq_aw]),
    .aw_dist        (aw_dist),
    .w_dist         (w_dist),
    .fill_dist      (fill_dist),
    .aq_complete    (aq_complete),
    .aq_elem_last   (aq_elem_last),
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
    .rd_idle        (mctl.rd_idle),
    .sa_valid       (mem.sa_valid),
    .sa_ready       (mem.sa_ready),
    .sa_mid         (mem.sa_mid),
    .sa_beats       (mem.sa_beats),
    .sd_valid       (mem.sd_valid),
    .sd_ready       (mem.sd_ready),
    .sd_mid         (mem.sd_mid),
    .sd_elem_last   (mem.sd_elem_last),
    .sd_last        (mem.sd_last),
    .rd_valid       (mem.rd_valid),
    .rd_ready       (mem.rd_ready),
    .rd_mid         (mem.rd_mid),
    .rd_beats       (mem.rd_beats),
    .rdat_valid     (mem.rdat_valid),
    .rdat_ready     (mem.rdat_ready),
    .rdat_mid       (mem.rdat_mid)
);
