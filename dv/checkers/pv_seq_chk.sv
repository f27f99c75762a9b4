// Ordering, port and window invariants of the sequencer, bound to pv_seq.
module pv_seq_chk
  import pv_pkg::*;
#(
    localparam int NOPS   = 3,
    localparam int NUM_WB = 5
) (
    input logic                                                            clk_i,
    input logic                                                            rst_i,
    input logic        [                SLOT_W:0]                          head_ptr,
    input logic        [                SLOT_W:0]                          tail_ptr,
    input logic                                                            squash_valid,
    input logic        [              SLOT_W-1:0]                          squash_slot,
    input logic        [               SLOTS-1:0]                          squash_mask,
    input logic                                                            enter_hold,
    input logic                                                            squash_queued,
    input logic                                                            issue_valid,
    input logic                                                            issue_ready,
    input logic                                                            issue_no_slot,
    input logic                                                            disp_valid,
    input logic                                                            disp_ready,
    input logic        [              SLOT_W-1:0]                          alloc_slot,
    input logic                                                            disp_no_slot,
    input logic        [              SLOT_W-1:0]                          disp_slot,
    input fu_e                                                             disp_fu,
    input vreg_range_t                                                     disp_rd_vd,
    input vreg_range_t                                                     disp_rs_vd,
    input vreg_range_t                                                     disp_rs_vs1,
    input vreg_range_t                                                     disp_rs_vs2,
    input logic                                                            disp_rs_v0,
    input logic        [              NUM_FU-1:0]                          fu_valid,
    input logic        [              NUM_FU-1:0]                          fu_ready,
    input logic        [              NUM_FU-1:0][  SLOT_W-1:0]            fu_slot,
    input logic        [              NUM_FU-1:0]                          rd_req_valid,
    input logic        [              NUM_FU-1:0][  SLOT_W-1:0]            rd_req_slot,
    input logic        [              NUM_FU-1:0][    NOPS-1:0]            rd_req_en,
    input logic        [              NUM_FU-1:0][    NOPS-1:0][GRP_W-1:0] rd_req_grp,
    input logic        [              NUM_FU-1:0][    NOPS-1:0]            rd_req_last,
    input logic        [              NUM_FU-1:0]                          rd_req_mask_en,
    input logic        [              NUM_FU-1:0]                          rd_grant,
    input logic        [              NUM_FU-1:0]                          rd_rsp_valid,
    input logic        [              NUM_FU-1:0]                          mask_req_valid,
    input logic        [               BANKS-1:0][RD_PORTS-1:0]            vrf_rd_valid,
    input logic        [              NUM_WB-1:0]                          wb_valid,
    input logic        [              NUM_WB-1:0][  SLOT_W-1:0]            wb_slot,
    input logic        [              NUM_WB-1:0][   GRP_W-1:0]            wb_grp,
    input logic        [              NUM_WB-1:0]                          wb_last,
    input logic        [              NUM_WB-1:0]                          wb_grant,
    input logic        [              NUM_FU-1:0]                          cpl_valid,
    input logic        [              NUM_FU-1:0][  SLOT_W-1:0]            cpl_slot,
    input logic                                                            rst_valid,
    input logic                                                            rst_ready,
    input logic                                                            rst_bank,
    input logic        [               BANKS-1:0]                          vrf_wr_valid,
    input logic        [              SLOT_W-1:0]                          oldest_uc_slot,
    input logic                                                            oldest_uc_valid,
    input logic        [               BANKS-1:0]                          undo_alloc,
    input logic        [$clog2(UNDO_DEPTH+1)-1:0]                          undo_free,
    input logic        [              NUM_WB-1:0]                          wr_eligible,
    input logic        [              NUM_WB-1:0]                          wr_needs_log
);

  // WINDOW VIEW
  logic [ SLOT_W:0]             occupancy;
  logic [SLOTS-1:0][SLOT_W-1:0] age;
  logic [SLOTS-1:0]             live;
  logic                         dispatch;

  logic [ SLOT_W:0]             squash_tail;

  assign occupancy = tail_ptr - head_ptr;
  assign squash_tail = head_ptr + (SLOT_W + 1)'(SLOT_W'(squash_slot - head_ptr[SLOT_W-1:0])) + 1'b1;
  assign dispatch = disp_valid && disp_ready && !disp_no_slot;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      age[s]  = SLOT_W'(s) - head_ptr[SLOT_W-1:0];
      live[s] = (SLOT_W + 1)'(age[s]) < occupancy;
    end
  end

  function automatic logic is_older(input logic [SLOT_W-1:0] t, input logic [SLOT_W-1:0] s);
    return live[t] && (age[t] < age[s]);
  endfunction

  // SHADOW PENDING STATE
  // Kept from dispatch ranges and grant events alone, independent of the
  // sequencer's own masks.
  function automatic logic [NUM_GROUPS-1:0] groups_of(input vreg_range_t range);
    logic [NUM_GROUPS-1:0] groups;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      int reg_index;
      reg_index = g / GROUPS_PER_REG;
      groups[g] = range.en && reg_index >= int'(range.base) &&
                  reg_index < int'(range.base) + int'(range.nregs);
    end
    return groups;
  endfunction

  logic [SLOTS-1:0][NUM_GROUPS-1:0] shadow_wr;
  logic [SLOTS-1:0][NUM_GROUPS-1:0] shadow_rd;
  logic [SLOTS-1:0]                 shadow_mask;
  logic [SLOTS-1:0]                 shadow_mask_next;
  logic [SLOTS-1:0][NUM_GROUPS-1:0] shadow_wr_next;
  logic [SLOTS-1:0][NUM_GROUPS-1:0] shadow_rd_next;

  always_comb begin
    shadow_wr_next   = shadow_wr;
    shadow_rd_next   = shadow_rd;
    shadow_mask_next = shadow_mask;
    for (int r = 0; r < NUM_FU; r++) begin
      for (int i = 0; i < NOPS; i++) begin
        if (rd_grant[r] && rd_req_en[r][i] && rd_req_last[r][i]) begin
          shadow_rd_next[rd_req_slot[r]][rd_req_grp[r][i]] = 1'b0;
        end
      end
    end
    for (int w = 0; w < NUM_WB; w++) begin
      if (wb_grant[w] && wb_last[w]) begin
        shadow_wr_next[wb_slot[w]][wb_grp[w]] = 1'b0;
      end
    end
    for (int u = 0; u < NUM_FU; u++) begin
      if (cpl_valid[u]) begin
        shadow_wr_next[cpl_slot[u]]   = '0;
        shadow_rd_next[cpl_slot[u]]   = '0;
        shadow_mask_next[cpl_slot[u]] = 1'b0;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (squash_valid && squash_mask[s]) begin
        shadow_wr_next[s]   = '0;
        shadow_rd_next[s]   = '0;
        shadow_mask_next[s] = 1'b0;
      end
    end
    if (dispatch) begin
      shadow_wr_next[alloc_slot] = groups_of(disp_rd_vd);
      shadow_rd_next[alloc_slot] = groups_of(disp_rs_vd) | groups_of(disp_rs_vs1) |
          groups_of(disp_rs_vs2) | (disp_rs_v0 ? NUM_GROUPS'((1 << GROUPS_PER_REG) - 1) : '0);
      shadow_mask_next[alloc_slot] = disp_rs_v0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      shadow_wr   <= '0;
      shadow_rd   <= '0;
      shadow_mask <= '0;
    end else begin
      shadow_wr   <= shadow_wr_next;
      shadow_rd   <= shadow_rd_next;
      shadow_mask <= shadow_mask_next;
    end
  end

  // READ ORDER
  // A read of group g is granted only after every older slot that had g
  // pending has been granted its last write of g, in an earlier cycle.
  logic                  read_order_ok;
  logic                  read_squash_ok;
  logic [BANKS-1:0][2:0] reads_per_bank;

  always_comb begin
    read_order_ok  = 1'b1;
    read_squash_ok = 1'b1;
    reads_per_bank = '0;
    for (int r = 0; r < NUM_FU; r++) begin
      if (rd_grant[r]) begin
        if (squash_valid && squash_mask[rd_req_slot[r]]) read_squash_ok = 1'b0;
        for (int t = 0; t < SLOTS; t++) begin
          if (is_older(SLOT_W'(t), rd_req_slot[r])) begin
            for (int i = 0; i < NOPS; i++) begin
              if (rd_req_en[r][i] && shadow_wr[t][rd_req_grp[r][i]]) read_order_ok = 1'b0;
            end
            if (rd_req_mask_en[r] && |shadow_wr[t][GROUPS_PER_REG-1:0]) read_order_ok = 1'b0;
          end
        end
        for (int i = 0; i < NOPS; i++) begin
          if (rd_req_en[r][i]) begin
            reads_per_bank[rd_req_grp[r][i][0]] = reads_per_bank[rd_req_grp[r][i][0]] + 3'd1;
          end
        end
      end
    end
  end

  a_chain_order :
  assert property (@(posedge clk_i) disable iff (rst_i) read_order_ok)
  else $error("read granted ahead of an older pending write");

  a_read_ports :
  assert property (@(posedge clk_i) disable iff (rst_i)
      reads_per_bank[0] <= 3'(RD_PORTS) && reads_per_bank[1] <= 3'(RD_PORTS))
  else $error("more than three reads granted on one bank");

  a_read_squash :
  assert property (@(posedge clk_i) disable iff (rst_i) read_squash_ok)
  else $error("read granted to a squashed slot");

  // WRITE ORDER
  logic                  write_order_ok;
  logic                  write_squash_ok;
  logic [BANKS-1:0][2:0] writes_per_bank;

  always_comb begin
    write_order_ok  = 1'b1;
    write_squash_ok = 1'b1;
    writes_per_bank = '0;
    if (rst_valid && rst_ready) begin
      writes_per_bank[rst_bank] = 3'd1;
    end
    for (int w = 0; w < NUM_WB; w++) begin
      if (wb_grant[w]) begin
        if (squash_valid && squash_mask[wb_slot[w]]) write_squash_ok = 1'b0;
        writes_per_bank[wb_grp[w][0]] = writes_per_bank[wb_grp[w][0]] + 3'd1;
        for (int t = 0; t < SLOTS; t++) begin
          if (is_older(
                  SLOT_W'(t), wb_slot[w]
              ) && (shadow_wr[t][wb_grp[w]] || shadow_rd[t][wb_grp[w]] ||
                    (shadow_mask[t] && int'(wb_grp[w]) < GROUPS_PER_REG))) begin
            write_order_ok = 1'b0;
          end
        end
      end
    end
  end

  a_write_order :
  assert property (@(posedge clk_i) disable iff (rst_i) write_order_ok)
  else $error("write granted over an older pending read or write");

  a_write_ports :
  assert property (@(posedge clk_i) disable iff (rst_i)
      writes_per_bank[0] <= 3'd1 && writes_per_bank[1] <= 3'd1)
  else $error("more than one write granted on one bank");

  a_write_squash :
  assert property (@(posedge clk_i) disable iff (rst_i) write_squash_ok)
  else $error("write granted to a squashed slot");

  // UNDO RESERVATION
  // A write is logged exactly when its slot is younger than the oldest
  // uncommitted one, and reservations never exceed the free count.
  logic [BANKS-1:0] log_expected;

  always_comb begin
    log_expected = '0;
    for (int w = 0; w < NUM_WB; w++) begin
      if (wb_grant[w] && oldest_uc_valid && age[wb_slot[w]] > age[oldest_uc_slot]) begin
        log_expected[wb_grp[w][0]] = 1'b1;
      end
    end
  end

  a_undo_log :
  assert property (@(posedge clk_i) disable iff (rst_i) undo_alloc == log_expected)
  else $error("undo reservation does not match the logged writes");

  a_undo_budget :
  assert property (@(posedge clk_i) disable iff (rst_i) 32'($countones(
      undo_alloc
  )) <= 32'(undo_free))
  else $error("undo entries reserved beyond the free count");

  // LAST UNDO ENTRY
  // Writes are served oldest first, the undo budget included. With one entry
  // free, a logged write is not granted while an older logged write of the
  // other bank, which the hazard check let through and no older write beat to
  // its port, is refused.
  logic undo_oldest_ok;

  always_comb begin
    undo_oldest_ok = 1'b1;
    for (int w = 0; w < NUM_WB; w++) begin
      for (int v = 0; v < NUM_WB; v++) begin
        logic port_taken;
        port_taken = 1'b0;
        for (int u = 0; u < NUM_WB; u++) begin
          if (wb_grant[u] && wb_grp[u][0] == wb_grp[v][0] && age[wb_slot[u]] <= age[wb_slot[v]]) begin
            port_taken = 1'b1;
          end
        end
        if (undo_free == 1 && wb_grant[w] && wr_needs_log[w] && wr_eligible[v] && wr_needs_log[v] &&
            !wb_grant[v] && wb_grp[v][0] != wb_grp[w][0] && age[wb_slot[v]] < age[wb_slot[w]] &&
            !port_taken) begin
          undo_oldest_ok = 1'b0;
        end
      end
    end
  end

  a_undo_oldest :
  assert property (@(posedge clk_i) disable iff (rst_i) undo_oldest_ok)
  else $error("last undo entry granted to a younger write");

  // OPERAND TIMING
  logic [BANKS-1:0][2:0] presented_per_bank;

  always_comb begin
    presented_per_bank = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < RD_PORTS; p++) begin
        presented_per_bank[b] = presented_per_bank[b] + 3'(vrf_rd_valid[b][p]);
      end
    end
  end

  a_rsp_only_granted :
  assert property (@(posedge clk_i) disable iff (rst_i) !$past(
      rst_i, RD_LAT
  ) && !$past(
      rst_i
  ) |-> rd_rsp_valid == $past(
      rd_grant, RD_LAT
  ))
  else $error("operand data without a grant");

  a_mask_present :
  assert property (@(posedge clk_i) disable iff (rst_i) !$past(
      rst_i
  ) |-> mask_req_valid == $past(
      rd_grant & rd_req_mask_en
  ))
  else $error("mask read not presented in the cycle after its grant");

  a_read_present :
  assert property (@(posedge clk_i) disable iff (rst_i) !$past(
      rst_i
  ) |-> presented_per_bank == $past(
      reads_per_bank
  ))
  else $error("granted reads not presented in the next cycle");

  a_write_present :
  assert property (@(posedge clk_i) disable iff (rst_i) !$past(
      rst_i
  ) |-> (vrf_wr_valid[0] == ($past(
      writes_per_bank[0]
  ) != 3'd0)) && (vrf_wr_valid[1] == ($past(
      writes_per_bank[1]
  ) != 3'd0)))
  else $error("granted write not presented in the next cycle");

  // UNIT QUEUE ORDER
  // Every older live slot of the same unit must have been handed over first,
  // and no slot is handed over twice.
  fu_e  [SLOTS-1:0] slot_fu;
  logic [SLOTS-1:0] sent;
  logic             queue_ok;

  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      slot_fu[alloc_slot] <= disp_fu;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      sent <= '0;
    end else begin
      for (int u = 0; u < NUM_FU; u++) begin
        if (fu_valid[u] && fu_ready[u]) sent[fu_slot[u]] <= 1'b1;
      end
      if (dispatch) sent[alloc_slot] <= 1'b0;
    end
  end

  always_comb begin
    queue_ok = 1'b1;
    for (int u = 0; u < NUM_FU; u++) begin
      if (fu_valid[u]) begin
        if (!live[fu_slot[u]] || slot_fu[fu_slot[u]] != fu_e'(u)) queue_ok = 1'b0;
        if (sent[fu_slot[u]]) queue_ok = 1'b0;
        if (squash_valid && squash_mask[fu_slot[u]]) queue_ok = 1'b0;
        for (int t = 0; t < SLOTS; t++) begin
          if (is_older(SLOT_W'(t), fu_slot[u]) && slot_fu[t] == fu_e'(u) && !sent[t]) begin
            queue_ok = 1'b0;
          end
        end
      end
    end
  end

  a_queue_order :
  assert property (@(posedge clk_i) disable iff (rst_i) queue_ok)
  else $error("unit queue out of program order or holding a dead slot");

  // RING POINTERS
  a_ring_bound :
  assert property (@(posedge clk_i) disable iff (rst_i) occupancy <= (SLOT_W + 1)'(SLOTS))
  else $error("window holds more than SLOTS instructions");

  a_alloc_tail :
  assert property (@(posedge clk_i) disable iff (rst_i) alloc_slot == tail_ptr[SLOT_W-1:0])
  else $error("alloc_slot differs from the tail");

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (rst_i)
      dispatch |-> occupancy < (SLOT_W + 1)'(SLOTS) && !squash_valid)
  else $error("dispatch into a full window");

  a_alloc_step :
  assert property (@(posedge clk_i) disable iff (rst_i) dispatch |=> tail_ptr == $past(
      tail_ptr
  ) + 1'b1)
  else $error("tail did not advance on dispatch");

  a_squash_tail :
  assert property (@(posedge clk_i) disable iff (rst_i)
      squash_valid && !squash_queued |=> tail_ptr == $past(
      squash_tail
  ))
  else $error("tail not set past the squashed slot");

  // A trap in the dispatch queue leaves the window as it is
  a_queued_squash_tail :
  assert property (@(posedge clk_i) disable iff (rst_i) squash_valid && squash_queued |=> $stable(
      tail_ptr
  ))
  else $error("tail moved on a squash of queued instructions");

  a_hold_tail :
  assert property (@(posedge clk_i) disable iff (rst_i) !dispatch && !squash_valid |=> $stable(
      tail_ptr
  ))
  else $error("tail moved without dispatch or squash");

  a_noslot_ready :
  assert property (@(posedge clk_i) disable iff (rst_i)
      issue_valid && issue_no_slot && !squash_valid |-> issue_ready)
  else $error("slotless instruction not accepted");

  // No instruction enters the window while commit takes a trap
  a_enter_hold :
  assert property (@(posedge clk_i) disable iff (rst_i) enter_hold |-> !dispatch)
  else $error("window entry while commit holds it");

  // INPUT RULES
  logic one_reader_per_slot;
  logic one_writer_per_slot;

  always_comb begin
    one_reader_per_slot = 1'b1;
    one_writer_per_slot = 1'b1;
    for (int a = 0; a < NUM_FU; a++) begin
      for (int b = a + 1; b < NUM_FU; b++) begin
        if (rd_req_valid[a] && rd_req_valid[b] && rd_req_slot[a] == rd_req_slot[b]) begin
          one_reader_per_slot = 1'b0;
        end
      end
    end
    for (int a = 0; a < NUM_WB; a++) begin
      for (int b = a + 1; b < NUM_WB; b++) begin
        if (wb_valid[a] && wb_valid[b] && wb_slot[a] == wb_slot[b]) one_writer_per_slot = 1'b0;
      end
    end
  end

  a_in_one_reader :
  assert property (@(posedge clk_i) disable iff (rst_i) one_reader_per_slot)
  else $error("two units request reads for one slot");

  a_in_one_writer :
  assert property (@(posedge clk_i) disable iff (rst_i) one_writer_per_slot)
  else $error("two units request writes for one slot");

  a_in_disp_slot :
  assert property (@(posedge clk_i) disable iff (rst_i) dispatch |-> disp_slot == alloc_slot)
  else $error("dispatched uop.slot differs from alloc_slot");

  for (genvar w = 0; w < NUM_WB; w++) begin : g_wb_hold
    a_in_wb_hold :
    assert property (@(posedge clk_i) disable iff (rst_i || squash_valid)
        wb_valid[w] && !wb_grant[w] |=> wb_valid[w] && $stable(
        wb_slot[w]
    ) && $stable(
        wb_grp[w]
    ))
    else $error("write-back request dropped before its grant");
  end

  // COVERAGE OF THE HAZARD PATHS
  c_chain_next_cycle :
  cover property (@(posedge clk_i) disable iff (rst_i) (|(wb_grant & wb_last)) ##1 (|rd_grant));
  c_restore_blocks_write :
  cover property (@(posedge clk_i) disable iff (rst_i) rst_valid && |(wb_valid & ~wb_grant));

endmodule

bind pv_seq pv_seq_chk u_seq_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .head_ptr(ctl.head_ptr),
    .tail_ptr(ctl.tail_ptr),
    .squash_valid(ctl.squash_valid),
    .squash_slot(ctl.squash_slot),
    .squash_mask(ctl.squash_mask),
    .enter_hold(ctl.enter_hold),
    .squash_queued(ctl.squash_queued),
    .issue_valid(disp.valid),
    .issue_ready(disp.ready),
    .issue_no_slot(disp.uop.no_slot),
    .disp_valid(enter.valid),
    .disp_ready(1'b1),
    .alloc_slot(ctl.tail_ptr[SLOT_W-1:0]),
    .disp_no_slot(1'b0),
    .disp_slot(enter.uop.slot),
    .disp_fu(enter.uop.fu),
    .disp_rd_vd(enter.uop.rd_vd),
    .disp_rs_vd(enter.uop.rs_vd),
    .disp_rs_vs1(enter.uop.rs_vs1),
    .disp_rs_vs2(enter.uop.rs_vs2),
    .disp_rs_v0(enter.uop.rs_v0),
    .fu_valid(fu_valid),
    .fu_ready(fu_ready),
    .fu_slot({
      fu_uop[5].slot, fu_uop[4].slot, fu_uop[3].slot, fu_uop[2].slot, fu_uop[1].slot, fu_uop[0].slot
    }),
    .rd_req_valid(rd_req_valid),
    .rd_req_slot(rd_req_slot),
    .rd_req_en(rd_req_en),
    .rd_req_grp(rd_req_grp),
    .rd_req_last(rd_req_last),
    .rd_req_mask_en(rd_req_mask_en),
    .rd_grant(rd_grant),
    .rd_rsp_valid(rd_rsp_valid),
    .mask_req_valid(mask.req_valid),
    .vrf_rd_valid(vrf_rd.req_valid),
    .wb_valid(wb_valid),
    .wb_slot(wb_slot),
    .wb_grp(wb_grp),
    .wb_last(wb_last),
    .wb_grant(wb_grant),
    .cpl_valid(cpl_valid),
    .cpl_slot(cpl_slot),
    .rst_valid(undo.rst_valid),
    .rst_ready(undo.rst_ready),
    .rst_bank(undo.rst_grp[0]),
    .vrf_wr_valid(vrf_wr.valid),
    .oldest_uc_slot(ctl.oldest_uc_slot),
    .oldest_uc_valid(ctl.oldest_uc_valid),
    .undo_alloc(undo.alloc),
    .undo_free(undo.free_count),
    .wr_eligible(u_wr.eligible),
    .wr_needs_log(u_wr.needs_log)
);
