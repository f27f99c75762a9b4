// AXI4 master with read and write trackers and a store buffer released by commit.
module pv_axi
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    pv_mem_if.mem    mem,
    pv_memctl_if.mem mctl,
    pv_ctl_if.unit   ctl,
    pv_sdrain_if.mem sdrain,
    pv_err_if.src    err,

    // AXI4 MASTER
    output logic [AXI_ID_W-1:0] m_axi_awid_o,
    output logic [    PA_W-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  MEM_DW-1:0] m_axi_wdata_o,
    output logic [  MEM_DB-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [AXI_ID_W-1:0] m_axi_arid_o,
    output logic [    PA_W-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [  MEM_DW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  localparam int BURSTS = AXI_MAX_BURSTS;
  localparam int BURST_W = $clog2(BURSTS);
  localparam int WR_CNT_W = $clog2(AXI_MAX_BURSTS + 1);
  localparam int DB_DEPTH = 16;  // store data beats
  localparam int DB_W = $clog2(DB_DEPTH);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(MEM_DB));
  localparam logic [1:0] BURST_INCR = 2'b01;

  function automatic logic ranges_overlap(input logic [PA_W-1:0] addr_a, input logic [2:0] beats_a,
                                          input logic [PA_W-1:0] addr_b, input logic [2:0] beats_b);
    logic [PAGE_OFS_W:0] lo_a;
    logic [PAGE_OFS_W:0] lo_b;
    logic [PAGE_OFS_W:0] hi_a;
    logic [PAGE_OFS_W:0] hi_b;
    lo_a = {1'b0, addr_a[PAGE_OFS_W-1:0]};
    lo_b = {1'b0, addr_b[PAGE_OFS_W-1:0]};
    hi_a = lo_a + ((PAGE_OFS_W + 1)'(beats_a) << MEM_BEAT_OFS_W);
    hi_b = lo_b + ((PAGE_OFS_W + 1)'(beats_b) << MEM_BEAT_OFS_W);
    return addr_a[PA_W-1:PAGE_OFS_W] == addr_b[PA_W-1:PAGE_OFS_W] && lo_a < hi_b && lo_b < hi_a;
  endfunction

  // ================================================================
  // MEMORY IDS
  // ================================================================

  logic [ MIDS-1:0] mid_live;
  logic [ MIDS-1:0] mid_dead;
  logic [ MIDS-1:0] mid_committed;
  logic [MID_W-1:0] rel_mid;

  assign mid_live = mid_window(ctl.head_ptr, ctl.tail_ptr);
  assign mid_dead = ctl.squash_valid ? ctl.squash_mids : '0;
  assign rel_mid  = slot_mid(mctl.rel_slot, ctl.head_ptr);

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      mid_committed[m] = mid_live[m] && ctl.committed[m%SLOTS];
    end
  end

  // ================================================================
  // READ SIDE
  // ================================================================

  logic rd_seen;
  logic rd_overlap;
  logic rd_fire;

  logic ar_valid;
  logic [PA_W-1:0] ar_addr;
  logic [2:0] ar_beats;

  logic [BURSTS-1:0][MID_W-1:0] rt_mid;
  logic [BURSTS-1:0] rt_dead;
  logic [BURSTS-1:0][AXI_MAX_BEATS-1:0][ELEM_W-1:0] rt_elem;
  logic [BURSTS-1:0][VA_W-1:0] rt_elem_va;
  logic [$clog2(AXI_MAX_BEATS)-1:0] rt_beat;  // beat of the burst at rt_rd
  logic [BURST_W-1:0] rt_wr;
  logic [BURST_W-1:0] rt_rd;
  logic [BURST_W:0] rt_count;
  logic [BURST_W:0] rt_count_next;
  logic r_fire;
  logic r_pop;

  // Load data buffer
  logic rb_push;
  logic [$clog2(LDBUF_BEATS):0] lb_space;
  logic lb_empty;

  // ================================================================
  // WRITE SIDE
  // ================================================================

  logic [BURSTS-1:0][PA_W-1:0] aq_addr;
  logic [BURSTS-1:0][2:0] aq_beats;
  logic [BURSTS-1:0][MID_W-1:0] aq_mid;
  logic [BURSTS-1:0][TAG_W-1:0] aq_tag;
  logic [BURSTS-1:0][VA_W-1:0] aq_vaddr;
  logic [BURSTS-1:0][2:0] aq_filled;
  logic [BURSTS-1:0][ELEM_W-1:0] aq_elem_last;
  logic [BURSTS-1:0] aq_complete;
  logic [BURSTS-1:0] aq_released;
  logic [BURSTS-1:0] aq_dead;
  logic [BURSTS-1:0] aq_bdone;  // B received, waiting to reach the head
  logic [BURSTS-1:0] aq_live;  // between head and tail
  logic [BURSTS-1:0] aq_rel_now;
  logic [BURST_W:0] aq_head_ptr;  // pointers carry a wrap bit
  logic [BURST_W:0] aq_tail_ptr;
  logic [BURST_W:0] aq_fill_ptr;
  logic [BURST_W:0] aq_aw_ptr;
  logic [BURST_W:0] aq_w_ptr;
  logic [BURST_W-1:0] aq_head;
  logic [BURST_W-1:0] aq_tail;
  logic [BURST_W-1:0] aq_fill;
  logic [BURST_W-1:0] aq_aw;
  logic [BURST_W-1:0] aq_w;
  logic [BURST_W:0] aq_count;
  logic [BURST_W:0] aq_count_next;
  logic [BURST_W:0] unsent_count;
  logic [BURST_W:0] fill_dist;  // entries from head to the fill pointer
  logic [BURST_W:0] aw_dist;
  logic [BURST_W:0] w_dist;
  logic sa_fire;
  logic sd_fire;
  logic sd_keep;
  logic fill_skip;
  logic aw_step;
  logic aw_load;
  logic aw_rel;
  logic head_pop;
  logic b_fire;
  logic [BURST_W-1:0] b_idx;  // entry the next B belongs to
  logic unused_bq_full;
  logic unused_bq_empty;
  logic [BURST_W:0] unused_bq_count;

  logic [DB_DEPTH-1:0][MEM_DW-1:0] db_data;
  logic [DB_DEPTH-1:0][MEM_DB-1:0] db_strb;
  logic [DB_W-1:0] db_wr;
  logic [DB_W-1:0] db_rd;
  logic [DB_W:0] db_count;
  logic db_pop;

  logic aw_valid;
  logic [PA_W-1:0] aw_addr;
  logic [2:0] aw_beats;

  logic w_valid;
  logic [MEM_DW-1:0] w_data;
  logic [MEM_DB-1:0] w_strb;
  logic w_last;
  logic [2:0] w_sent;  // beats of the current burst moved to the W register
  logic w_open;  // the burst at the W pointer has sent or is sending its AW
  logic w_have;
  logic w_bypass;
  logic w_load;
  logic w_discard;
  logic w_done;

  logic err_pend;

  logic [BURST_W:0] old_rd_count;
  logic [BURST_W:0] old_wr_count;

  // ================================================================
  // READ REQUESTS
  // ================================================================

  // The overlap check is registered, so a request is taken no earlier than its second cycle.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rd_seen    <= 1'b0;
      rd_overlap <= 1'b0;
    end else begin
      rd_seen    <= mem.rd_valid && !rd_fire;
      rd_overlap <= 1'b0;
      for (int i = 0; i < BURSTS; i++) begin
        if (aq_live[i] && !aq_dead[i] && ranges_overlap(
                mem.rd_addr, mem.rd_beats, aq_addr[i], aq_beats[i]
            )) begin
          rd_overlap <= 1'b1;
        end
      end
    end
  end

  // A read leaves only with buffer space for all its beats, so RREADY never drops.
  assign mem.rd_ready = rd_seen && !rd_overlap && !ar_valid && !ctl.squash_valid
                     && rt_count < (BURST_W + 1)'(BURSTS)
                     && lb_space >= ($clog2(
      LDBUF_BEATS
  ) + 1)'(mem.rd_beats) && !rst_i;
  assign rd_fire = mem.rd_valid && mem.rd_ready;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ar_valid <= 1'b0;
    end else if (rd_fire) begin
      ar_valid <= 1'b1;
    end else if (m_axi_arready_i) begin
      ar_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) begin
      ar_addr  <= mem.rd_addr;
      ar_beats <= mem.rd_beats;
    end
  end

  // The channel valid registers clear only at the first edge of a reset, so
  // each valid output is also gated with the reset itself.
  assign m_axi_arvalid_o = ar_valid && !rst_i;
  assign m_axi_araddr_o  = ar_addr;
  assign m_axi_arlen_o   = 8'(ar_beats - 3'd1);
  assign m_axi_arid_o    = '0;
  assign m_axi_arsize_o  = BEAT_SIZE;
  assign m_axi_arburst_o = BURST_INCR;

  // READ TRACKER
  assign r_fire          = m_axi_rvalid_i && m_axi_rready_o;
  assign r_pop           = r_fire && m_axi_rlast_i;
  assign rt_count_next   = rt_count + (BURST_W + 1)'(rd_fire) - (BURST_W + 1)'(r_pop);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rt_wr    <= '0;
      rt_rd    <= '0;
      rt_count <= '0;
      rt_dead  <= '0;
    end else begin
      if (rd_fire) rt_wr <= rt_wr + 1'b1;
      if (r_pop) rt_rd <= rt_rd + 1'b1;
      rt_count <= rt_count_next;
      for (int i = 0; i < BURSTS; i++) begin
        if (mid_dead[rt_mid[i]]) rt_dead[i] <= 1'b1;
      end
      if (rd_fire) rt_dead[rt_wr] <= mid_dead[mem.rd_mid];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) begin
      rt_mid[rt_wr] <= mem.rd_mid;
      rt_elem[rt_wr] <= mem.rd_elem;
      rt_elem_va[rt_wr] <= mem.rd_elem_va;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || r_pop) rt_beat <= '0;
    else if (r_fire) rt_beat <= rt_beat + 1'b1;
  end

  // READS PER MEMORY ID
  // Bursts of a squashed id are still counted until their last beat, and a
  // new instruction with that id simply waits for them too.
  logic [MIDS-1:0][BURST_W:0] mid_rd_open;
  logic [MIDS-1:0] mid_rd_fail;
  logic [MID_W-1:0] rd_seen_head;
  logic [MIDS-1:0] rd_mid_freed;

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      rd_mid_freed[m] = MID_W'(MID_W'(m) - rd_seen_head) < MID_W'(ctl.head_ptr - rd_seen_head);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mid_rd_open  <= '0;
      mid_rd_fail  <= '0;
      rd_seen_head <= '0;
    end else begin
      rd_seen_head <= ctl.head_ptr;
      for (int m = 0; m < MIDS; m++) begin
        mid_rd_open[m] <= mid_rd_open[m] + (BURST_W + 1)'(rd_fire && mem.rd_mid == MID_W'(m))
                        - (BURST_W + 1)'(r_pop && rt_mid[rt_rd] == MID_W'(m));
        if (mid_dead[m] || rd_mid_freed[m]) begin
          mid_rd_fail[m] <= 1'b0;
        end else if (rb_push && m_axi_rresp_i[1] && rt_mid[rt_rd] == MID_W'(m)) begin
          mid_rd_fail[m] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      mctl.rd_open[m] = mid_rd_open[m] != '0;
    end
  end
  assign mctl.rd_fail = mid_rd_fail;

  // FIRST READ ERROR OF AN ID
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mctl.rd_err_valid <= 1'b0;
    end else begin
      mctl.rd_err_valid <= rb_push && m_axi_rresp_i[1] && !mid_rd_fail[rt_mid[rt_rd]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      mctl.rd_err_mid  <= rt_mid[rt_rd];
      mctl.rd_err_elem <= rt_elem[rt_rd][rt_beat];
      mctl.rd_err_va   <= rt_elem_va[rt_rd];
    end
  end

  // READ DATA
  // Beats of squashed loads are taken from AXI and dropped here.
  assign m_axi_rready_o = !rst_i;
  assign rb_push = r_fire && !rt_dead[rt_rd] && !mid_dead[rt_mid[rt_rd]];

  pv_axi_ldbuf u_ldbuf (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .res_valid_i   (rd_fire),
      .res_beats_i   (mem.rd_beats),
      .res_mid_i     (mem.rd_mid),
      .space_o       (lb_space),
      .squash_valid_i(ctl.squash_valid),
      .mid_dead_i    (mid_dead),
      .head_ptr_i    (ctl.head_ptr),
      .wr_valid_i    (rb_push),
      .wr_data_i     (m_axi_rdata_i),
      .wr_err_i      (m_axi_rresp_i[1]),
      .wr_last_i     (m_axi_rlast_i),
      .wr_mid_i      (rt_mid[rt_rd]),
      .rdat_valid_o  (mem.rdat_valid),
      .rdat_data_o   (mem.rdat_data),
      .rdat_err_o    (mem.rdat_err),
      .rdat_last_o   (mem.rdat_last),
      .rdat_mid_o    (mem.rdat_mid),
      .rdat_ready_i  (mem.rdat_ready),
      .empty_o       (lb_empty)
  );

  // ================================================================
  // STORE ADDRESS QUEUE
  // ================================================================

  assign mem.sa_ready  = aq_count < (BURST_W + 1)'(BURSTS) && !rst_i;
  assign sa_fire       = mem.sa_valid && mem.sa_ready;
  assign aq_count_next = aq_count + (BURST_W + 1)'(sa_fire) - (BURST_W + 1)'(head_pop);

  always_comb begin
    for (int i = 0; i < BURSTS; i++) begin
      logic [BURST_W-1:0] offset;
      offset = BURST_W'(i) - aq_head;
      aq_live[i] = {1'b0, offset} < aq_count;
    end
  end

  assign aq_head   = aq_head_ptr[BURST_W-1:0];
  assign aq_tail   = aq_tail_ptr[BURST_W-1:0];
  assign aq_fill   = aq_fill_ptr[BURST_W-1:0];
  assign aq_aw     = aq_aw_ptr[BURST_W-1:0];
  assign aq_w      = aq_w_ptr[BURST_W-1:0];
  assign fill_dist = aq_fill_ptr - aq_head_ptr;
  assign aw_dist   = aq_aw_ptr - aq_head_ptr;
  assign w_dist    = aq_w_ptr - aq_head_ptr;

  // Release is latched per burst because the id can be reused once the store
  // completes. A burst of a committed store is released before it is full,
  // but a partly committed store names its last element only with its last beat.
  always_comb begin
    for (int i = 0; i < BURSTS; i++) begin
      aq_rel_now[i] = aq_released[i]
                   || (!aq_dead[i]
                       && (mid_committed[aq_mid[i]]
                           || (aq_complete[i] && mctl.rel_valid && rel_mid == aq_mid[i]
                               && mctl.rel_count > VL_W'(aq_elem_last[i]))));
    end
  end

  // STORE DATA INTAKE
  assign fill_skip = fill_dist < aq_count && (aq_dead[aq_fill] || aq_complete[aq_fill]);
  assign mem.sd_ready = fill_dist < aq_count && !aq_dead[aq_fill] && !aq_complete[aq_fill]
                     && db_count < (DB_W + 1)'(DB_DEPTH) && !rst_i;
  assign sd_fire = mem.sd_valid && mem.sd_ready;
  assign sd_keep = sd_fire && !mid_dead[mem.sd_mid];

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      aq_head_ptr <= '0;
      aq_tail_ptr <= '0;
      aq_fill_ptr <= '0;
      aq_aw_ptr   <= '0;
      aq_w_ptr    <= '0;
      aq_count    <= '0;
      aq_complete <= '0;
      aq_released <= '0;
      aq_dead     <= '0;
      aq_bdone    <= '0;
      aq_filled   <= '0;
    end else begin
      aq_count <= aq_count_next;
      if (sa_fire) aq_tail_ptr <= aq_tail_ptr + 1'b1;
      if (head_pop) aq_head_ptr <= aq_head_ptr + 1'b1;
      if (fill_skip || (sd_keep && mem.sd_last)) aq_fill_ptr <= aq_fill_ptr + 1'b1;
      if (aw_step) aq_aw_ptr <= aq_aw_ptr + 1'b1;
      if (w_done) aq_w_ptr <= aq_w_ptr + 1'b1;

      for (int i = 0; i < BURSTS; i++) begin
        if (aq_rel_now[i]) aq_released[i] <= 1'b1;
        if (mid_dead[aq_mid[i]] && !aq_rel_now[i]) begin
          aq_dead[i] <= 1'b1;
        end
      end

      if (b_fire) aq_bdone[b_idx] <= 1'b1;

      if (sd_keep) begin
        aq_filled[aq_fill] <= aq_filled[aq_fill] + 1'b1;
        if (mem.sd_last) aq_complete[aq_fill] <= 1'b1;
      end

      if (sa_fire) begin
        aq_filled[aq_tail]   <= '0;
        aq_complete[aq_tail] <= 1'b0;
        aq_released[aq_tail] <= 1'b0;
        aq_bdone[aq_tail]    <= 1'b0;
        aq_dead[aq_tail]     <= mid_dead[mem.sa_mid];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sa_fire) begin
      aq_addr[aq_tail]  <= mem.sa_addr;
      aq_beats[aq_tail] <= mem.sa_beats;
      aq_mid[aq_tail]   <= mem.sa_mid;
      aq_tag[aq_tail]   <= mem.sa_tag;
      aq_vaddr[aq_tail] <= mem.sa_vaddr;
    end
    if (sd_keep && mem.sd_last) aq_elem_last[aq_fill] <= mem.sd_elem_last;
  end

  // STORE DATA BUFFER
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      db_wr    <= '0;
      db_rd    <= '0;
      db_count <= '0;
    end else begin
      if (sd_keep) db_wr <= db_wr + 1'b1;
      if (db_pop) db_rd <= db_rd + 1'b1;
      db_count <= db_count + (DB_W + 1)'(sd_keep) - (DB_W + 1)'(db_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sd_keep) begin
      db_data[db_wr] <= mem.sd_data;
      db_strb[db_wr] <= mem.sd_strb;
    end
  end

  // ================================================================
  // AW CHANNEL
  // ================================================================

  // AW waits for the first beat of its burst as well as its release, because
  // W beats follow AW order and a store that has not read its data would
  // otherwise hold every later write. The commit of the whole store is used
  // in the cycle it is seen, ahead of the latched release.
  assign aw_rel = aq_released[aq_aw] || mid_committed[aq_mid[aq_aw]];
  assign aw_load = aw_dist < aq_count && !aq_dead[aq_aw] && aw_rel
                && aq_filled[aq_aw] != '0 && (!aw_valid || m_axi_awready_i);
  assign aw_step = aw_load || (aw_dist < aq_count && aq_dead[aq_aw]);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      aw_valid <= 1'b0;
    end else if (aw_load) begin
      aw_valid <= 1'b1;
    end else if (m_axi_awready_i) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_addr  <= aq_addr[aq_aw];
      aw_beats <= aq_beats[aq_aw];
    end
  end

  assign m_axi_awvalid_o = aw_valid && !rst_i;
  assign m_axi_awaddr_o = aw_addr;
  assign m_axi_awlen_o = 8'(aw_beats - 3'd1);
  assign m_axi_awid_o = '0;
  assign m_axi_awsize_o = BEAT_SIZE;
  assign m_axi_awburst_o = BURST_INCR;

  // ================================================================
  // W CHANNEL
  // ================================================================

  // A beat leaves in the cycle after it enters the buffer. When the buffer
  // is empty the arriving beat of the burst at the W pointer goes straight
  // to the W register, in the same cycle as its AW if need be.
  // A dead burst gives back whatever data it had collected, one beat per cycle.
  assign w_open = (w_dist < aw_dist) || (aw_load && aw_dist == w_dist);
  assign w_bypass = db_count == '0 && sd_keep && fill_dist == w_dist;
  assign w_have = db_count != '0 || w_bypass;
  assign w_discard = w_dist < aw_dist && aq_dead[aq_w] && w_sent != aq_filled[aq_w];
  assign w_load = w_open && !aq_dead[aq_w] && w_have && (!w_valid || m_axi_wready_i);
  assign db_pop = w_load || w_discard;
  assign w_done    = (aq_dead[aq_w] ? (w_dist < aw_dist && w_sent == aq_filled[aq_w])
                                    : (w_load && w_sent == aq_beats[aq_w] - 3'd1));

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      w_valid <= 1'b0;
      w_sent  <= '0;
    end else begin
      if (w_load) begin
        w_valid <= 1'b1;
      end else if (m_axi_wready_i) begin
        w_valid <= 1'b0;
      end
      if (w_done) begin
        w_sent <= '0;
      end else if (db_pop) begin
        w_sent <= w_sent + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data <= w_bypass ? mem.sd_data : db_data[db_rd];
      w_strb <= w_bypass ? mem.sd_strb : db_strb[db_rd];
      w_last <= (w_sent == aq_beats[aq_w] - 3'd1);
    end
  end

  assign m_axi_wvalid_o = w_valid && !rst_i;
  assign m_axi_wdata_o  = w_data;
  assign m_axi_wstrb_o  = w_strb;
  assign m_axi_wlast_o  = w_last;

  // ================================================================
  // B CHANNEL AND WRITE ERRORS
  // ================================================================

  // Dead bursts can still wait at the head when a B arrives, so each B finds
  // its burst through the order in which AW was sent.
  pv_common_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(BURSTS)
  ) u_bq (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .flush_i    (1'b0),
      .push_i     (aw_load),
      .push_data_i(aq_aw),
      .full_o     (unused_bq_full),
      .pop_i      (b_fire),
      .pop_data_o (b_idx),
      .empty_o    (unused_bq_empty),
      .count_o    (unused_bq_count)
  );

  // A write error is logged and nothing else, because its store has already retired.
  assign m_axi_bready_o = !err_pend && !rst_i;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign head_pop = aq_count != '0 && (aq_bdone[aq_head] || (aq_dead[aq_head] && w_dist != '0));

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      err_pend <= 1'b0;
    end else if (b_fire && m_axi_bresp_i[1]) begin
      err_pend <= 1'b1;
    end else if (err.ready) begin
      err_pend <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_fire && m_axi_bresp_i[1]) begin
      err.rec      <= '0;
      err.rec.kind <= ERR_BUS_WRITE;
      err.rec.tag  <= aq_tag[b_idx];
      err.rec.addr <= aq_vaddr[b_idx];
      err.rec.irq  <= 1'b1;
    end
  end

  assign err.valid = err_pend;

  // ================================================================
  // STATUS AND SHOOTDOWN DRAIN
  // ================================================================

  assign mctl.wr_idle = (aq_count == '0) && (db_count == '0);

  // The fence waits only for released bursts. A burst that is not released
  // yet can belong to a younger store that waits for its slot or its trap
  // response, both of which can wait behind responses that the core holds.
  always_comb begin
    mctl.wr_owed = 1'b0;
    for (int i = 0; i < BURSTS; i++) begin
      if (aq_live[i] && !aq_dead[i] && aq_released[i]) mctl.wr_owed = 1'b1;
    end
  end

  assign unsent_count = aq_tail_ptr - aq_w_ptr;
  assign mctl.wr_unsent = WR_CNT_W'(unsent_count);
  assign mctl.wr_burst_out = w_done;
  assign mctl.wr_beat_held = w_valid && !m_axi_wready_i;
  assign mctl.rd_idle = (rt_count == '0) && lb_empty;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      old_rd_count <= '0;
      old_wr_count <= '0;
    end else begin
      if (sdrain.mem_req) begin
        old_rd_count <= rt_count_next;
      end else if (r_pop && old_rd_count != '0) begin
        old_rd_count <= old_rd_count - 1'b1;
      end
      if (sdrain.mem_req) begin
        old_wr_count <= aq_count_next;
      end else if (head_pop && old_wr_count != '0) begin
        old_wr_count <= old_wr_count - 1'b1;
      end
    end
  end

  assign sdrain.mem_done = (old_rd_count == '0) && (old_wr_count == '0);

  logic unused_ids;
  assign unused_ids = ^{m_axi_rid_i, m_axi_bid_i, m_axi_bresp_i[0], m_axi_rresp_i[0]};

endmodule
