// Formal harness of the AXI read path: load data buffer reservations and one tagged read beat.
module pv_axi_ld_fv
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    // READS
    input logic             rd_valid_i,
    input logic [ PA_W-1:0] rd_addr_i,
    input logic [      2:0] rd_beats_i,
    input logic [MID_W-1:0] rd_mid_i,
    input logic             rdat_ready_i,
    input logic             pick_i,        // tag the R beat offered now

    // STORE BURSTS AND DATA
    input logic             sa_valid_i,
    input logic [ PA_W-1:0] sa_addr_i,
    input logic [      2:0] sa_beats_i,
    input logic [MID_W-1:0] sa_mid_i,
    input logic             sd_valid_i,
    input logic             sd_last_i,
    input logic [MID_W-1:0] sd_mid_i,

    // COMMIT SIDE
    input logic [ SLOT_W:0] head_ptr_i,
    input logic [ SLOT_W:0] tail_ptr_i,
    input logic [SLOTS-1:0] committed_i,
    input logic             squash_valid_i,
    input logic [SLOTS-1:0] squash_mask_i,
    input logic             squash_queued_i,
    input logic [MID_W-1:0] squash_from_i,

    // AXI SLAVE
    input logic              arready_i,
    input logic [MEM_DW-1:0] rdata_i,
    input logic [       1:0] rresp_i,
    input logic              rlast_i,
    input logic              rvalid_i,
    input logic              awready_i,
    input logic              wready_i,
    input logic              bvalid_i
);

  pv_mem_if mem ();
  pv_memctl_if mctl ();
  pv_ctl_if ctl ();
  pv_sdrain_if sdrain ();
  pv_err_if err ();

  logic [             MIDS-1:0] killed;

  logic                         arvalid;
  logic                         rready;
  logic [$clog2(LDBUF_BEATS):0] space;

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
  assign mem.sd_data = '0;
  assign mem.sd_strb = '0;
  assign mem.sd_elem_last = '0;
  assign mem.sd_last = sd_last_i;
  assign mem.sd_mid = sd_mid_i;

  assign mctl.rel_valid = 1'b0;
  assign mctl.rel_slot = '0;
  assign mctl.rel_count = '0;

  assign ctl.head_ptr = head_ptr_i;
  assign ctl.tail_ptr = tail_ptr_i;
  assign ctl.committed = committed_i;
  assign ctl.squash_valid = squash_valid_i;
  assign ctl.squash_slot = '0;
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

  assign sdrain.mem_req = 1'b0;
  assign err.ready = 1'b1;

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
      .m_axi_awvalid_o(),
      .m_axi_awready_i(awready_i),
      .m_axi_wdata_o  (),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (),
      .m_axi_wvalid_o (),
      .m_axi_wready_i (wready_i),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_bvalid_i (bvalid_i),
      .m_axi_bready_o (),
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

  // The load data buffer reports its free space on a port of its own.
  assign space = dut.u_ldbuf.space_o;

  // COMMIT SIDE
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

  // MEMORY IDS
  function automatic logic [MID_W-1:0] age_of(input logic [MID_W-1:0] mid);
    return mid - head_ptr_i;
  endfunction

  logic [MID_W-1:0] head_q;

  always_ff @(posedge clk_i) head_q <= head_ptr_i;

  // READ ORDER AND RESERVATIONS
  // Reads are sent in program order, so a read never names an id older than
  // one that has already sent a read and has neither left the window nor
  // been killed. Each id counts the beats it has reserved and not yet taken
  // from the buffer. A squash gives them all back, and an id leaves the
  // window only once it holds none.
  localparam int CNT_W = $clog2(LDBUF_BEATS) + 1;

  logic [ MIDS-1:0][CNT_W-1:0] held;
  logic [ MIDS-1:0][CNT_W-1:0] held_next;
  logic [ MIDS-1:0]            retired;
  logic [ MIDS-1:0]            sent;
  logic                        rd_fire;
  logic                        rdat_fire;
  logic [CNT_W+3:0]            held_sum;

  assign rd_fire   = mem.rd_valid && mem.rd_ready;
  assign rdat_fire = mem.rdat_valid && mem.rdat_ready;

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      retired[m] = MID_W'(MID_W'(m) - head_q) < MID_W'(head_ptr_i - head_q);
    end
  end

  always_comb begin
    held_next = held;
    if (rdat_fire) held_next[mem.rdat_mid] = held_next[mem.rdat_mid] - 1'b1;
    if (rd_fire) held_next[rd_mid_i] = held_next[rd_mid_i] + CNT_W'(rd_beats_i);
    for (int m = 0; m < MIDS; m++) begin
      if (killed[m]) held_next[m] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      held <= '0;
      sent <= '0;
    end else begin
      held <= held_next;
      for (int m = 0; m < MIDS; m++) begin
        sent[m] <= (sent[m] && !retired[m] && !killed[m]) || (rd_fire && rd_mid_i == MID_W'(m));
      end
    end
  end

  always_comb begin
    held_sum = '0;
    for (int m = 0; m < MIDS; m++) held_sum = held_sum + (CNT_W + 4)'(held[m]);
  end

  always_comb begin
    if (!rst_i) begin
      if (rd_valid_i) begin
        assume (rd_beats_i >= 3'd1 && rd_beats_i <= 3'(AXI_MAX_BEATS));
        for (int m = 0; m < MIDS; m++) begin
          if (sent[m] && !retired[m]) assume (age_of(MID_W'(m)) <= age_of(rd_mid_i));
        end
      end
      for (int m = 0; m < MIDS; m++) begin
        if (retired[m]) assume (held[m] == '0);
      end
    end
  end

  // AXI READ BURSTS
  // R beats answer the reads in the order they were taken, RLAST on the last
  // beat of each, and only once the read has been sent on AR.
  localparam int BURSTS = AXI_MAX_BURSTS;
  localparam int IDX_W = $clog2(BURSTS);

  logic [BURSTS-1:0][MID_W-1:0] read_mid;
  logic [BURSTS-1:0][      2:0] read_beats;
  logic [BURSTS-1:0]            read_dead;
  logic [   IDX_W:0]            read_tail;
  logic [   IDX_W:0]            read_head;
  logic [   IDX_W:0]            read_sent;  // reads that have left on AR
  logic [       2:0]            read_beat;
  logic [ IDX_W-1:0]            head_idx;
  logic                         r_fire;
  logic                         r_alive;

  assign head_idx = read_head[IDX_W-1:0];
  assign r_fire   = rvalid_i && rready;
  assign r_alive  = !read_dead[head_idx] && !killed[read_mid[head_idx]];

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      read_tail <= '0;
      read_head <= '0;
      read_sent <= '0;
      read_beat <= '0;
      read_dead <= '0;
    end else begin
      for (int i = 0; i < BURSTS; i++) begin
        if (killed[read_mid[i]]) read_dead[i] <= 1'b1;
      end
      if (rd_fire) begin
        read_mid[read_tail[IDX_W-1:0]]   <= rd_mid_i;
        read_beats[read_tail[IDX_W-1:0]] <= rd_beats_i;
        read_dead[read_tail[IDX_W-1:0]]  <= 1'b0;
        read_tail                        <= read_tail + 1'b1;
      end
      if (arvalid && arready_i) read_sent <= read_sent + 1'b1;
      if (r_fire && rlast_i) begin
        read_head <= read_head + 1'b1;
        read_beat <= '0;
      end else if (r_fire) begin
        read_beat <= read_beat + 1'b1;
      end
    end
  end

  always_comb begin
    if (!rst_i && rvalid_i) begin
      assume (read_sent != read_head);
      assume (rlast_i == (read_beat == read_beats[head_idx] - 3'd1));
    end
  end

`ifdef PV_FV_LDBUF_SPACE
  // LOAD DATA BUFFER SPACE
  // Every reserved beat is either taken by load write-back or given back by a
  // squash, exactly once, so the space in use equals the beats still held.
  always_comb begin
    if (!rst_i) begin
      a_ldbuf_space : assert (CNT_W'(LDBUF_BEATS) - space == CNT_W'(held_sum));
    end
  end
`endif

`ifdef PV_FV_LDBUF_TAG
  // TAGGED READ BEAT
  // Exactly one R beat of a live read carries data bit 0 set.
  logic             tag_now;
  logic             tag_taken;
  logic [MID_W-1:0] tag_mid;
  logic             tag_dead;
  logic             tag_out;
  logic             tag_delivered;

  assign tag_now = r_fire && pick_i && !tag_taken;
  assign tag_out = rdat_fire && mem.rdat_data[0];

  always_comb begin
    if (!rst_i && rvalid_i) begin
      assume (rdata_i[0] == (pick_i && !tag_taken));
      if (pick_i) assume (r_alive);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      tag_taken     <= 1'b0;
      tag_dead      <= 1'b0;
      tag_delivered <= 1'b0;
    end else begin
      if (tag_now) begin
        tag_taken <= 1'b1;
        tag_mid   <= read_mid[head_idx];
      end
      if (tag_taken && killed[tag_mid]) tag_dead <= 1'b1;
      if (tag_out) tag_delivered <= 1'b1;
    end
  end

  // LOAD DATA BUFFER ORDER
  // The tagged beat leaves at most once, for its own load, never after its
  // load has been squashed, and the read side is not idle while it waits. A
  // beat that finds the buffer empty can leave in the cycle it arrives.
  always_comb begin
    if (!rst_i) begin
      if (tag_out)
        a_ldbuf_once :
        assert ((tag_taken || tag_now) && !tag_delivered && !tag_dead &&
                               mem.rdat_mid == (tag_taken ? tag_mid : read_mid[head_idx]));
      if (tag_taken && !tag_delivered && !tag_dead) a_ldbuf_kept : assert (!mctl.rd_idle);
    end
  end
`endif

  logic unused;
  assign unused = ^{rd_addr_i, sa_addr_i, rresp_i, space, mem.rdat_err, mem.rdat_last,
                    mctl.wr_idle, sdrain.mem_done, err.valid, err.rec};

endmodule
