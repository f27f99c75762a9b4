// Load-store unit: in-order address pipeline for vector loads and stores.
module pv_lsu
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    pv_mdisp_if.lsu  mdisp,
    pv_opreq_if.fu   op_ld,
    pv_opreq_if.fu   op_st,
    pv_wb_if.fu      wb_ld,
    pv_cpl_if.fu     cpl_ld,
    pv_cpl_if.fu     cpl_st,
    pv_ctl_if.unit   ctl,
    pv_memctl_if.lsu mctl,
    pv_xlate_if.lsu  xl,
    pv_mem_if.lsu    mem,
    pv_sdrain_if.lsu sdrain,
    pv_err_if.src    err
);

  localparam int EQ_DEPTH = MIDS;  // every memory instruction in the window and dispatch queue
  localparam int TQ_DEPTH = 8;
  localparam int WQ_DEPTH = 16;
  localparam int LDQ_DEPTH = 24;  // 16 bursts in flight plus end tokens

  // ================================================================
  // DECLARATIONS
  // ================================================================

  // Memory ids
  logic [MIDS-1:0] mid_live;  // holds a window slot
  logic [MIDS-1:0] mid_dead;  // squashed this cycle
  logic [MIDS-1:0] mid_committed;  // holds a committed slot
  logic [MID_W-1:0] stop_mid;
  logic [MID_W-1:0] uc_mid;

  // Entry queue
  lsu_entry_t eq_in;
  lsu_entry_t nu;
  logic eq_full;
  logic eq_empty;
  logic eq_dead;
  logic eq_pop;
  logic accept;
  logic [MID_W-1:0] unused_eq_mid;
  logic [$clog2(EQ_DEPTH+1)-1:0] unused_eq_count;

  // Per-instruction context
  logic [MIDS-1:0][VA_W-1:0] ctx_base;
  logic [MIDS-1:0][VA_W-1:0] ctx_stride;
  logic [MIDS-1:0][VL_W-1:0] st_front;
  logic [MIDS-1:0] st_final;

  // Mask reads
  logic m_req;
  logic m_store;
  logic [MID_W-1:0] m_mid;
  logic [ELEM_W-1:0] m_elem;
  logic m_grant;
  logic m_rsp;
  logic [MASK_W-1:0] m_rsp_bits;
  logic m_rsp_poison;
  logic [MCHUNK_W-1:0] m_rsp_idx;

  // Index fetch
  logic nu_indexed;
  logic ix_start;
  logic ix_run;
  logic ix_busy;
  logic ix_req;
  logic [GRP_W-1:0] ix_grp;
  logic ix_grant;
  logic ix_rsp;
  logic [DLEN-1:0] ix_rsp_data;
  logic [LANES-1:0] ix_rsp_poison;
  logic ix_valid;
  logic [VA_W-1:0] ix_va;
  logic ix_poison;
  logic ix_pop;

  // Translation queue
  logic emit_fire;
  lsu_desc_t emit_desc;
  logic tq_full;
  logic tq_empty;
  logic tq_pop;
  lsu_desc_t tq_head;
  logic [MID_W-1:0] unused_tq_mid;
  logic tq_dead;
  logic [$clog2(TQ_DEPTH+1)-1:0] unused_tq_count;

  // Issue stage
  logic s3_valid;
  logic fault_valid;
  logic [MID_W-1:0] fault_mid;
  lsu_desc_t s3_walk;

  // Walker queues
  logic ldq_push;
  logic ldq_full;
  logic ldq_empty;
  logic ldq_dead;
  logic ldq_pop;
  lsu_desc_t ldq_head;
  logic ldq_pop_two;
  logic ldq_second_valid;
  logic ldq_second_dead;
  lsu_desc_t ldq_second;
  logic [$clog2(LDQ_DEPTH+1)-1:0] unused_ldq_count;
  logic stq_push;
  logic stq_full;
  logic stq_empty;
  logic stq_dead;
  logic stq_pop;
  lsu_desc_t stq_head;
  logic [MID_W-1:0] unused_stq_mid;
  logic [$clog2(WQ_DEPTH+1)-1:0] unused_stq_count;
  logic rgq_full;
  logic rgq_empty;
  logic rgq_dead;
  logic rgq_pop;
  lsu_grange_t rgq_in;
  lsu_grange_t rgq_head;
  logic [MID_W-1:0] unused_rgq_mid;
  logic [$clog2(WQ_DEPTH+1)-1:0] unused_rgq_count;

  // Store data reads
  logic sr_valid;
  logic sr_fill;
  logic [MID_W-1:0] sr_mid;
  logic [GRP_W-1:0] sr_grp;
  logic [LGRP_W-1:0] sr_lgrp;
  logic sr_take;
  logic sr_rsp;
  logic sr_rsp_fill;
  logic sr_rsp_alive;
  logic [MID_W-1:0] sr_rsp_mid;
  logic [LGRP_W-1:0] sr_rsp_lgrp;
  logic [DLEN-1:0] sr_rsp_data;
  logic [LANES-1:0] sr_rsp_poison;

  // Segment accesses
  logic disp_fire;
  logic disp_seg;
  logic disp_ff;
  logic [3:0] disp_fields;
  logic [3:0] disp_nregs;
  logic [1:0] disp_flog;
  logic [1:0] disp_eew;
  logic pk_valid;
  logic [MID_W-1:0] pk_mid;
  logic [GRP_W-1:0] pk_grp;
  logic [LGRP_W-1:0] pk_lgrp;
  logic pk_grant;
  logic pk_rsp_valid;
  logic pk_rsp_alive;
  logic [MID_W-1:0] pk_rsp_mid;
  logic [LGRP_W-1:0] pk_rsp_lgrp;
  logic [DLEN-1:0] pk_rsp_data;
  logic [LANES-1:0] pk_rsp_poison;
  pv_wb_if wb_ld_fields ();
  pv_cpl_if cpl_ld_fields ();
  pv_cpl_if cpl_st_fields ();

  // Queued access status
  logic [MIDS-1:0] ld_stop_cut;  // a stop may end it at any element
  logic [MIDS-1:0] ld_stop_floor;  // a stop may cut into what it issued
  logic [MIDS-1:0][3:0] ld_fields;
  logic cut_valid;  // end record of a fault or stop
  logic [MIDS-1:0] rd_err_held;  // first read error known
  lsu_desc_t cut_desc;
  lsu_desc_t status_desc;

  // Logs
  logic sp_err_valid;
  err_rec_t sp_err_rec;
  logic sp_err_ready;
  logic mp_valid;
  err_rec_t mp_rec;


  // ================================================================
  // INSTRUCTION SELECT
  // ================================================================

  assign mid_live = mid_window(ctl.head_ptr, ctl.tail_ptr);
  assign mid_dead = ctl.squash_valid ? ctl.squash_mids : '0;
  assign stop_mid = ctl.stop_mid;
  assign uc_mid   = slot_mid(ctl.oldest_uc_slot, ctl.head_ptr);

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      mid_committed[m] = mid_live[m] && ctl.committed[m%SLOTS];
    end
  end

  // ENTRY QUEUE
  // Every memory instruction is entered at dispatch, in program order, and
  // the address pipeline takes it from here while it waits for its slot.
  always_comb begin
    eq_in         = '0;
    eq_in.mid     = mdisp.mid;
    eq_in.tag     = mdisp.uop.tag;
    eq_in.store   = mdisp.uop.fu == FU_ST;
    eq_in.mop     = mdisp.uop.mop;
    eq_in.umop    = mdisp.uop.umop;
    eq_in.vm      = mdisp.uop.vm;
    eq_in.vd      = mdisp.uop.vd;
    eq_in.nf      = mdisp.uop.nf;
    eq_in.eew     = mdisp.uop.eew;
    eq_in.ieew    = mdisp.uop.eew[1:0];
    eq_in.vs2     = mdisp.uop.vs2;
    eq_in.vl      = mdisp.uop.vl;
    eq_in.vstart  = mdisp.uop.vstart;
    eq_in.rs1_val = mdisp.uop.rs1_val;
    eq_in.rs2_val = mdisp.uop.rs2_val;
    if (mdisp.uop.mop == MOP_INDEX_UO || mdisp.uop.mop == MOP_INDEX_O) begin
      eq_in.eew = mdisp.uop.vtype.vsew;
    end
  end

  assign mdisp.ready = !eq_full && !ctl.squash_valid && !rst_i;

  pv_lsu_qfifo #(
      .WIDTH($bits(lsu_entry_t)),
      .DEPTH(EQ_DEPTH)
  ) u_eq (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (mid_dead),
      .push_i        (mdisp.valid && mdisp.ready),
      .push_mid_i    (mdisp.mid),
      .push_data_i   (eq_in),
      .full_o        (eq_full),
      .pop_i         (eq_pop),
      .head_data_o   (nu),
      .head_mid_o    (unused_eq_mid),
      .head_dead_o   (eq_dead),
      .empty_o       (eq_empty),
      .count_o       (unused_eq_count)
  );

  // ================================================================
  // ADDRESS GENERATION
  // ================================================================

  pv_lsu_agen u_agen (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .squash_valid_i   (ctl.squash_valid),
      .squash_mask_i    (mid_dead),
      .live_i           (mid_live),
      .stop_valid_i     (ctl.stop_valid),
      .stop_mid_i       (stop_mid),
      .entry_valid_i    (!eq_empty),
      .entry_dead_i     (eq_dead),
      .entry_i          (nu),
      .entry_pop_o      (eq_pop),
      .accept_o         (accept),
      .mask_req_o       (m_req),
      .mask_store_o     (m_store),
      .mask_mid_o       (m_mid),
      .mask_elem_o      (m_elem),
      .mask_grant_i     (m_grant),
      .mask_rsp_valid_i (m_rsp),
      .mask_rsp_idx_i   (m_rsp_idx),
      .mask_rsp_bits_i  (m_rsp_bits),
      .mask_rsp_poison_i(m_rsp_poison),
      .ix_run_o         (ix_run),
      .ix_busy_i        (ix_busy),
      .ix_valid_i       (ix_valid),
      .ix_va_i          (ix_va),
      .ix_poison_i      (ix_poison),
      .ix_pop_o         (ix_pop),
      .fault_valid_i    (fault_valid),
      .fault_mid_i      (fault_mid),
      .rd_err_i         (rd_err_held),
      .xl_req_valid_o   (xl.req_valid),
      .xl_req_ready_i   (xl.req_ready),
      .xl_req_vaddr_o   (xl.req_vaddr),
      .xl_req_bytes_o   (xl.req_bytes),
      .xl_req_store_o   (xl.req_store),
      .xl_req_slot_o    (xl.req_slot),
      .tq_full_i        (tq_full),
      .emit_fire_o      (emit_fire),
      .emit_desc_o      (emit_desc),
      .ctx_base_o       (ctx_base),
      .ctx_stride_o     (ctx_stride),
      .mp_valid_o       (mp_valid),
      .mp_rec_o         (mp_rec),
      .mp_ready_i       (err.ready && !sp_err_valid)
  );

  // INDEX FETCH
  assign nu_indexed = nu.mop == MOP_INDEX_UO || nu.mop == MOP_INDEX_O;
  assign ix_start   = accept && nu_indexed;

  pv_lsu_index u_index (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .start_i     (ix_start),
      .vs2_i       (nu.vs2),
      .ieew_i      (nu.ieew),
      .eew_i       (nu.eew[1:0]),
      .nf_i        (nu.nf),
      .vstart_i    (VL_W'(nu.vstart)),
      .evl_i       (nu.vl),
      .base_i      (nu.rs1_val),
      .run_i       (ix_run),
      .busy_o      (ix_busy),
      .req_o       (ix_req),
      .req_grp_o   (ix_grp),
      .grant_i     (ix_grant),
      .rsp_valid_i (ix_rsp),
      .rsp_data_i  (ix_rsp_data),
      .rsp_poison_i(ix_rsp_poison),
      .va_valid_o  (ix_valid),
      .va_o        (ix_va),
      .poison_o    (ix_poison),
      .pop_i       (ix_pop)
  );

  // OPERAND REQUESTS
  pv_lsu_opreq u_opreq (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .squash_valid_i  (ctl.squash_valid),
      .squash_mask_i   (mid_dead),
      .accept_i        (accept),
      .accept_mid_i    (nu.mid),
      .accept_store_i  (nu.store),
      .accept_indexed_i(nu_indexed),
      .m_req_i         (m_req),
      .m_store_i       (m_store),
      .m_mid_i         (m_mid),
      .m_elem_i        (m_elem),
      .m_take_o        (m_grant),
      .m_rsp_o         (m_rsp),
      .m_rsp_idx_o     (m_rsp_idx),
      .m_rsp_bits_o    (m_rsp_bits),
      .m_rsp_poison_o  (m_rsp_poison),
      .ix_req_i        (ix_req),
      .ix_grp_i        (ix_grp),
      .ix_take_o       (ix_grant),
      .ix_rsp_o        (ix_rsp),
      .ix_rsp_data_o   (ix_rsp_data),
      .ix_rsp_poison_o (ix_rsp_poison),
      .sr_valid_i      (sr_valid),
      .sr_fill_i       (sr_fill),
      .sr_mid_i        (sr_mid),
      .sr_grp_i        (sr_grp),
      .sr_lgrp_i       (sr_lgrp),
      .sr_take_o       (sr_take),
      .sr_rsp_o        (sr_rsp),
      .sr_rsp_fill_o   (sr_rsp_fill),
      .sr_rsp_alive_o  (sr_rsp_alive),
      .sr_rsp_mid_o    (sr_rsp_mid),
      .sr_rsp_lgrp_o   (sr_rsp_lgrp),
      .sr_rsp_data_o   (sr_rsp_data),
      .sr_rsp_poison_o (sr_rsp_poison),
      .op_ld           (op_ld),
      .op_st           (op_st)
  );

  assign err.valid = sp_err_valid || mp_valid;
  assign err.rec = sp_err_valid ? sp_err_rec : mp_rec;
  assign sp_err_ready = err.ready;

  // ================================================================
  // TRANSLATION QUEUE
  // ================================================================

  pv_lsu_qfifo #(
      .WIDTH($bits(lsu_desc_t)),
      .DEPTH(TQ_DEPTH)
  ) u_tq (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (mid_dead),
      .push_i        (emit_fire),
      .push_mid_i    (emit_desc.mid),
      .push_data_i   (emit_desc),
      .full_o        (tq_full),
      .pop_i         (tq_pop),
      .head_data_o   (tq_head),
      .head_mid_o    (unused_tq_mid),
      .head_dead_o   (tq_dead),
      .empty_o       (tq_empty),
      .count_o       (unused_tq_count)
  );

  // ================================================================
  // ISSUE STAGE
  // ================================================================

  pv_lsu_issue u_issue (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .squash_mask_i  (mid_dead),
      .stop_valid_i   (ctl.stop_valid),
      .stop_mid_i     (stop_mid),
      .stop_cut_i     (ld_stop_cut),
      .stop_floor_i   (ld_stop_floor),
      .fields_i       (ld_fields),
      .tq_valid_i     (!tq_empty),
      .tq_dead_i      (tq_dead),
      .tq_head_i      (tq_head),
      .tq_pop_o       (tq_pop),
      .xl_rsp_valid_i (xl.rsp_valid),
      .xl_rsp_ready_o (xl.rsp_ready),
      .xl_rsp_paddr_i (xl.rsp_paddr),
      .xl_rsp_fault_i (xl.rsp_fault),
      .fault_valid_o  (fault_valid),
      .fault_mid_o    (fault_mid),
      .rd_err_i       (rd_err_held),
      .cut_valid_o    (cut_valid),
      .cut_desc_o     (cut_desc),
      .rd_valid_o     (mem.rd_valid),
      .rd_ready_i     (mem.rd_ready),
      .rd_addr_o      (mem.rd_addr),
      .rd_beats_o     (mem.rd_beats),
      .rd_mid_o       (mem.rd_mid),
      .rd_elem_o      (mem.rd_elem),
      .rd_elem_va_o   (mem.rd_elem_va),
      .sa_valid_o     (mem.sa_valid),
      .sa_ready_i     (mem.sa_ready),
      .sa_addr_o      (mem.sa_addr),
      .sa_beats_o     (mem.sa_beats),
      .sa_mid_o       (mem.sa_mid),
      .sa_tag_o       (mem.sa_tag),
      .sa_vaddr_o     (mem.sa_vaddr),
      .ldq_full_i     (ldq_full),
      .stq_full_i     (stq_full),
      .rgq_full_i     (rgq_full),
      .ldq_push_o     (ldq_push),
      .stq_push_o     (stq_push),
      .s3_valid_o     (s3_valid),
      .walk_desc_o    (s3_walk),
      .range_o        (rgq_in),
      .drain_req_i    (sdrain.req),
      .drain_mem_req_o(sdrain.mem_req),
      .drain_done_o   (sdrain.lsu_done)
  );

  // STORE PROGRESS AND QUEUED ACCESSES
  // Early end record
  assign status_desc = cut_valid ? cut_desc : s3_walk;

  pv_lsu_status u_status (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .squash_valid_i (ctl.squash_valid),
      .dead_i         (mid_dead),
      .live_i         (mid_live),
      .head_ptr_i     (ctl.head_ptr),
      .uc_valid_i     (ctl.oldest_uc_valid),
      .uc_slot_i      (ctl.oldest_uc_slot),
      .uc_mid_i       (uc_mid),
      .disp_valid_i   (mdisp.valid && mdisp.ready),
      .disp_mid_i     (mdisp.mid),
      .accept_i       (accept),
      .entry_i        (nu),
      .st_push_i      (stq_push || (cut_valid && cut_desc.store)),
      .ld_push_i      (ldq_push || (cut_valid && !cut_desc.store)),
      .walk_i         (status_desc),
      .ctx_base_i     (ctx_base),
      .rd_err_valid_i (mctl.rd_err_valid),
      .rd_err_mid_i   (mctl.rd_err_mid),
      .rd_err_elem_i  (mctl.rd_err_elem),
      .rd_err_va_i    (mctl.rd_err_va),
      .st_front_o     (st_front),
      .st_final_o     (st_final),
      .st_prog_valid_o(mctl.st_prog_valid),
      .st_prog_slot_o (mctl.st_prog_slot),
      .st_prog_count_o(mctl.st_prog_count),
      .st_prog_done_o (mctl.st_prog_done),
      .stop_cut_o     (ld_stop_cut),
      .q_mid_i        (mctl.q_mid),
      .q_started_o    (mctl.q_started),
      .q_end_o        (mctl.q_end),
      .q_clean_o      (mctl.q_clean),
      .q_fault_o      (mctl.q_fault),
      .q_trim_o       (mctl.q_trim),
      .q_stop_o       (mctl.q_stop),
      .q_cause_o      (mctl.q_cause),
      .q_tval_o       (mctl.q_tval),
      .q_vstart_o     (mctl.q_vstart),
      .q_err_o        (mctl.q_err),
      .rd_err_o       (rd_err_held),
      .stop_floor_o   (ld_stop_floor),
      .fields_o       (ld_fields)
  );

  // ================================================================
  // WALKER QUEUES
  // ================================================================

  pv_lsu_ldq #(
      .DEPTH(LDQ_DEPTH)
  ) u_ldq (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (mid_dead),
      .push_i        (ldq_push),
      .push_data_i   (s3_walk),
      .full_o        (ldq_full),
      .pop_i         (ldq_pop),
      .pop_two_i     (ldq_pop_two),
      .head_data_o   (ldq_head),
      .head_dead_o   (ldq_dead),
      .empty_o       (ldq_empty),
      .second_valid_o(ldq_second_valid),
      .second_data_o (ldq_second),
      .second_dead_o (ldq_second_dead),
      .count_o       (unused_ldq_count)
  );

  pv_lsu_qfifo #(
      .WIDTH($bits(lsu_desc_t)),
      .DEPTH(WQ_DEPTH)
  ) u_stq (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (mid_dead),
      .push_i        (stq_push),
      .push_mid_i    (s3_walk.mid),
      .push_data_i   (s3_walk),
      .full_o        (stq_full),
      .pop_i         (stq_pop),
      .head_data_o   (stq_head),
      .head_mid_o    (unused_stq_mid),
      .head_dead_o   (stq_dead),
      .empty_o       (stq_empty),
      .count_o       (unused_stq_count)
  );

  pv_lsu_qfifo #(
      .WIDTH($bits(lsu_grange_t)),
      .DEPTH(WQ_DEPTH)
  ) u_rgq (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (mid_dead),
      .push_i        (stq_push),
      .push_mid_i    (s3_walk.mid),
      .push_data_i   (rgq_in),
      .full_o        (rgq_full),
      .pop_i         (rgq_pop),
      .head_data_o   (rgq_head),
      .head_mid_o    (unused_rgq_mid),
      .head_dead_o   (rgq_dead),
      .empty_o       (rgq_empty),
      .count_o       (unused_rgq_count)
  );

  // ================================================================
  // LOAD WRITE-BACK
  // ================================================================

  pv_lsu_ldwb u_ldwb (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (mid_dead),
      .live_i        (mid_live),
      .desc_valid_i  (!ldq_empty),
      .desc_dead_i   (ldq_dead),
      .desc_i        (ldq_head),
      .desc_pop_o    (ldq_pop),
      .second_valid_i(ldq_second_valid),
      .second_dead_i (ldq_second_dead),
      .second_i      (ldq_second),
      .pop_two_o     (ldq_pop_two),
      .ctx_base_i    (ctx_base),
      .ctx_stride_i  (ctx_stride),
      .rdat_valid_i  (mem.rdat_valid),
      .rdat_data_i   (mem.rdat_data),
      .rdat_err_i    (mem.rdat_err),
      .rdat_ready_o  (mem.rdat_ready),
      .done_valid_o  (mctl.ld_done_valid),
      .done_slot_o   (mctl.ld_done_slot),
      .wb            (wb_ld_fields),
      .cpl           (cpl_ld_fields)
  );

  // ================================================================
  // SEGMENT ACCESSES
  // ================================================================

  // Load write-back and store data reads work on the fields in memory order,
  // and these two blocks move them to and from the field register groups.
  assign disp_fire = mdisp.valid && mdisp.ready;
  assign disp_seg    = mdisp.uop.nf != '0 && !(mdisp.uop.mop == MOP_UNIT
                    && (mdisp.uop.umop == LUMOP_WHOLE || mdisp.uop.umop == LUMOP_MASK));
  assign disp_ff = mdisp.uop.mop == MOP_UNIT && mdisp.uop.umop == LUMOP_FF;
  assign disp_fields = {1'b0, mdisp.uop.nf} + 4'd1;
  assign disp_eew = (mdisp.uop.mop == MOP_INDEX_UO || mdisp.uop.mop == MOP_INDEX_O)
                  ? mdisp.uop.vtype.vsew[1:0] : mdisp.uop.eew[1:0];
  assign disp_nregs = (mdisp.uop.fu == FU_ST) ? mdisp.uop.rs_vd.nregs : mdisp.uop.rd_vd.nregs;

  always_comb begin
    if (disp_nregs == disp_fields << 3) disp_flog = 2'd3;
    else if (disp_nregs == disp_fields << 2) disp_flog = 2'd2;
    else if (disp_nregs == disp_fields << 1) disp_flog = 2'd1;
    else disp_flog = 2'd0;
  end

  pv_lsu_seg u_seg (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (mid_dead),
      .head_ptr_i    (ctl.head_ptr),
      .disp_valid_i  (disp_fire),
      .disp_mid_i    (mdisp.mid),
      .disp_seg_i    (disp_seg),
      .disp_ff_i     (disp_ff),
      .disp_nf_i     (mdisp.uop.nf),
      .disp_eew_i    (disp_eew),
      .disp_vd_i     (mdisp.uop.vd),
      .disp_flog_i   (disp_flog),
      .wb_in         (wb_ld_fields),
      .wb_out        (wb_ld),
      .cpl_in        (cpl_ld_fields),
      .cpl_out       (cpl_ld)
  );

  pv_lsu_seg_st u_seg_st (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .squash_valid_i (ctl.squash_valid),
      .squash_mask_i  (mid_dead),
      .head_ptr_i     (ctl.head_ptr),
      .uc_valid_i     (ctl.oldest_uc_valid),
      .uc_mid_i       (uc_mid),
      .committed_i    (mid_committed),
      .disp_valid_i   (disp_fire),
      .disp_mid_i     (mdisp.mid),
      .disp_seg_i     (disp_seg),
      .disp_nf_i      (mdisp.uop.nf),
      .disp_eew_i     (disp_eew),
      .disp_vd_i      (mdisp.uop.vd),
      .disp_flog_i    (disp_flog),
      .pk_valid_i     (pk_valid),
      .pk_mid_i       (pk_mid),
      .pk_grp_i       (pk_grp),
      .pk_lgrp_i      (pk_lgrp),
      .pk_grant_o     (pk_grant),
      .pk_rsp_valid_o (pk_rsp_valid),
      .pk_rsp_alive_o (pk_rsp_alive),
      .pk_rsp_mid_o   (pk_rsp_mid),
      .pk_rsp_lgrp_o  (pk_rsp_lgrp),
      .pk_rsp_data_o  (pk_rsp_data),
      .pk_rsp_poison_o(pk_rsp_poison),
      .rd_valid_o     (sr_valid),
      .rd_fill_o      (sr_fill),
      .rd_mid_o       (sr_mid),
      .rd_grp_o       (sr_grp),
      .rd_lgrp_o      (sr_lgrp),
      .rd_take_i      (sr_take),
      .rsp_valid_i    (sr_rsp),
      .rsp_fill_i     (sr_rsp_fill),
      .rsp_alive_i    (sr_rsp_alive),
      .rsp_mid_i      (sr_rsp_mid),
      .rsp_lgrp_i     (sr_rsp_lgrp),
      .rsp_data_i     (sr_rsp_data),
      .rsp_poison_i   (sr_rsp_poison),
      .cpl_in         (cpl_st_fields),
      .cpl_out        (cpl_st)
  );

  // ================================================================
  // STORE DATA
  // ================================================================

  pv_lsu_stpk u_stpk (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (mid_dead),
      .live_i        (mid_live),
      .desc_valid_i  (!stq_empty),
      .desc_dead_i   (stq_dead),
      .desc_i        (stq_head),
      .desc_pop_o    (stq_pop),
      .ctx_stride_i  (ctx_stride),
      .range_valid_i (!rgq_empty),
      .range_dead_i  (rgq_dead),
      .range_i       (rgq_head),
      .range_pop_o   (rgq_pop),
      .front_i       (st_front),
      .final_i       (st_final),
      .rd_valid_o    (pk_valid),
      .rd_mid_o      (pk_mid),
      .rd_grp_o      (pk_grp),
      .rd_lgrp_o     (pk_lgrp),
      .rd_take_i     (pk_grant),
      .rsp_valid_i   (pk_rsp_valid),
      .rsp_alive_i   (pk_rsp_alive),
      .rsp_mid_i     (pk_rsp_mid),
      .rsp_lgrp_i    (pk_rsp_lgrp),
      .rsp_data_i    (pk_rsp_data),
      .rsp_poison_i  (pk_rsp_poison),
      .sd_valid_o    (mem.sd_valid),
      .sd_ready_i    (mem.sd_ready),
      .sd_data_o     (mem.sd_data),
      .sd_strb_o     (mem.sd_strb),
      .sd_elem_last_o(mem.sd_elem_last),
      .sd_last_o     (mem.sd_last),
      .sd_mid_o      (mem.sd_mid),
      .cpl           (cpl_st_fields),
      .err_valid_o   (sp_err_valid),
      .err_rec_o     (sp_err_rec),
      .err_ready_i   (sp_err_ready)
  );
  logic unused_lsu;
  assign unused_lsu = ^{s3_valid, mem.rdat_last, mem.rdat_mid, ctl.committed, ctl.squash_slot, nu,
                        unused_eq_mid, unused_eq_count};

endmodule
