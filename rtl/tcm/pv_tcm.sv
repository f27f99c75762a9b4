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
  localparam int WR_CNT_W = $clog2(AXI_MAX_BURSTS + 1);
  localparam int DB_DEPTH = 16;  // store data beats
  localparam int DB_W = $clog2(DB_DEPTH);
  localparam int W_WAIT_MAX = 8;  // cycles a ready write beat yields to reads
  localparam int W_WAIT_W = $clog2(W_WAIT_MAX + 1);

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

  typedef struct packed {
    logic               write;
    logic               last;   // last beat of its burst
    logic [MID_W-1:0]   mid;    // reads
    logic [BURST_W-1:0] burst;  // writes
  } pend_t;

  // READ BURST CHECK
  logic                             rd_fire;
  logic  [  BURSTS-1:0]             rd_hits;  // store bursts the offered read overlaps
  logic  [   BURST_W:0]             rd_older;  // store bursts not yet sent when the read is taken
  logic                             rp_valid;
  logic  [    PA_W-1:0]             rp_addr;
  logic  [         2:0]             rp_beats;
  logic  [   MID_W-1:0]             rp_mid;
  logic                             rp_dead;
  logic  [  BURSTS-1:0]             rp_wait;  // older overlapping store bursts still to finish
  logic  [   BURST_W:0]             rp_older;
  logic                             rp_move;

  // READ BURST
  logic                             rq_valid;
  logic                             rq_free;
  logic  [    PA_W-1:0]             rq_addr;
  logic  [         2:0]             rq_left;  // beats still to send
  logic  [   MID_W-1:0]             rq_mid;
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

  // STORE BURSTS
  logic  [  BURSTS-1:0][  PA_W-1:0] aq_addr;
  logic  [  BURSTS-1:0][       2:0] aq_beats;
  logic  [  BURSTS-1:0][ MID_W-1:0] aq_mid;
  logic  [  BURSTS-1:0][ TAG_W-1:0] aq_tag;
  logic  [  BURSTS-1:0][  VA_W-1:0] aq_vaddr;
  logic  [  BURSTS-1:0][       2:0] aq_filled;
  logic  [  BURSTS-1:0][ELEM_W-1:0] aq_elem_last;
  logic  [  BURSTS-1:0]             aq_complete;
  logic  [  BURSTS-1:0]             aq_released;
  logic  [  BURSTS-1:0]             aq_dead;
  logic  [  BURSTS-1:0]             aq_done;  // last response received
  logic  [  BURSTS-1:0]             aq_err;  // a beat came back with an error
  logic  [  BURSTS-1:0]             aq_live;
  logic  [  BURSTS-1:0]             aq_rel_now;
  logic  [   BURST_W:0]             aq_head_ptr;  // pointers carry a wrap bit
  logic  [   BURST_W:0]             aq_tail_ptr;
  logic  [   BURST_W:0]             aq_fill_ptr;
  logic  [   BURST_W:0]             aq_send_ptr;
  logic  [ BURST_W-1:0]             aq_head;
  logic  [ BURST_W-1:0]             aq_tail;
  logic  [ BURST_W-1:0]             aq_fill;
  logic  [ BURST_W-1:0]             aq_send;
  logic  [   BURST_W:0]             aq_count;
  logic  [   BURST_W:0]             aq_count_next;
  logic  [   BURST_W:0]             unsent_count;
  logic  [   BURST_W:0]             fill_dist;
  logic  [   BURST_W:0]             send_dist;
  logic                             sa_fire;
  logic                             sd_fire;
  logic                             sd_keep;
  logic                             fill_skip;
  logic                             head_pop;

  // STORE DATA BUFFER AND SEND
  logic  [DB_DEPTH-1:0][MEM_DW-1:0] db_data;
  logic  [DB_DEPTH-1:0][MEM_DB-1:0] db_strb;
  logic  [    DB_W-1:0]             db_wr;
  logic  [    DB_W-1:0]             db_rd;
  logic  [      DB_W:0]             db_count;
  logic                             db_pop;
  logic  [         2:0]             w_sent;  // beats of the current burst sent or dropped
  logic                             w_ready;
  logic                             w_turn;
  logic  [W_WAIT_W-1:0]             w_wait;
  logic                             w_send;
  logic                             w_discard;
  logic                             w_done;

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
      rd_hits[i] = aq_live[i] && !aq_dead[i] && !(head_pop && BURST_W'(i) == aq_head)
                && ranges_overlap(mem.rd_addr, mem.rd_beats, aq_addr[i], aq_beats[i]);
    end
    if (sa_fire && ranges_overlap(mem.rd_addr, mem.rd_beats, mem.sa_addr, mem.sa_beats)) begin
      rd_hits[aq_tail] = 1'b1;
    end
  end

  assign rd_older = aq_tail_ptr + (BURST_W + 1)'(sa_fire) - aq_send_ptr - (BURST_W + 1)'(w_done);

  // A burst moves on in the cycle the one ahead of it sends its last beat, so
  // single-beat bursts follow each other without a gap.
  assign rq_free = !rq_valid || (rq_send && rq_left == 3'd1);
  assign rp_move = rp_valid && rp_wait == '0 && rq_free;
  assign mem.rd_ready = (!rp_valid || rp_move) && !rst_i;
  assign rd_fire = mem.rd_valid && mem.rd_ready;

  // CHECK STAGE
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rp_valid <= 1'b0;
      rp_wait  <= '0;
    end else if (rd_fire) begin
      rp_valid <= 1'b1;
      rp_wait  <= rd_hits;
    end else begin
      if (rp_move) rp_valid <= 1'b0;
      for (int i = 0; i < BURSTS; i++) begin
        if (aq_dead[i] || (head_pop && BURST_W'(i) == aq_head)) rp_wait[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) begin
      rp_addr  <= mem.rd_addr;
      rp_beats <= mem.rd_beats;
      rp_mid   <= mem.rd_mid;
      rp_dead  <= mid_dead[mem.rd_mid];
      rp_older <= rd_older;
    end else begin
      if (mid_dead[rp_mid]) rp_dead <= 1'b1;
      if (w_done && rp_older != '0) rp_older <= rp_older - 1'b1;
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
      rq_addr  <= rp_addr;
      rq_left  <= rp_beats;
      rq_mid   <= rp_mid;
      rq_older <= rp_older - (BURST_W + 1)'(w_done && rp_older != '0);
    end else begin
      if (rq_send) begin
        rq_addr <= rq_addr + PA_W'(MEM_DB);
        rq_left <= rq_left - 3'd1;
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
  assign w_ready = wr_older && send_dist < aq_count && !aq_dead[aq_send] && aq_rel_now[aq_send];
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
      req_addr  <= aq_addr[aq_send][TCM_AW-1:0] + (TCM_AW'(w_sent) << MEM_BEAT_OFS_W);
      req_we    <= 1'b1;
      req_wdata <= db_data[db_rd];
      req_strb  <= db_strb[db_rd];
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
    pq_new       = '0;
    pq_new.write = w_send;
    pq_new.last  = w_send ? (w_sent == aq_beats[aq_send] - 3'd1) : (rq_left == 3'd1);
    pq_new.mid   = rq_mid;
    pq_new.burst = aq_send;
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

  // ================================================================
  // READ DATA
  // ================================================================

  // Beats of squashed loads are dropped here; the read buffer never refuses a
  // beat because every read beat sent holds a credit.
  assign rb_push = rsp_read && !pq_dead[pq_rd] && !pq_head.write && !(mid_dead[pq_head.mid]);
  assign rb_pop = (rb_count != '0) && (rb_dead[rb_rd] || mem.rdat_ready);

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
  // STORE BURSTS
  // ================================================================

  assign mem.sa_ready   = aq_count < (BURST_W + 1)'(BURSTS) && !rst_i;
  assign sa_fire        = mem.sa_valid && mem.sa_ready;
  assign aq_count_next  = aq_count + (BURST_W + 1)'(sa_fire) - (BURST_W + 1)'(head_pop);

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
  assign aq_send   = aq_send_ptr[BURST_W-1:0];
  assign fill_dist = aq_fill_ptr - aq_head_ptr;
  assign send_dist = aq_send_ptr - aq_head_ptr;

  // Release is latched per burst because the slot can be reused once the store completes.
  always_comb begin
    for (int i = 0; i < BURSTS; i++) begin
      aq_rel_now[i] = aq_released[i]
                   || (aq_complete[i] && !aq_dead[i]
                       && (mid_committed[aq_mid[i]]
                           || (mctl.rel_valid && rel_mid == aq_mid[i]
                               && mctl.rel_count > VL_W'(aq_elem_last[i]))));
    end
  end

  // Store data intake
  assign fill_skip = fill_dist < aq_count && (aq_dead[aq_fill] || aq_complete[aq_fill]);
  assign mem.sd_ready = fill_dist < aq_count && !aq_dead[aq_fill] && !aq_complete[aq_fill]
                     && db_count < (DB_W + 1)'(DB_DEPTH) && !rst_i;
  assign sd_fire = mem.sd_valid && mem.sd_ready;
  assign sd_keep = sd_fire && !(mid_dead[mem.sd_mid]);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      aq_head_ptr <= '0;
      aq_tail_ptr <= '0;
      aq_fill_ptr <= '0;
      aq_send_ptr <= '0;
      aq_count    <= '0;
      aq_complete <= '0;
      aq_released <= '0;
      aq_dead     <= '0;
      aq_done     <= '0;
      aq_err      <= '0;
      aq_filled   <= '0;
    end else begin
      aq_count <= aq_count_next;
      if (sa_fire) aq_tail_ptr <= aq_tail_ptr + 1'b1;
      if (head_pop) aq_head_ptr <= aq_head_ptr + 1'b1;
      if (fill_skip || (sd_keep && mem.sd_last)) aq_fill_ptr <= aq_fill_ptr + 1'b1;
      if (w_done) aq_send_ptr <= aq_send_ptr + 1'b1;

      for (int i = 0; i < BURSTS; i++) begin
        if (aq_rel_now[i]) aq_released[i] <= 1'b1;
        if (mid_dead[aq_mid[i]] && !aq_rel_now[i]) begin
          aq_dead[i] <= 1'b1;
        end
      end

      if (rsp_write) begin
        if (tcm_rsp_err_i) aq_err[pq_head.burst] <= 1'b1;
        if (pq_head.last) aq_done[pq_head.burst] <= 1'b1;
      end

      if (sd_keep) begin
        aq_filled[aq_fill] <= aq_filled[aq_fill] + 1'b1;
        if (mem.sd_last) aq_complete[aq_fill] <= 1'b1;
      end

      if (sa_fire) begin
        aq_filled[aq_tail]   <= '0;
        aq_complete[aq_tail] <= 1'b0;
        aq_released[aq_tail] <= 1'b0;
        aq_done[aq_tail]     <= 1'b0;
        aq_err[aq_tail]      <= 1'b0;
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
  // WRITE BEATS
  // ================================================================

  // A dead burst gives back whatever data it had collected, one beat per cycle.
  assign w_discard = send_dist < aq_count && aq_dead[aq_send] && w_sent != aq_filled[aq_send];
  assign db_pop = w_send || w_discard;
  assign w_done    = send_dist < aq_count
                  && (aq_dead[aq_send] ? (w_sent == aq_filled[aq_send])
                                       : (w_send && w_sent == aq_beats[aq_send] - 3'd1));

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      w_sent <= '0;
    end else if (w_done) begin
      w_sent <= '0;
    end else if (db_pop) begin
      w_sent <= w_sent + 1'b1;
    end
  end

  // ================================================================
  // WRITE ERRORS
  // ================================================================

  // Bursts finish in order, so the error of the head burst is logged before
  // the burst leaves. A write error is only logged because its store has
  // already retired.
  assign err.valid = aq_count != '0 && aq_done[aq_head] && aq_err[aq_head];
  always_comb begin
    err.rec      = '0;
    err.rec.kind = ERR_BUS_WRITE;
    err.rec.tag  = aq_tag[aq_head];
    err.rec.addr = aq_vaddr[aq_head];
    err.rec.irq  = 1'b1;
  end

  assign head_pop = aq_count != '0
                 && ((aq_done[aq_head] && (!aq_err[aq_head] || err.ready))
                     || (aq_dead[aq_head] && send_dist != '0));

  // ================================================================
  // STATUS AND SHOOTDOWN DRAIN
  // ================================================================

  assign mctl.wr_idle = (aq_count == '0) && (db_count == '0);
  assign unsent_count = aq_tail_ptr - aq_send_ptr;
  assign mctl.wr_unsent = WR_CNT_W'(unsent_count);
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
        old_wr_count <= aq_count_next;
      end else if (head_pop && old_wr_count != '0) begin
        old_wr_count <= old_wr_count - 1'b1;
      end
    end
  end

  assign sdrain.mem_done = (old_rd_count == '0) && (old_wr_count == '0);

  logic unused_bits;
  assign unused_bits = ^{aq_addr[aq_send][PA_W-1:TCM_AW], rq_addr[PA_W-1:TCM_AW]};

endmodule
