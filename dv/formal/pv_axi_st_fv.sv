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
  assign ctl.squash_mids = mid_squash(squash_valid_i, squash_mask_i, head_ptr_i, tail_ptr_i);
  assign ctl.oldest_uc_valid = 1'b0;
  assign ctl.oldest_uc_slot = '0;
  assign ctl.stop_valid = 1'b0;
  assign ctl.stop_slot = '0;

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

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (rst_i);
    end else begin
      assume (!rst_i);
    end
  end

  // MEMORY IDS
  function automatic logic [MID_W-1:0] age_of(input logic [MID_W-1:0] mid);
    return mid - head_ptr_i;
  endfunction

  function automatic logic in_window(input logic [MID_W-1:0] mid);
    return age_of(mid) < MID_W'(tail_ptr_i - head_ptr_i);
  endfunction

  // A squash kills the squashed slots and every id of the dispatch queue.
  function automatic logic killed(input logic [MID_W-1:0] mid);
    return squash_valid_i && (!in_window(mid) || squash_mask_i[mid[SLOT_W-1:0]]);
  endfunction

  function automatic logic covers_all(input logic [MID_W-1:0] mid);
    return in_window(mid) && committed_i[mid[SLOT_W-1:0]];
  endfunction

  function automatic logic covers(input logic [MID_W-1:0] mid, input logic [ELEM_W-1:0] elem);
    return covers_all(mid) || (rel_valid_i && age_of(mid) < MID_W'(SLOTS) &&
                               mid[SLOT_W-1:0] == rel_slot_i && rel_count_i > VL_W'(elem));
  endfunction

  // The window is a ring of SLOTS, and a squash never removes a committed slot.
  always_comb begin
    if (!rst_i) begin
      assume (MID_W'(tail_ptr_i - head_ptr_i) <= MID_W'(SLOTS));
      for (int s = 0; s < SLOTS; s++) begin
        if (squash_valid_i && squash_mask_i[s]) assume (!committed_i[s]);
      end
    end
  end

  // STORE BURST ORDER
  // Data beats follow the announced bursts in order, and no beat is offered
  // for a burst whose id has been squashed. The elements of a burst ascend,
  // so its last beat names its highest element. A burst whose store has been
  // seen committed holds only committed elements from then on, and a squash
  // no longer drops it.
  localparam int BURSTS = AXI_MAX_BURSTS;
  localparam int IDX_W = $clog2(BURSTS);

  logic [BURSTS-1:0][MID_W-1:0] burst_mid;
  logic [BURSTS-1:0][      2:0] burst_beats;
  logic [BURSTS-1:0]            burst_dead;
  logic [BURSTS-1:0]            burst_committed;
  logic [   IDX_W:0]            burst_tail;
  logic [   IDX_W:0]            burst_fill;
  logic [       2:0]            burst_filled;
  logic [ELEM_W-1:0]            burst_elem;  // highest element of the beats taken so far
  logic                         fill_open;
  logic [ IDX_W-1:0]            fill_idx;
  logic                         sa_fire;
  logic                         sd_fire;
  logic                         sd_kept;

  assign sa_fire   = mem.sa_valid && mem.sa_ready;
  assign sd_fire   = mem.sd_valid && mem.sd_ready;
  assign sd_kept   = sd_fire && !killed(sd_mid_i);
  assign fill_open = burst_fill != burst_tail;
  assign fill_idx  = burst_fill[IDX_W-1:0];

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      burst_tail <= '0;
      burst_fill <= '0;
      burst_filled <= '0;
      burst_dead <= '0;
      burst_committed <= '0;
    end else begin
      for (int i = 0; i < BURSTS; i++) begin
        if (covers_all(burst_mid[i]) && !burst_dead[i]) burst_committed[i] <= 1'b1;
        if (killed(burst_mid[i]) && !burst_committed[i] && !covers_all(burst_mid[i])) begin
          burst_dead[i] <= 1'b1;
        end
      end
      if (sa_fire) begin
        burst_mid[burst_tail[IDX_W-1:0]]       <= sa_mid_i;
        burst_beats[burst_tail[IDX_W-1:0]]     <= sa_beats_i;
        burst_dead[burst_tail[IDX_W-1:0]]      <= killed(sa_mid_i);
        burst_committed[burst_tail[IDX_W-1:0]] <= 1'b0;
        burst_tail                             <= burst_tail + 1'b1;
      end
      if (fill_open && burst_dead[fill_idx]) begin
        burst_fill   <= burst_fill + 1'b1;
        burst_filled <= '0;
      end else if (sd_kept && sd_last_i) begin
        burst_fill   <= burst_fill + 1'b1;
        burst_filled <= '0;
      end else if (sd_kept) begin
        burst_filled <= burst_filled + 1'b1;
      end
      if (sd_kept) burst_elem <= sd_elem_last_i;
    end
  end

  always_comb begin
    if (!rst_i && sa_valid_i) assume (sa_beats_i >= 3'd1 && sa_beats_i <= 3'(AXI_MAX_BEATS));
    if (!rst_i && sd_valid_i) begin
      assume (fill_open && !burst_dead[fill_idx]);
      assume (sd_mid_i == burst_mid[fill_idx]);
      assume (sd_last_i == (burst_filled == burst_beats[fill_idx] - 3'd1));
      if (burst_filled != '0) assume (sd_elem_last_i >= burst_elem);
    end
  end

  // AXI WRITE RESPONSES
  // A B response answers a burst whose last W beat has been sent.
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

  // TAGGED STORE BEAT
  // Exactly one kept store beat carries data bit 0 set. The tag follows it
  // through the buffer and tells its W beat apart from every other.
  logic              tag_now;
  logic              tag_taken;
  logic [ MID_W-1:0] tag_mid;
  logic [ELEM_W-1:0] tag_elem;
  logic              tag_last;
  logic [ IDX_W-1:0] tag_burst;
  logic              tag_released;  // its element has been released
  logic              tag_rel_late;  // released after the beat was taken
  logic              tag_dead;  // squashed before its release
  logic              tag_sent;
  logic              tag_w;

  assign tag_now = sd_kept && pick_i && !tag_taken;
  assign tag_w   = wvalid && wready_i && wdata[0];

  always_comb begin
    if (!rst_i && sd_valid_i) assume (sd_data_i[0] == (pick_i && !tag_taken));
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      tag_taken    <= 1'b0;
      tag_released <= 1'b0;
      tag_rel_late <= 1'b0;
      tag_dead     <= 1'b0;
      tag_sent     <= 1'b0;
    end else begin
      if (tag_now) begin
        tag_taken    <= 1'b1;
        tag_mid      <= sd_mid_i;
        tag_elem     <= sd_elem_last_i;
        tag_last     <= sd_last_i;
        tag_burst    <= fill_idx;
        tag_released <= covers(sd_mid_i, sd_elem_last_i) || burst_committed[fill_idx];
      end
      if (tag_taken) begin
        if (covers(tag_mid, tag_elem) || burst_committed[tag_burst]) begin
          tag_released <= 1'b1;
          tag_rel_late <= 1'b1;
        end
        if (killed(
                tag_mid
            ) && !tag_rel_late && !covers(
                tag_mid, tag_elem
            ) && !burst_committed[tag_burst]) begin
          tag_dead <= 1'b1;
        end
      end
      if (tag_w) tag_sent <= 1'b1;
    end
  end

`ifdef PV_FV_STORE_RELEASE
  // STORE RELEASE
  // The tagged beat reaches W only once its element has been released.
  always_comb begin
    if (!rst_i && tag_w) begin
      a_store_release : assert (tag_taken && (tag_released || covers(tag_mid, tag_elem)));
    end
  end
`endif

`ifdef PV_FV_STORE_BUFFER
  // STORE BUFFER
  // The tagged beat leaves on W at most once and never after a squash has
  // dropped its burst. The last beat of a burst that is not dropped stays
  // until it has left, so the write side does not report idle before then.
  always_comb begin
    if (!rst_i && tag_w) begin
      a_store_once : assert (tag_taken && !tag_sent && !tag_dead);
    end
    if (!rst_i && tag_taken && tag_last && !tag_sent && !tag_dead) begin
      a_store_kept : assert (!mctl.wr_idle);
    end
  end
`endif

  logic unused;
  assign unused = ^{awvalid, arvalid, rready, mctl.rd_idle, sdrain.mem_done, err.valid, err.rec,
                    squash_slot_i, sa_addr_i, sd_strb_i};

endmodule
