// Formal harness of the AXI store path: release before W and the fate of one tagged store beat.
module pv_axi_st_fv
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    // STORE BURSTS AND DATA
    input logic              sa_valid_i,
    input logic [  PA_W-1:0] sa_addr_i,
    input logic [       2:0] sa_beats_i,
    input logic [ MID_W-1:0] sa_mid_i,
    input logic              sd_valid_i,
    input logic [MEM_DW-1:0] sd_data_i,
    input logic [MEM_DB-1:0] sd_strb_i,
    input logic [ELEM_W-1:0] sd_elem_last_i,
    input logic              sd_last_i,
    input logic [ MID_W-1:0] sd_mid_i,
    input logic              pick_i,          // tag the store beat offered now

    // READS
    input logic             rd_valid_i,
    input logic [ PA_W-1:0] rd_addr_i,
    input logic [      2:0] rd_beats_i,
    input logic [MID_W-1:0] rd_mid_i,
    input logic             rdat_ready_i,

    // COMMIT SIDE
    input logic              rel_valid_i,
    input logic [SLOT_W-1:0] rel_slot_i,
    input logic [  VL_W-1:0] rel_count_i,
    input logic [  SLOT_W:0] head_ptr_i,
    input logic [  SLOT_W:0] tail_ptr_i,
    input logic [ SLOTS-1:0] committed_i,
    input logic              squash_valid_i,
    input logic [SLOT_W-1:0] squash_slot_i,
    input logic [ SLOTS-1:0] squash_mask_i,
    input logic              squash_queued_i,
    input logic [ MID_W-1:0] squash_from_i,
    input logic              drain_req_i,
    input logic              err_ready_i,

    // AXI SLAVE
    input logic              awready_i,
    input logic              wready_i,
    input logic [       1:0] bresp_i,
    input logic              bvalid_i,
    input logic              arready_i,
    input logic [MEM_DW-1:0] rdata_i,
    input logic [       1:0] rresp_i,
    input logic              rlast_i,
    input logic              rvalid_i
);

  pv_mem_if mem ();
  pv_memctl_if mctl ();
  pv_ctl_if ctl ();
  pv_sdrain_if sdrain ();
  pv_err_if err ();

  logic [  MIDS-1:0] killed;

  logic              awvalid;
  logic              wvalid;
  logic [MEM_DW-1:0] wdata;
  logic              wlast;
  logic              bready;
  logic              arvalid;
  logic              rready;

  assign mem.rd_valid = rd_valid_i;
  assign mem.rd_addr = rd_addr_i;
  assign mem.rd_beats = rd_beats_i;
  assign mem.rd_mid = rd_mid_i;
  assign mem.rd_elem = '0;
  assign mem.rd_elem_va = '0;
  assign mem.rdat_ready = rdat_ready_i;
  assign mem.sa_valid = sa_valid_i;
  assign mem.sa_addr = sa_addr_i;
  assign mem.sa_beats = sa_beats_i;
  assign mem.sa_mid = sa_mid_i;
  assign mem.sa_tag = '0;
  assign mem.sa_vaddr = '0;
  assign mem.sd_valid = sd_valid_i;
  assign mem.sd_data = sd_data_i;
  assign mem.sd_strb = sd_strb_i;
  assign mem.sd_elem_last = sd_elem_last_i;
  assign mem.sd_last = sd_last_i;
  assign mem.sd_mid = sd_mid_i;

  assign mctl.rel_valid = rel_valid_i;
  assign mctl.rel_slot = rel_slot_i;
  assign mctl.rel_count = rel_count_i;

  assign ctl.head_ptr = head_ptr_i;
  assign ctl.tail_ptr = tail_ptr_i;
  assign ctl.committed = committed_i;
  assign ctl.squash_valid = squash_valid_i;
  assign ctl.squash_slot = squash_slot_i;
  assign ctl.squash_mask = squash_mask_i;
  assign ctl.squash_queued = squash_queued_i;
  assign ctl.squash_dq_keep = squash_from_i;
  assign ctl.squash_mids = killed;
  assign ctl.enter_hold = 1'b0;
  assign ctl.oldest_uc_valid = 1'b0;
  assign ctl.oldest_uc_slot = '0;
  assign ctl.stop_valid = 1'b0;
  assign ctl.stop_slot = '0;
  assign ctl.stop_mid = '0;

  assign sdrain.mem_req = drain_req_i;
  assign err.ready = err_ready_i;

  pv_axi dut (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .mem            (mem),
      .mctl           (mctl),
      .ctl            (ctl),
      .sdrain         (sdrain),
      .err            (err),
      .m_axi_awid_o   (),
      .m_axi_awaddr_o (),
      .m_axi_awlen_o  (),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready_i),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  (bresp_i),
      .m_axi_bvalid_i (bvalid_i),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (),
      .m_axi_araddr_o (),
      .m_axi_arlen_o  (),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready_i),
      .m_axi_rid_i    ('0),
      .m_axi_rdata_i  (rdata_i),
      .m_axi_rresp_i  (rresp_i),
      .m_axi_rlast_i  (rlast_i),
      .m_axi_rvalid_i (rvalid_i),
      .m_axi_rready_o (rready)
  );

  // COMMIT SIDE AND STORE SIDE
  pv_mem_fv_ctl u_ctl (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .head_ptr_i     (head_ptr_i),
      .tail_ptr_i     (tail_ptr_i),
      .committed_i    (committed_i),
      .squash_valid_i (squash_valid_i),
      .squash_mask_i  (squash_mask_i),
      .squash_queued_i(squash_queued_i),
      .squash_from_i  (squash_from_i),
      .killed_o       (killed)
  );

  pv_store_fv #(
      .COMMIT_RELEASE(1'b1)
  ) u_store (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .sa_valid_i    (sa_valid_i),
      .sa_ready_i    (mem.sa_ready),
      .sa_beats_i    (sa_beats_i),
      .sa_mid_i      (sa_mid_i),
      .sd_valid_i    (sd_valid_i),
      .sd_ready_i    (mem.sd_ready),
      .sd_tag_i      (sd_data_i[0]),
      .sd_elem_last_i(sd_elem_last_i),
      .sd_last_i     (sd_last_i),
      .sd_mid_i      (sd_mid_i),
      .pick_i        (pick_i),
      .rel_valid_i   (rel_valid_i),
      .rel_slot_i    (rel_slot_i),
      .rel_count_i   (rel_count_i),
      .head_ptr_i    (head_ptr_i),
      .tail_ptr_i    (tail_ptr_i),
      .committed_i   (committed_i),
      .killed_i      (killed),
      .beat_out_i    (wvalid && wready_i),
      .beat_tag_i    (wdata[0]),
      .wr_idle_i     (mctl.wr_idle)
  );

  // AXI WRITE RESPONSES
  // A B response answers a burst whose last W beat has been sent.
  localparam int IDX_W = $clog2(AXI_MAX_BURSTS);

  logic [IDX_W+1:0] writes_open;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      writes_open <= '0;
    end else begin
      writes_open <= writes_open + (IDX_W + 2)'(wvalid && wready_i && wlast)
          - (IDX_W + 2)'(bvalid_i && bready);
    end
  end

  always_comb begin
    if (!rst_i && bvalid_i) assume (writes_open != '0);
  end

  logic unused;
  assign unused = ^{awvalid, arvalid, rready, mctl.rd_idle, sdrain.mem_done, err.valid, err.rec,
                    squash_slot_i, sa_addr_i, sd_strb_i};

endmodule
