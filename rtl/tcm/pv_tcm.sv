// Tightly coupled memory port of PV-E with a store buffer released by commit.
module pv_tcm
  import pv_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    pv_mem_if.mem    mem,
    pv_memctl_if.mem mctl,
    pv_ctl_if.unit   ctl,
    pv_sdrain_if.mem sdrain,
    pv_err_if.src    err,

    // TCM
    output logic              tcm_req_valid_o,
    input  logic              tcm_req_ready_i,
    output logic [      31:0] tcm_req_addr_o,
    output logic              tcm_req_we_o,
    output logic [MEM_DW-1:0] tcm_req_wdata_o,
    output logic [MEM_DB-1:0] tcm_req_strb_o,
    input  logic              tcm_rsp_valid_i,
    input  logic [MEM_DW-1:0] tcm_rsp_rdata_i,
    input  logic              tcm_rsp_err_i
);

  localparam int TCM_AW = 32;
  localparam int PENDING = 8;  // requests awaiting their response
  localparam int PEND_W = $clog2(PENDING);
  localparam int RB_DEPTH = PENDING;  // read data buffer
  localparam int RB_W = $clog2(RB_DEPTH);
  localparam int BURSTS = 8;  // store bursts from address to last response
  localparam int BURST_W = $clog2(BURSTS);
  localparam int DB_DEPTH = 16;  // store data beats
  localparam int W_WAIT_MAX = 8;  // cycles a ready write beat yields to reads
  localparam int W_WAIT_W = $clog2(W_WAIT_MAX + 1);
  localparam int RE_W = AXI_MAX_BEATS * ELEM_W;  // element of each beat of a read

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

  // The range checks fault every request with an address bit set above the
  // TCM port, so an element address is kept in the port's width.
  typedef struct packed {
    logic               write;
    logic               last;     // last beat of its burst
    logic [MID_W-1:0]   mid;      // reads
    logic [ELEM_W-1:0]  elem;     // reads, element that an error names
    logic [TCM_AW-1:0]  elem_va;  // reads of single elements, its address
    logic [BURST_W-1:0] burst;    // writes
  } pend_t;

  // READ BURST CHECK
  logic                             rd_fire;
  logic  [  BURSTS-1:0]             rd_hits;  // store bursts the offered read overlaps
  logic  [   BURST_W:0]             rd_older;  // store bursts not yet sent when the read is taken
  logic                             rp_valid;
  logic  [    PA_W-1:0]             rp_addr;
  logic  [         2:0]             rp_beats;
  logic  [   MID_W-1:0]             rp_mid;
  logic  [    RE_W-1:0]             rp_elem;
  logic  [  TCM_AW-1:0]             rp_elem_va;
  logic                             rp_dead;
  logic  [  BURSTS-1:0]             rp_wait;  // older overlapping store bursts still to finish
  logic  [   BURST_W:0]             rp_older;
  logic                             rp_move;
  logic                             rp_take;  // offered burst goes straight to the check entry
  logic                             rs_valid;  // skid entry behind the check entry
  logic  [    PA_W-1:0]             rs_addr;
  logic  [         2:0]             rs_beats;
  logic  [   MID_W-1:0]             rs_mid;
  logic  [    RE_W-1:0]             rs_elem;
  logic  [  TCM_AW-1:0]             rs_elem_va;
  logic                             rs_dead;
  logic  [  BURSTS-1:0]             rs_wait;
  logic  [   BURST_W:0]             rs_older;
  logic                             rs_take;
  logic  [  BURSTS-1:0]             wait_done;  // store bursts that no longer hold a read

  // READ BURST
  logic                             rq_valid;
  logic                             rq_free;
  logic  [    PA_W-1:0]             rq_addr;
  logic  [         2:0]             rq_left;  // beats still to send
  logic  [   MID_W-1:0]             rq_mid;
  logic  [    RE_W-1:0]             rq_elem;  // from the beat to send
  logic  [  TCM_AW-1:0]             rq_elem_va;
  logic                             rq_dead;  // squashed while its beats are sent
  logic  [   BURST_W:0]             rq_older;
  logic                             rq_send;
  logic                             wr_older;  // next write burst older than the waiting reads
  logic  [      RB_W:0]             rd_inflight;  // read beats sent, data not yet buffered
  logic  [ BURST_W+1:0]             rd_bursts;  // read bursts accepted, last beat not returned

  // REQUEST REGISTER
  logic                             req_valid;
  logic                             req_load;
  logic  [  TCM_AW-1:0]             req_addr;
  logic                             req_we;
  logic  [  MEM_DW-1:0]             req_wdata;
  logic  [  MEM_DB-1:0]             req_strb;

  // PENDING RESPONSES
  pend_t [ PENDING-1:0]             pq_entry;
  logic  [ PENDING-1:0]             pq_dead;
  logic  [  PEND_W-1:0]             pq_wr;
  logic  [  PEND_W-1:0]             pq_rd;
  logic  [    PEND_W:0]             pq_count;
  pend_t                            pq_new;
  pend_t                            pq_head;
  logic                             rsp_read;
  logic                             rsp_write;

  // READ DATA BUFFER
  logic  [RB_DEPTH-1:0][MEM_DW-1:0] rb_data;
  logic  [RB_DEPTH-1:0]             rb_err;
  logic  [RB_DEPTH-1:0]             rb_last;
  logic  [RB_DEPTH-1:0][ MID_W-1:0] rb_mid;
  logic  [RB_DEPTH-1:0]             rb_dead;
  logic  [    RB_W-1:0]             rb_wr;
  logic  [    RB_W-1:0]             rb_rd;
  logic  [      RB_W:0]             rb_count;
  logic                             rb_push;
  logic                             rb_pop;
  logic                             rd_credit;

  // STORE SIDE
  logic  [  BURSTS-1:0]             st_live;
  logic  [  BURSTS-1:0]             st_dead;
  logic  [  BURSTS-1:0][  PA_W-1:0] st_addr;
  logic  [  BURSTS-1:0][       2:0] st_beats;
  logic  [ BURST_W-1:0]             st_head;
  logic  [ BURST_W-1:0]             st_tail;
  logic                             st_head_pop;
  logic                             sa_fire;
  logic  [   BURST_W:0]             st_older;
  logic  [   BURST_W:0]             st_count_next;
  logic                             st_send_ready;
  logic  [    PA_W-1:0]             st_send_addr;
  logic  [  MEM_DW-1:0]             st_send_data;
  logic  [  MEM_DB-1:0]             st_send_strb;
  logic                             st_send_last;
  logic  [ BURST_W-1:0]             st_send_burst;
  logic                             w_done;
  logic                             w_ready;
  logic                             w_turn;
  logic  [W_WAIT_W-1:0]             w_wait;
  logic                             w_send;

  logic  [ BURST_W+1:0]             old_rd_count;
  logic  [   BURST_W:0]             old_wr_count;

  // ================================================================
  // MEMORY IDS
  // ================================================================

  logic  [    MIDS-1:0]             mid_live;
  logic  [    MIDS-1:0]             mid_dead;
  logic  [    MIDS-1:0]             mid_committed;
  logic  [   MID_W-1:0]             rel_mid;

  assign mid_live = mid_window(ctl.head_ptr, ctl.tail_ptr);
  assign mid_dead = ctl.squash_valid ? ctl.squash_mids : '0;
  assign rel_mid  = slot_mid(mctl.rel_slot, ctl.head_ptr);

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      mid_committed[m] = mid_live[m] && ctl.committed[m%SLOTS];
    end
  end

  // ================================================================
  // READ BURSTS
  // ================================================================

  // The overlap check of an offered burst is registered with it in the check
  // stage, so the compare never sits on the ready path. The mask covers the
  // store bursts queued before the read. A younger store needs no check,
  // because it is released only after the load has all its data.
  always_comb begin
    for (int i = 0; i < BURSTS; i++) begin
      rd_hits[i] = st_live[i] && !wait_done[i] &&
          ranges_overlap(mem.rd_addr, mem.rd_beats, st_addr[i], st_beats[i]);
    end
    if (sa_fire && ranges_overlap(mem.rd_addr, mem.rd_beats, mem.sa_addr, mem.sa_beats)) begin
      rd_hits[st_tail] = 1'b1;
    end
  end

  assign rd_older = st_older + (BURST_W + 1)'(sa_fire) - (BURST_W + 1)'(w_done);

  // A burst moves on in the cycle the one ahead of it sends its last beat, so
  // single-beat bursts follow each other without a gap.
  assign rq_free = !rq_valid || (rq_send && rq_left == 3'd1);
  assign rp_move = rp_valid && rp_wait == '0 && rq_free;

  // The ready is the skid entry's own valid bit, so the store release and the
  // beat choice never reach the load-store unit in the same cycle. The skid
  // takes the burst offered while the check entry is held, and that entry
  // takes it over when it moves on, so bursts still go back to back.
  assign mem.rd_ready = !rs_valid && !rst_i;
  assign rd_fire = mem.rd_valid && mem.rd_ready;
  assign rp_take = rd_fire && (!rp_valid || rp_move);
  assign rs_take = rd_fire && rp_valid && !rp_move;

  always_comb begin
    for (int i = 0; i < BURSTS; i++) begin
      wait_done[i] = st_dead[i] || (st_head_pop && BURST_W'(i) == st_head);
    end
  end

  // CHECK STAGE
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rp_valid <= 1'b0;
      rs_valid <= 1'b0;
    end else begin
      if (rp_take) begin
        rp_valid <= 1'b1;
      end else if (rp_move) begin
        rp_valid <= rs_valid;
      end
      if (rs_take) begin
        rs_valid <= 1'b1;
      end else if (rp_move) begin
        rs_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rp_wait <= '0;
      rs_wait <= '0;
    end else begin
      if (rp_take) begin
        rp_wait <= rd_hits;
      end else if (rp_move) begin
        rp_wait <= rs_wait & ~wait_done;
      end else begin
        rp_wait <= rp_wait & ~wait_done;
      end
      if (rs_take) begin
        rs_wait <= rd_hits;
      end else begin
        rs_wait <= rs_wait & ~wait_done;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rp_take) begin
      rp_addr <= mem.rd_addr;
      rp_beats <= mem.rd_beats;
      rp_mid <= mem.rd_mid;
      rp_elem <= mem.rd_elem;
      rp_elem_va <= mem.rd_elem_va[TCM_AW-1:0];
      rp_dead <= mid_dead[mem.rd_mid];
      rp_older <= rd_older;
    end else if (rp_move) begin
      rp_addr <= rs_addr;
      rp_beats <= rs_beats;
      rp_mid <= rs_mid;
      rp_elem <= rs_elem;
      rp_elem_va <= rs_elem_va;
      rp_dead <= rs_dead || mid_dead[rs_mid];
      rp_older <= rs_older - (BURST_W + 1)'(w_done && rs_older != '0);
    end else begin
      if (mid_dead[rp_mid]) rp_dead <= 1'b1;
      if (w_done && rp_older != '0) rp_older <= rp_older - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rs_take) begin
      rs_addr <= mem.rd_addr;
      rs_beats <= mem.rd_beats;
      rs_mid <= mem.rd_mid;
      rs_elem <= mem.rd_elem;
      rs_elem_va <= mem.rd_elem_va[TCM_AW-1:0];
      rs_dead <= mid_dead[mem.rd_mid];
      rs_older <= rd_older;
    end else begin
      if (mid_dead[rs_mid]) rs_dead <= 1'b1;
      if (w_done && rs_older != '0) rs_older <= rs_older - 1'b1;
    end
  end

  // SEND STAGE
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rq_valid <= 1'b0;
    end else if (rp_move) begin
      rq_valid <= 1'b1;
    end else if (rq_send && rq_left == 3'd1) begin
      rq_valid <= 1'b0;
    end
  end

  // A squashed burst still sends its beats, which keeps the read count simple.
  always_ff @(posedge clk_i) begin
    if (rp_move) begin
      rq_dead <= rp_dead || mid_dead[rp_mid];
    end else if (mid_dead[rq_mid]) begin
      rq_dead <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rp_move) begin
      rq_addr <= rp_addr;
      rq_left <= rp_beats;
      rq_mid <= rp_mid;
      rq_elem <= rp_elem;
      rq_elem_va <= rp_elem_va;
      rq_older <= rp_older - (BURST_W + 1)'(w_done && rp_older != '0);
    end else begin
      if (rq_send) begin
        rq_addr <= rq_addr + PA_W'(MEM_DB);
        rq_left <= rq_left - 3'd1;
        rq_elem <= rq_elem >> ELEM_W;
      end
      if (w_done && rq_older != '0) rq_older <= rq_older - 1'b1;
    end
  end

  // ================================================================
  // REQUEST PORT
  // ================================================================

  // A read beat goes ahead of write beats. A write beat may pass a waiting
  // read only when its burst is older than the read, so that a load taken
  // before a younger store was released never sees that store's data. An
  // older store must be able to pass a read that has no buffer room, because
  // the buffer can be full of a younger load that waits for the store.
  assign wr_older = rq_valid ? rq_older != '0 : (!rp_valid || rp_older != '0);
  assign w_ready = wr_older && st_send_ready;
  assign rd_credit = (rd_inflight + (RB_W + 1)'(rb_count)) < (RB_W + 1)'(RB_DEPTH);
  assign req_load = (!req_valid || tcm_req_ready_i) && pq_count < (PEND_W + 1)'(PENDING) && !rst_i;

  // A write beat that has yielded W_WAIT_MAX cycles takes the next one, so a
  // long run of reads cannot hold a released store and a fence behind it.
  assign w_turn = w_ready && w_wait == W_WAIT_W'(W_WAIT_MAX);
  assign rq_send = req_load && rq_valid && rd_credit && !w_turn;
  assign w_send = req_load && w_ready && (w_turn || !rq_send);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      w_wait <= '0;
    end else if (w_send || !w_ready) begin
      w_wait <= '0;
    end else if (!w_turn) begin
      w_wait <= w_wait + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      req_valid <= 1'b0;
    end else if (rq_send || w_send) begin
      req_valid <= 1'b1;
    end else if (tcm_req_ready_i) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rq_send) begin
      req_addr <= rq_addr[TCM_AW-1:0];
      req_we   <= 1'b0;
      req_strb <= '0;
    end else if (w_send) begin
      req_addr  <= st_send_addr[TCM_AW-1:0];
      req_we    <= 1'b1;
      req_wdata <= st_send_data;
      req_strb  <= st_send_strb;
    end
  end

  assign tcm_req_valid_o = req_valid && !rst_i;
  assign tcm_req_addr_o  = req_addr;
  assign tcm_req_we_o    = req_we;
  assign tcm_req_wdata_o = req_wdata;
  assign tcm_req_strb_o  = req_strb;

  // ================================================================
  // PENDING RESPONSES
  // ================================================================

  // An entry is taken when the request register loads, so the queue also
  // counts the request that waits for ready.
  always_comb begin
    pq_new         = '0;
    pq_new.write   = w_send;
    pq_new.last    = w_send ? st_send_last : (rq_left == 3'd1);
    pq_new.mid     = rq_mid;
    pq_new.elem    = rq_elem[ELEM_W-1:0];
    pq_new.elem_va = rq_elem_va;
    pq_new.burst   = st_send_burst;
  end

  assign pq_head   = pq_entry[pq_rd];
  assign rsp_read  = tcm_rsp_valid_i && !pq_head.write;
  assign rsp_write = tcm_rsp_valid_i && pq_head.write;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pq_wr    <= '0;
      pq_rd    <= '0;
      pq_count <= '0;
      pq_dead  <= '0;
    end else begin
      if (rq_send || w_send) pq_wr <= pq_wr + 1'b1;
      if (tcm_rsp_valid_i) pq_rd <= pq_rd + 1'b1;
      pq_count <= pq_count + (PEND_W + 1)'(rq_send || w_send) - (PEND_W + 1)'(tcm_rsp_valid_i);
      for (int i = 0; i < PENDING; i++) begin
        if (mid_dead[pq_entry[i].mid]) pq_dead[i] <= 1'b1;
      end
      if (rq_send || w_send) begin
        pq_dead[pq_wr] <= rq_send && (rq_dead || (mid_dead[rq_mid]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rq_send || w_send) pq_entry[pq_wr] <= pq_new;
  end

  // ================================================================
  // READS PER MEMORY ID
  // ================================================================

  // Bursts of a squashed id are still counted until their last beat, and a
  // new instruction with that id simply waits for them too.
  logic [MIDS-1:0][BURST_W+1:0] mid_rd_open;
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
        mid_rd_open[m] <= mid_rd_open[m] + (BURST_W + 2)'(rd_fire && mem.rd_mid == MID_W'(m))
                        - (BURST_W + 2)'(rsp_read && pq_head.last && pq_head.mid == MID_W'(m));
        if (mid_dead[m] || rd_mid_freed[m]) begin
          mid_rd_fail[m] <= 1'b0;
        end else if (rb_push && tcm_rsp_err_i && pq_head.mid == MID_W'(m)) begin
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
      mctl.rd_err_valid <= rb_push && tcm_rsp_err_i && !mid_rd_fail[pq_head.mid];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_read) begin
      mctl.rd_err_mid  <= pq_head.mid;
      mctl.rd_err_elem <= pq_head.elem;
      mctl.rd_err_va   <= VA_W'(pq_head.elem_va);
    end
  end

  // ================================================================
  // READ DATA
  // ================================================================

  // Beats of squashed loads are dropped here; the read buffer never refuses a
  // beat because every read beat sent holds a credit.
  assign rb_push = rsp_read && !pq_dead[pq_rd] && !pq_head.write && !(mid_dead[pq_head.mid]);
  assign rb_pop  = (rb_count != '0) && (rb_dead[rb_rd] || mem.rdat_ready);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rd_inflight <= '0;
      rd_bursts   <= '0;
    end else begin
      rd_inflight <= rd_inflight + (RB_W + 1)'(rq_send) - (RB_W + 1)'(rsp_read);
      rd_bursts   <= rd_bursts + (BURST_W + 2)'(rd_fire) - (BURST_W + 2)'(rsp_read && pq_head.last);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rb_wr    <= '0;
      rb_rd    <= '0;
      rb_count <= '0;
      rb_dead  <= '0;
    end else begin
      if (rb_push) rb_wr <= rb_wr + 1'b1;
      if (rb_pop) rb_rd <= rb_rd + 1'b1;
      rb_count <= rb_count + (RB_W + 1)'(rb_push) - (RB_W + 1)'(rb_pop);
      for (int i = 0; i < RB_DEPTH; i++) begin
        if (mid_dead[rb_mid[i]]) rb_dead[i] <= 1'b1;
      end
      if (rb_push) rb_dead[rb_wr] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rb_push) begin
      rb_data[rb_wr] <= tcm_rsp_rdata_i;
      rb_err[rb_wr]  <= tcm_rsp_err_i;
      rb_last[rb_wr] <= pq_head.last;
      rb_mid[rb_wr]  <= pq_head.mid;
    end
  end

  assign mem.rdat_valid = (rb_count != '0) && !rb_dead[rb_rd];
  assign mem.rdat_data  = rb_data[rb_rd];
  assign mem.rdat_err   = rb_err[rb_rd];
  assign mem.rdat_last  = rb_last[rb_rd];
  assign mem.rdat_mid   = rb_mid[rb_rd];

  // ================================================================
  // STORE SIDE
  // ================================================================

  pv_tcm_st #(
      .BURSTS  (BURSTS),
      .DB_DEPTH(DB_DEPTH)
  ) u_st (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .sa_valid_i     (mem.sa_valid),
      .sa_ready_o     (mem.sa_ready),
      .sa_addr_i      (mem.sa_addr),
      .sa_beats_i     (mem.sa_beats),
      .sa_mid_i       (mem.sa_mid),
      .sa_tag_i       (mem.sa_tag),
      .sa_vaddr_i     (mem.sa_vaddr),
      .sd_valid_i     (mem.sd_valid),
      .sd_ready_o     (mem.sd_ready),
      .sd_data_i      (mem.sd_data),
      .sd_strb_i      (mem.sd_strb),
      .sd_elem_last_i (mem.sd_elem_last),
      .sd_last_i      (mem.sd_last),
      .sd_mid_i       (mem.sd_mid),
      .mid_dead_i     (mid_dead),
      .mid_committed_i(mid_committed),
      .rel_valid_i    (mctl.rel_valid),
      .rel_mid_i      (rel_mid),
      .rel_count_i    (mctl.rel_count),
      .live_o         (st_live),
      .dead_o         (st_dead),
      .addr_o         (st_addr),
      .beats_o        (st_beats),
      .head_o         (st_head),
      .tail_o         (st_tail),
      .head_pop_o     (st_head_pop),
      .sa_fire_o      (sa_fire),
      .older_o        (st_older),
      .send_i         (w_send),
      .send_ready_o   (st_send_ready),
      .send_addr_o    (st_send_addr),
      .send_data_o    (st_send_data),
      .send_strb_o    (st_send_strb),
      .send_last_o    (st_send_last),
      .send_burst_o   (st_send_burst),
      .burst_out_o    (w_done),
      .rsp_valid_i    (rsp_write),
      .rsp_burst_i    (pq_head.burst),
      .rsp_last_i     (pq_head.last),
      .rsp_err_i      (tcm_rsp_err_i),
      .err_valid_o    (err.valid),
      .err_rec_o      (err.rec),
      .err_ready_i    (err.ready),
      .idle_o         (mctl.wr_idle),
      .owed_o         (mctl.wr_owed),
      .unsent_o       (mctl.wr_unsent),
      .count_next_o   (st_count_next)
  );

  // ================================================================
  // STATUS AND SHOOTDOWN DRAIN
  // ================================================================

  assign mctl.wr_burst_out = w_done;
  assign mctl.wr_beat_held = req_valid && req_we && !tcm_req_ready_i;
  assign mctl.rd_idle = (rd_bursts == '0) && (rb_count == '0);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      old_rd_count <= '0;
      old_wr_count <= '0;
    end else begin
      if (sdrain.mem_req) begin
        old_rd_count <= rd_bursts + (BURST_W + 2)'(rd_fire)
                      - (BURST_W + 2)'(rsp_read && pq_head.last);
      end else if (rsp_read && pq_head.last && old_rd_count != '0) begin
        old_rd_count <= old_rd_count - 1'b1;
      end
      if (sdrain.mem_req) begin
        old_wr_count <= st_count_next;
      end else if (st_head_pop && old_wr_count != '0) begin
        old_wr_count <= old_wr_count - 1'b1;
      end
    end
  end

  assign sdrain.mem_done = (old_rd_count == '0) && (old_wr_count == '0);

  logic unused_bits;
  assign unused_bits = ^{st_send_addr[PA_W-1:TCM_AW], rq_addr[PA_W-1:TCM_AW],
                         mem.rd_elem_va[VA_W-1:TCM_AW]};

endmodule
