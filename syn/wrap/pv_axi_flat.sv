// Flat-port wrapper that lets the AXI memory interface be synthesized and timed alone.
module pv_axi_flat
  import pv_pkg::*;
#(
    localparam int WR_CNT_W = $clog2(AXI_MAX_BURSTS + 1),
    localparam int RDE_W    = AXI_MAX_BEATS * ELEM_W
) (
    input  logic                    clk_i,
    input  logic                    rst_i,
    // MEMORY PORT
    input  logic                    mem_rd_valid_i,
    input  logic     [    PA_W-1:0] mem_rd_addr_i,
    input  logic     [         2:0] mem_rd_beats_i,
    input  logic     [   MID_W-1:0] mem_rd_mid_i,
    input  logic     [   RDE_W-1:0] mem_rd_elem_i,
    input  logic     [    VA_W-1:0] mem_rd_elem_va_i,
    output logic                    mem_rd_ready_o,
    output logic                    mem_rdat_valid_o,
    output logic     [  MEM_DW-1:0] mem_rdat_data_o,
    output logic                    mem_rdat_err_o,
    output logic                    mem_rdat_last_o,
    output logic     [   MID_W-1:0] mem_rdat_mid_o,
    input  logic                    mem_rdat_ready_i,
    input  logic                    mem_sa_valid_i,
    input  logic     [    PA_W-1:0] mem_sa_addr_i,
    input  logic     [         2:0] mem_sa_beats_i,
    input  logic     [   MID_W-1:0] mem_sa_mid_i,
    input  logic     [   TAG_W-1:0] mem_sa_tag_i,
    input  logic     [    VA_W-1:0] mem_sa_vaddr_i,
    output logic                    mem_sa_ready_o,
    input  logic                    mem_sd_valid_i,
    input  logic     [  MEM_DW-1:0] mem_sd_data_i,
    input  logic     [  MEM_DB-1:0] mem_sd_strb_i,
    input  logic     [  ELEM_W-1:0] mem_sd_elem_last_i,
    input  logic                    mem_sd_last_i,
    input  logic     [   MID_W-1:0] mem_sd_mid_i,
    output logic                    mem_sd_ready_o,
    // COMMIT STATUS
    input  logic                    mctl_rel_valid_i,
    input  logic     [  SLOT_W-1:0] mctl_rel_slot_i,
    input  logic     [    VL_W-1:0] mctl_rel_count_i,
    output logic                    mctl_wr_idle_o,
    output logic                    mctl_rd_idle_o,
    output logic     [WR_CNT_W-1:0] mctl_wr_unsent_o,
    output logic                    mctl_wr_burst_out_o,
    output logic                    mctl_wr_beat_held_o,
    output logic     [    MIDS-1:0] mctl_rd_open_o,
    output logic     [    MIDS-1:0] mctl_rd_fail_o,
    output logic                    mctl_rd_err_valid_o,
    output logic     [   MID_W-1:0] mctl_rd_err_mid_o,
    output logic     [  ELEM_W-1:0] mctl_rd_err_elem_o,
    output logic     [    VA_W-1:0] mctl_rd_err_va_o,
    // WINDOW CONTROL
    input  logic     [    SLOT_W:0] ctl_head_ptr_i,
    input  logic     [    SLOT_W:0] ctl_tail_ptr_i,
    input  logic     [   SLOTS-1:0] ctl_committed_i,
    input  logic                    ctl_squash_valid_i,
    input  logic     [    MIDS-1:0] ctl_squash_mids_i,
    // STORE DRAIN
    input  logic                    sdrain_mem_req_i,
    output logic                    sdrain_mem_done_o,
    // ERROR LOG
    output logic                    err_valid_o,
    output err_rec_t                err_rec_o,
    input  logic                    err_ready_i,
    // AXI4 MASTER
    output logic     [AXI_ID_W-1:0] m_axi_awid_o,
    output logic     [    PA_W-1:0] m_axi_awaddr_o,
    output logic     [         7:0] m_axi_awlen_o,
    output logic     [         2:0] m_axi_awsize_o,
    output logic     [         1:0] m_axi_awburst_o,
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic     [  MEM_DW-1:0] m_axi_wdata_o,
    output logic     [  MEM_DB-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    input  logic     [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic     [         1:0] m_axi_bresp_i,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    output logic     [AXI_ID_W-1:0] m_axi_arid_o,
    output logic     [    PA_W-1:0] m_axi_araddr_o,
    output logic     [         7:0] m_axi_arlen_o,
    output logic     [         2:0] m_axi_arsize_o,
    output logic     [         1:0] m_axi_arburst_o,
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    input  logic     [AXI_ID_W-1:0] m_axi_rid_i,
    input  logic     [  MEM_DW-1:0] m_axi_rdata_i,
    input  logic     [         1:0] m_axi_rresp_i,
    input  logic                    m_axi_rlast_i,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o
);
  // INTERFACES
  pv_mem_if mem ();
  pv_memctl_if mctl ();
  pv_ctl_if ctl ();
  pv_sdrain_if sdrain ();
  pv_err_if err ();

  // FLAT PORTS
  assign mem.rd_valid = mem_rd_valid_i;
  assign mem.rd_addr = mem_rd_addr_i;
  assign mem.rd_beats = mem_rd_beats_i;
  assign mem.rd_mid = mem_rd_mid_i;
  assign mem.rd_elem = mem_rd_elem_i;
  assign mem.rd_elem_va = mem_rd_elem_va_i;
  assign mem_rd_ready_o = mem.rd_ready;
  assign mem_rdat_valid_o = mem.rdat_valid;
  assign mem_rdat_data_o = mem.rdat_data;
  assign mem_rdat_err_o = mem.rdat_err;
  assign mem_rdat_last_o = mem.rdat_last;
  assign mem_rdat_mid_o = mem.rdat_mid;
  assign mem.rdat_ready = mem_rdat_ready_i;
  assign mem.sa_valid = mem_sa_valid_i;
  assign mem.sa_addr = mem_sa_addr_i;
  assign mem.sa_beats = mem_sa_beats_i;
  assign mem.sa_mid = mem_sa_mid_i;
  assign mem.sa_tag = mem_sa_tag_i;
  assign mem.sa_vaddr = mem_sa_vaddr_i;
  assign mem_sa_ready_o = mem.sa_ready;
  assign mem.sd_valid = mem_sd_valid_i;
  assign mem.sd_data = mem_sd_data_i;
  assign mem.sd_strb = mem_sd_strb_i;
  assign mem.sd_elem_last = mem_sd_elem_last_i;
  assign mem.sd_last = mem_sd_last_i;
  assign mem.sd_mid = mem_sd_mid_i;
  assign mem_sd_ready_o = mem.sd_ready;
  assign mctl.rel_valid = mctl_rel_valid_i;
  assign mctl.rel_slot = mctl_rel_slot_i;
  assign mctl.rel_count = mctl_rel_count_i;
  assign mctl_wr_idle_o = mctl.wr_idle;
  assign mctl_rd_idle_o = mctl.rd_idle;
  assign mctl_wr_unsent_o = mctl.wr_unsent;
  assign mctl_wr_burst_out_o = mctl.wr_burst_out;
  assign mctl_wr_beat_held_o = mctl.wr_beat_held;
  assign mctl_rd_open_o = mctl.rd_open;
  assign mctl_rd_fail_o = mctl.rd_fail;
  assign mctl_rd_err_valid_o = mctl.rd_err_valid;
  assign mctl_rd_err_mid_o = mctl.rd_err_mid;
  assign mctl_rd_err_elem_o = mctl.rd_err_elem;
  assign mctl_rd_err_va_o = mctl.rd_err_va;
  assign ctl.head_ptr = ctl_head_ptr_i;
  assign ctl.tail_ptr = ctl_tail_ptr_i;
  assign ctl.committed = ctl_committed_i;
  assign ctl.squash_valid = ctl_squash_valid_i;
  assign ctl.squash_mids = ctl_squash_mids_i;
  assign sdrain.mem_req = sdrain_mem_req_i;
  assign sdrain_mem_done_o = sdrain.mem_done;
  assign err_valid_o = err.valid;
  assign err_rec_o = err.rec;
  assign err.ready = err_ready_i;

  pv_axi u_axi (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .mem            (mem),
      .mctl           (mctl),
      .ctl            (ctl),
      .sdrain         (sdrain),
      .err            (err),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

endmodule
