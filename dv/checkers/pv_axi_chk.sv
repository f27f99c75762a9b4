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
    input logic                                     aw_complete,
    input logic                                     aw_dead,
    input logic [                  4:0]             aw_dist,
    input logic [                  4:0]             w_dist,
    input logic [                  4:0]             fill_dist,
    input logic [   AXI_MAX_BURSTS-1:0]             aq_complete,
    input logic [   AXI_MAX_BURSTS-1:0][ELEM_W-1:0] aq_elem_last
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
  // A burst is announced on AW only once all its data is present and released.
  aw_released_only :
  assert property (@(posedge clk_i) disable iff (rst_i)
      aw_load |-> aw_released && aw_complete && !aw_dead);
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
      rst_i |-> !m_axi_rready_o && !m_axi_bready_o && !rd_fire && !sa_fire && !sd_fire);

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
    .aw_complete    (aq_complete[aq_aw]),
    .aw_dead        (aq_dead[aq_aw]),
    .aw_dist        (aw_dist),
    .w_dist         (w_dist),
    .fill_dist      (fill_dist),
    .aq_complete    (aq_complete),
    .aq_elem_last   (aq_elem_last)
);
