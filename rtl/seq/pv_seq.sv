// Sequencer and scoreboard of the eight-slot in-flight window.
module pv_seq
  import pv_pkg::*;
(
    input logic              clk_i,
    input logic              rst_i,
          pv_dispatch_if.seq disp,
          pv_enter_if.seq    enter,
          pv_mdisp_if.seq    mdisp,
          pv_ctl_if.seq      ctl,
          pv_fu_if.seq       fu_alu,
          pv_fu_if.seq       fu_mul,
          pv_fu_if.seq       fu_fpu,
          pv_fu_if.seq       fu_perm,
          pv_opreq_if.seq    op_alu,
          pv_opreq_if.seq    op_mul,
          pv_opreq_if.seq    op_fpu,
          pv_opreq_if.seq    op_perm,
          pv_opreq_if.seq    op_ld,
          pv_opreq_if.seq    op_st,
          pv_wb_if.seq       wb_alu,
          pv_wb_if.seq       wb_mul,
          pv_wb_if.seq       wb_fpu,
          pv_wb_if.seq       wb_perm,
          pv_wb_if.seq       wb_ld,
          pv_cpl_if.sink     cpl_alu,
          pv_cpl_if.sink     cpl_mul,
          pv_cpl_if.sink     cpl_fpu,
          pv_cpl_if.sink     cpl_perm,
          pv_cpl_if.sink     cpl_ld,
          pv_cpl_if.sink     cpl_st,
          pv_vrf_rd_if.seq   vrf_rd,
          pv_vrf_wr_if.seq   vrf_wr,
          pv_mask_if.seq     mask,
          pv_undo_if.seq     undo
);

  localparam int NOPS = 3;
  localparam int NUM_WB = 5;  // every unit but the store unit writes back
  localparam int GPR_SHIFT = $clog2(GROUPS_PER_REG);

  // FLATTENED UNIT PORTS
  logic [NUM_FU-1:0]                        fu_valid;
  logic [NUM_FU-1:0]                        fu_ready;
  uop_t [NUM_FU-1:0]                        fu_uop;

  logic [NUM_FU-1:0]                        rd_req_valid;
  logic [NUM_FU-1:0][SLOT_W-1:0]            rd_req_slot;
  logic [NUM_FU-1:0][  NOPS-1:0]            rd_req_en;
  logic [NUM_FU-1:0][  NOPS-1:0][GRP_W-1:0] rd_req_grp;
  logic [NUM_FU-1:0][  NOPS-1:0]            rd_req_last;
  logic [NUM_FU-1:0]                        rd_req_mask_en;
  logic [NUM_FU-1:0][ELEM_W-1:0]            rd_req_mask_elem;
  logic [NUM_FU-1:0]                        rd_grant;
  logic [NUM_FU-1:0]                        rd_rsp_valid;
  logic [NUM_FU-1:0][  NOPS-1:0][ DLEN-1:0] rd_rsp_data;
  logic [NUM_FU-1:0][  NOPS-1:0][LANES-1:0] rd_rsp_poison;
  logic [NUM_FU-1:0][MASK_W-1:0]            rd_rsp_mask;
  logic [NUM_FU-1:0]                        rd_rsp_mask_poison;

  logic [NUM_WB-1:0]                        wb_valid;
  logic [NUM_WB-1:0]                        wb_grant;
  logic [NUM_WB-1:0][SLOT_W-1:0]            wb_slot;
  logic [NUM_WB-1:0][ GRP_W-1:0]            wb_grp;
  logic [NUM_WB-1:0][  DLEN-1:0]            wb_data;
  logic [NUM_WB-1:0][DLEN_B-1:0]            wb_be;
  logic [NUM_WB-1:0][ LANES-1:0]            wb_poison;
  logic [NUM_WB-1:0]                        wb_last;

  logic [NUM_FU-1:0]                        cpl_valid;
  logic [NUM_FU-1:0][SLOT_W-1:0]            cpl_slot;

  `define PV_SEQ_FU(IDX, FU) \
  assign FU.valid = fu_valid[IDX]; \
  assign FU.uop = fu_uop[IDX]; \
  assign fu_ready[IDX] = FU.ready;

  `define PV_SEQ_OP(IDX, OP) \
  assign rd_req_valid[IDX] = OP.req_valid; \
  assign rd_req_slot[IDX] = OP.req_slot; \
  assign rd_req_en[IDX] = OP.req_en; \
  assign rd_req_grp[IDX] = OP.req_grp; \
  assign rd_req_last[IDX] = OP.req_last; \
  assign rd_req_mask_en[IDX] = OP.req_mask_en; \
  assign rd_req_mask_elem[IDX] = OP.req_mask_elem; \
  assign OP.req_grant = rd_grant[IDX]; \
  assign OP.rsp_valid = rd_rsp_valid[IDX]; \
  assign OP.rsp_data = rd_rsp_data[IDX]; \
  assign OP.rsp_poison = rd_rsp_poison[IDX]; \
  assign OP.rsp_mask = rd_rsp_mask[IDX]; \
  assign OP.rsp_mask_poison = rd_rsp_mask_poison[IDX];

  `define PV_SEQ_WB(IDX, WB) \
  assign wb_valid[IDX] = WB.valid; \
  assign wb_slot[IDX] = WB.slot; \
  assign wb_grp[IDX] = WB.grp; \
  assign wb_data[IDX] = WB.data; \
  assign wb_be[IDX] = WB.be; \
  assign wb_poison[IDX] = WB.poison; \
  assign wb_last[IDX] = WB.last; \
  assign WB.grant = wb_grant[IDX];

  `define PV_SEQ_CPL(IDX, CPL) \
  assign cpl_valid[IDX] = CPL.valid; \
  assign cpl_slot[IDX] = CPL.cpl.slot;

  `PV_SEQ_FU(FU_ALU, fu_alu)
  `PV_SEQ_FU(FU_MUL, fu_mul)
  `PV_SEQ_FU(FU_FPU, fu_fpu)
  `PV_SEQ_FU(FU_PERM, fu_perm)

  // Loads and stores reach the load-store unit from the dispatch queue, so
  // their window queues stay empty.
  assign fu_ready[FU_LD] = 1'b0;
  assign fu_ready[FU_ST] = 1'b0;

  logic unused_mem_queues;
  assign unused_mem_queues = ^{fu_valid[FU_ST:FU_LD], fu_uop[FU_ST:FU_LD]};

  `PV_SEQ_OP(FU_ALU, op_alu)
  `PV_SEQ_OP(FU_MUL, op_mul)
  `PV_SEQ_OP(FU_FPU, op_fpu)
  `PV_SEQ_OP(FU_PERM, op_perm)
  `PV_SEQ_OP(FU_LD, op_ld)
  `PV_SEQ_OP(FU_ST, op_st)

  `PV_SEQ_WB(FU_ALU, wb_alu)
  `PV_SEQ_WB(FU_MUL, wb_mul)
  `PV_SEQ_WB(FU_FPU, wb_fpu)
  `PV_SEQ_WB(FU_PERM, wb_perm)
  `PV_SEQ_WB(FU_LD, wb_ld)

  `PV_SEQ_CPL(FU_ALU, cpl_alu)
  `PV_SEQ_CPL(FU_MUL, cpl_mul)
  `PV_SEQ_CPL(FU_FPU, cpl_fpu)
  `PV_SEQ_CPL(FU_PERM, cpl_perm)
  `PV_SEQ_CPL(FU_LD, cpl_ld)
  `PV_SEQ_CPL(FU_ST, cpl_st)

  `undef PV_SEQ_FU
  `undef PV_SEQ_OP
  `undef PV_SEQ_WB
  `undef PV_SEQ_CPL

  // WINDOW AGE
  // The ages and the age order come from registers of the commit unit, so the
  // arbiters do not decode the head pointer. They are shared by the queues and
  // both arbiters.
  logic [ SLOT_W:0]             tail_q;
  logic [ SLOT_W:0]             used_count;
  logic                         window_full;
  logic [SLOTS-1:0][SLOT_W-1:0] age;
  logic [SLOTS-1:0][ SLOTS-1:0] older;  // older[s][t]: slot t is older than slot s
  logic [SLOTS-1:0]             kill;  // squashed this cycle

  assign used_count  = tail_q - ctl.head_ptr;
  assign window_full = used_count[SLOT_W];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      age[s]  = ctl.head_age[s];
      kill[s] = ctl.squash_valid && ctl.squash_mask[s];
    end
    older = ctl.older;
  end

  // DISPATCH QUEUE
  // Entries hold consecutive memory ids from the window tail on, so an entry
  // takes exactly the slot named by the low bits of its id.
  localparam int DQ_CNT_W = $clog2(DQ_DEPTH + 1);

  uop_t [DQ_DEPTH-1:0] dq_uop;
  logic [DQ_CNT_W-1:0] dq_count;
  logic [MID_W-1:0] dq_tail_ptr;
  logic dq_full;
  logic dq_push;
  logic disp_mem;
  logic [$clog2(DQ_DEPTH)-1:0] dq_wr_idx;
  logic [$clog2(DQ_DEPTH)-1:0] dq_rd_idx;
  uop_t head_uop;

  assign dq_full = dq_count == DQ_CNT_W'(DQ_DEPTH);
  assign dq_tail_ptr = tail_q + MID_W'(dq_count);
  assign dq_wr_idx = dq_tail_ptr[SLOT_W-1:0];
  assign dq_rd_idx = tail_q[SLOT_W-1:0];
  assign disp_mem = disp.uop.fu == FU_LD || disp.uop.fu == FU_ST;

  assign disp.alloc_slot = dq_tail_ptr[SLOT_W-1:0];
  assign disp.alloc_mid = dq_tail_ptr;
  assign disp.ready = !rst_i && !ctl.squash_valid &&
      (disp.uop.no_slot || (!dq_full && (!disp_mem || mdisp.ready)));
  assign dq_push = disp.valid && disp.ready && !disp.uop.no_slot;

  // Memory instructions start their address generation here
  assign mdisp.valid = disp.valid && !rst_i && !ctl.squash_valid && !disp.uop.no_slot &&
      disp_mem && !dq_full;
  assign mdisp.uop = disp.uop;
  assign mdisp.mid = dq_tail_ptr;

  always_ff @(posedge clk_i) begin
    if (dq_push) begin
      dq_uop[dq_wr_idx] <= disp.uop;
    end
  end

  // WINDOW ENTRY
  logic            dispatch;
  logic [SLOT_W:0] squash_tail;

  assign head_uop = dq_uop[dq_rd_idx];
  assign dispatch = dq_count != '0 && !window_full && !ctl.squash_valid && !ctl.enter_hold &&
      !rst_i;

  assign enter.valid = dispatch;
  assign enter.uop = head_uop;
  assign enter.mid = tail_q;

  // The trapping slot stays allocated until commit frees it.
  assign squash_tail = ctl.head_ptr + (SLOT_W + 1)'(age[ctl.squash_slot]) + 1'b1;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      tail_q   <= '0;
      dq_count <= '0;
    end else if (ctl.squash_valid && ctl.squash_queued) begin
      dq_count <= ctl.squash_dq_keep;
    end else if (ctl.squash_valid) begin
      tail_q   <= squash_tail;
      dq_count <= '0;
    end else begin
      tail_q   <= tail_q + (SLOT_W + 1)'(dispatch);
      dq_count <= dq_count + DQ_CNT_W'(dq_push) - DQ_CNT_W'(dispatch);
    end
  end

  assign ctl.tail_ptr = tail_q;

  // INSTRUCTION STORE
  // A unit queue is a bit per slot. Dispatch is in program order, so the
  // oldest marked slot is the queue head and a squash simply clears bits.
  uop_t [ SLOTS-1:0]            uop_q;
  logic [NUM_FU-1:0][SLOTS-1:0] queued_q;
  logic [NUM_FU-1:0][SLOTS-1:0] queue_head;
  logic [NUM_FU-1:0][SLOTS-1:0] queue_pop;

  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      uop_q[tail_q[SLOT_W-1:0]] <= head_uop;
    end
  end

  always_comb begin
    for (int u = 0; u < NUM_FU; u++) begin
      for (int s = 0; s < SLOTS; s++) begin
        queue_head[u][s] = queued_q[u][s] && !(|(queued_q[u] & older[s]));
      end
    end
  end

  always_comb begin
    for (int u = 0; u < NUM_FU; u++) begin
      fu_valid[u] = 1'b0;
      fu_uop[u]   = uop_q[0];
      for (int s = 0; s < SLOTS; s++) begin
        if (queue_head[u][s]) begin
          fu_valid[u]    = !kill[s];
          fu_uop[u]      = uop_q[s];
          fu_uop[u].slot = SLOT_W'(s);
        end
      end
      queue_pop[u] = queue_head[u] & {SLOTS{fu_valid[u] && fu_ready[u]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      queued_q <= '0;
    end else begin
      for (int u = 0; u < NUM_FU; u++) begin
        queued_q[u] <= queued_q[u] & ~queue_pop[u] & ~kill;
        if (dispatch && head_uop.fu == fu_e'(u) && fu_e'(u) != FU_LD && fu_e'(u) != FU_ST) begin
          queued_q[u][tail_q[SLOT_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  // PENDING MASKS
  // A register range of nregs registers covers nregs * GROUPS_PER_REG groups.
  // Mask reads carry no last flag, so the slot's v0 read through the mask port
  // is kept in its own bit until completion. Otherwise the last read of v0 as
  // an ordinary source would release v0 while mask reads are still to come.
  function automatic logic [NUM_GROUPS-1:0] range_groups(input vreg_range_t range);
    logic [          31:0] regs;
    logic [NUM_GROUPS-1:0] groups;
    for (int r = 0; r < 32; r++) begin
      logic [4:0] offset;
      offset  = 5'(r) - range.base;
      regs[r] = range.en && (5'(r) >= range.base) && (offset < {1'b0, range.nregs});
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      groups[g] = regs[g>>GPR_SHIFT];
    end
    return groups;
  endfunction

  logic [     SLOTS-1:0][NUM_GROUPS-1:0] pend_wr_q;
  logic [     SLOTS-1:0][NUM_GROUPS-1:0] pend_rd_q;
  logic [     SLOTS-1:0]                 pend_mask_q;  // v0 read through the mask port
  logic [     SLOTS-1:0][NUM_GROUPS-1:0] rd_last_clr;
  logic [     SLOTS-1:0][NUM_GROUPS-1:0] wr_last_clr;
  logic [NUM_GROUPS-1:0]                 disp_wr_set;
  logic [NUM_GROUPS-1:0]                 disp_rd_set;
  logic [NUM_GROUPS-1:0]                 v0_groups;
  logic [     SLOTS-1:0]                 slot_done;

  assign v0_groups = NUM_GROUPS'((1 << GROUPS_PER_REG) - 1);
  assign disp_wr_set = range_groups(head_uop.rd_vd);
  assign disp_rd_set = range_groups(
      head_uop.rs_vd
  ) | range_groups(
      head_uop.rs_vs1
  ) | range_groups(
      head_uop.rs_vs2
  ) | (head_uop.rs_v0 ? v0_groups : '0);

  always_comb begin
    slot_done = kill;
    for (int u = 0; u < NUM_FU; u++) begin
      if (cpl_valid[u]) begin
        slot_done[cpl_slot[u]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pend_wr_q   <= '0;
      pend_rd_q   <= '0;
      pend_mask_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (dispatch && tail_q[SLOT_W-1:0] == SLOT_W'(s)) begin
          pend_wr_q[s]   <= disp_wr_set;
          pend_rd_q[s]   <= disp_rd_set;
          pend_mask_q[s] <= head_uop.rs_v0;
        end else if (slot_done[s]) begin
          pend_wr_q[s]   <= '0;
          pend_rd_q[s]   <= '0;
          pend_mask_q[s] <= 1'b0;
        end else begin
          pend_wr_q[s] <= pend_wr_q[s] & ~wr_last_clr[s];
          pend_rd_q[s] <= pend_rd_q[s] & ~rd_last_clr[s];
        end
      end
    end
  end

  // OPERAND READS
  pv_seq_rd u_rd (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .head_i           (ctl.head_ptr[SLOT_W-1:0]),
      .age_i            (age),
      .older_i          (older),
      .kill_i           (kill),
      .pend_wr_i        (pend_wr_q),
      .req_valid_i      (rd_req_valid),
      .req_slot_i       (rd_req_slot),
      .req_en_i         (rd_req_en),
      .req_grp_i        (rd_req_grp),
      .req_last_i       (rd_req_last),
      .req_mask_en_i    (rd_req_mask_en),
      .req_mask_elem_i  (rd_req_mask_elem),
      .grant_o          (rd_grant),
      .last_clr_o       (rd_last_clr),
      .rsp_valid_o      (rd_rsp_valid),
      .rsp_data_o       (rd_rsp_data),
      .rsp_poison_o     (rd_rsp_poison),
      .rsp_mask_o       (rd_rsp_mask),
      .rsp_mask_poison_o(rd_rsp_mask_poison),
      .vrf_req_valid_o  (vrf_rd.req_valid),
      .vrf_req_row_o    (vrf_rd.req_row),
      .vrf_rsp_data_i   (vrf_rd.rsp_data),
      .vrf_rsp_poison_i (vrf_rd.rsp_poison),
      .mask_req_valid_o (mask.req_valid),
      .mask_req_elem_o  (mask.req_elem),
      .mask_rsp_mask_i  (mask.rsp_mask),
      .mask_rsp_poison_i(mask.rsp_poison)
  );

  // WRITE-BACK
  pv_seq_wr u_wr (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .head_i           (ctl.head_ptr[SLOT_W-1:0]),
      .age_i            (age),
      .older_i          (older),
      .kill_i           (kill),
      .pend_wr_i        (pend_wr_q),
      .pend_rd_i        (pend_rd_q),
      .pend_mask_i      (pend_mask_q),
      .oldest_uc_valid_i(ctl.oldest_uc_valid),
      .oldest_uc_slot_i (ctl.oldest_uc_slot),
      .undo_free_i      (undo.free_count),
      .undo_alloc_o     (undo.alloc),
      .rst_valid_i      (undo.rst_valid),
      .rst_ready_o      (undo.rst_ready),
      .rst_grp_i        (undo.rst_grp),
      .rst_cw_i         (undo.rst_cw),
      .req_valid_i      (wb_valid),
      .req_slot_i       (wb_slot),
      .req_grp_i        (wb_grp),
      .req_data_i       (wb_data),
      .req_be_i         (wb_be),
      .req_poison_i     (wb_poison),
      .req_last_i       (wb_last),
      .grant_o          (wb_grant),
      .last_clr_o       (wr_last_clr),
      .vrf_valid_o      (vrf_wr.valid),
      .vrf_row_o        (vrf_wr.row),
      .vrf_data_o       (vrf_wr.data),
      .vrf_be_o         (vrf_wr.be),
      .vrf_poison_o     (vrf_wr.poison),
      .vrf_raw_o        (vrf_wr.raw),
      .vrf_raw_cw_o     (vrf_wr.raw_cw),
      .vrf_log_o        (vrf_wr.log),
      .vrf_slot_o       (vrf_wr.slot)
  );

endmodule
