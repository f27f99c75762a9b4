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
  localparam int MCHUNK_W = $clog2(VLMAX_MAX / MASK_W);

  typedef enum logic [2:0] {
    AG_IDLE,
    AG_MASK,
    AG_PREP,
    AG_PREP2,
    AG_GEN,
    AG_END
  } ag_state_e;

  // ================================================================
  // DECLARATIONS
  // ================================================================

  // Memory ids
  logic [MIDS-1:0] mid_live;  // holds a window slot
  logic [MIDS-1:0] mid_dead;  // squashed this cycle
  logic [MID_W-1:0] stop_mid;
  logic [MID_W-1:0] uc_mid;

  // Entry queue
  lsu_entry_t eq_in;
  logic eq_full;
  logic eq_empty;
  logic eq_dead;
  logic eq_pop;
  logic [MID_W-1:0] unused_eq_mid;
  logic [$clog2(EQ_DEPTH+1)-1:0] unused_eq_count;

  // Instruction select
  logic take_st;
  logic take;
  logic accept;
  lsu_entry_t nu;
  logic [1:0] nu_eew;
  logic nu_overlap;
  logic [VL_W-1:0] nu_evl;
  logic nu_whole;
  logic nu_maskls;
  logic nu_contig;
  logic nu_masked;
  logic nu_empty;
  logic nu_stop;

  // Current instruction
  ag_state_e ag_state;
  logic [MID_W-1:0] cur_mid;
  logic [TAG_W-1:0] cur_tag;
  logic cur_store;
  logic cur_ff;
  logic cur_contig;
  logic cur_masked;
  logic [1:0] cur_eew;
  logic [4:0] cur_vd;
  logic [VL_W-1:0] cur_evl;
  logic [VL_W-1:0] cur_vstart;
  logic [VA_W-1:0] cur_base;
  logic [VA_W-1:0] cur_stride;
  logic cur_overlap;  // strided store whose elements share bytes
  logic cur_kill;
  logic stop_hit;
  logic [VL_W-1:0] end_limit;
  logic end_stopped;
  logic end_poison;  // masked load stopped at a poisoned mask chunk
  logic [3:0] elem_bytes;

  // Per-instruction context
  logic [MIDS-1:0][VA_W-1:0] ctx_base;
  logic [MIDS-1:0][VA_W-1:0] ctx_stride;
  logic [MIDS-1:0][VL_W-1:0] st_front;
  logic [MIDS-1:0] st_final;
  logic [MIDS-1:0] st_clean;  // every element translated without fault
  logic [MIDS-1:0] st_known;
  logic [MID_W-1:0] seen_head;
  logic [MIDS-1:0] mid_freed;
  logic [MIDS-1:0] st_known_next;

  // Mask
  logic [VLMAX_MAX-1:0] mask_bits;
  logic [VLMAX_MAX/MASK_W-1:0] mask_poison;
  logic [MCHUNK_W:0] m_idx;
  logic [MCHUNK_W:0] m_last;
  logic [2:0] m_out;
  logic m_req;
  logic m_grant;
  logic m_rsp;
  logic [MASK_W-1:0] m_rsp_bits;
  logic m_rsp_poison;
  logic [1:0] ld_tag_mask;
  logic [1:0][MCHUNK_W-1:0] ld_tag_idx;
  logic [1:0] st_tag_mask;
  logic [1:0] st_tag_sr;
  logic [1:0][MCHUNK_W-1:0] st_tag_idx;

  // Start address
  logic [VA_W-1:0] m_cand;
  logic [VL_W-1:0] m_mult;

  // Contiguous cursor
  logic [VA_W-1:0] cur_va;
  logic [VA_W-CHUNK_W-1:0] cur_hi_next;  // upper address bits of the next chunk
  logic [RO_W-1:0] ro_cur;
  logic [RO_W-1:0] ro_end;
  logic [7:0] c_room;
  logic [RO_W-1:0] c_rem;
  logic [7:0] c_len;
  logic c_last;
  lsu_desc_t c_desc;

  // Element cursor
  logic [VL_W-1:0] elem;
  logic part;
  logic [VA_W-1:0] half_va;
  logic [BEAT_W-1:0] e_off;
  logic e_split;
  logic [2:0] p_lo;
  logic [3:0] p_hi;
  logic [VA_W-1:0] p_va;
  logic e_active;
  logic e_poisoned;
  logic join_ok;
  logic ov;
  logic [VA_W-BEAT_W-1:0] o_beat;
  logic [VA_W-1:0] o_pva;
  logic [VA_W-1:0] o_va0;
  logic [ELEM_W-1:0] o_e0;
  logic [ELEM_W-1:0] o_e1;
  logic [2:0] o_flo;
  logic [3:0] o_lhi;
  lsu_desc_t o_desc;

  // Emission
  logic emit_req;
  logic emit_end;
  lsu_desc_t emit_desc;
  logic emit_room;
  logic emit_fire;
  logic e_step;
  logic e_open;
  logic e_join;
  logic e_close;
  logic go_end;
  logic [VL_W-1:0] go_end_limit;
  logic go_end_stopped;
  logic go_end_poison;
  logic ag_abort;

  // Translation queue
  logic tq_full;
  logic tq_empty;
  logic tq_pop;
  lsu_desc_t tq_head;
  logic [MID_W-1:0] unused_tq_mid;
  logic tq_dead;
  logic [$clog2(TQ_DEPTH+1)-1:0] unused_tq_count;

  // Issue stage
  logic s3_valid;
  lsu_desc_t s3_desc;
  logic [PA_W-1:0] s3_paddr;
  mmu_fault_e s3_fault;
  logic s3_old;
  logic s3_leave;
  logic s3_load;
  logic s3_dead;
  logic s3_dropped;
  logic s3_faults;
  logic s3_issue;
  lsu_desc_t s3_end;
  logic drop_valid;
  logic [MID_W-1:0] drop_mid;
  logic [ELEM_W-1:0] drop_elem;
  logic [5:0] drop_cause;
  logic [VA_W-1:0] drop_tval;

  // Walker queues
  logic ldq_push;
  logic ldq_full;
  logic ldq_empty;
  logic ldq_dead;
  logic ldq_pop;
  lsu_desc_t ldq_head;
  logic [MID_W-1:0] unused_ldq_mid;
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
  lsu_desc_t s3_walk;

  // Store data reads
  logic sr_valid;
  logic [MID_W-1:0] sr_mid;
  logic [GRP_W-1:0] sr_grp;
  logic sr_grant;
  logic sr_rsp;

  // Logs
  logic sp_err_valid;
  err_rec_t sp_err_rec;
  logic sp_err_ready;
  logic mp_valid;
  logic mp_start;
  logic mp_logged;  // this instruction has logged its mask poison
  err_rec_t mp_rec;

  // Shootdown drain
  logic drain_pend;

  // ================================================================
  // INSTRUCTION SELECT
  // ================================================================

  assign mid_live = mid_window(ctl.head_ptr, ctl.tail_ptr);
  assign mid_dead = mid_squash(ctl.squash_valid, ctl.squash_mask, ctl.head_ptr, ctl.tail_ptr);
  assign stop_mid = slot_mid(ctl.stop_slot, ctl.head_ptr);
  assign uc_mid   = slot_mid(ctl.oldest_uc_slot, ctl.head_ptr);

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
    eq_in.vl      = mdisp.uop.vl;
    eq_in.vstart  = mdisp.uop.vstart;
    eq_in.rs1_val = mdisp.uop.rs1_val;
    eq_in.rs2_val = mdisp.uop.rs2_val;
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

  // Masked accesses need v0, which only the scoreboard releases, so they
  // start once they hold a window slot.
  assign take_st = nu.store;
  assign take = !eq_empty && !eq_dead && (!nu_masked || mid_live[nu.mid]);
  assign accept = (ag_state == AG_IDLE) && take && !rst_i;
  assign eq_pop = accept || (!eq_empty && eq_dead);

  assign nu_whole = nu.mop == MOP_UNIT && nu.umop == LUMOP_WHOLE;
  assign nu_maskls = nu.mop == MOP_UNIT && nu.umop == LUMOP_MASK;
  assign nu_eew = nu_maskls ? 2'd0 : nu.eew[1:0];
  assign nu_contig = nu.mop == MOP_UNIT && (nu.vm || nu_whole || nu_maskls);
  assign nu_masked = !nu.vm && !nu_whole && !nu_maskls;

  always_comb begin
    if (nu_whole) begin
      nu_evl = VL_W'((({7'd0, nu.nf} + 10'd1) << $clog2(VLEN / 8)) >> nu_eew);
    end else if (nu_maskls) begin
      nu_evl = VL_W'((nu.vl + VL_W'(7)) >> 3);
    end else begin
      nu_evl = nu.vl;
    end
  end

  // Indexed accesses make no access yet and complete at once.
  assign nu_empty = VL_W'(nu.vstart) >= nu_evl || nu.mop == MOP_INDEX_UO || nu.mop == MOP_INDEX_O;
  assign nu_stop = ctl.stop_valid && stop_mid == nu.mid;

  assign stop_hit = ctl.stop_valid && stop_mid == cur_mid;
  assign cur_kill = mid_dead[cur_mid] && ag_state != AG_IDLE;
  assign elem_bytes = 4'd1 << cur_eew;

  // A stride below the element size in magnitude (zero included) makes
  // elements share bytes. Such a store keeps one request per element, because
  // each element is its own memory access and a shared beat would keep only
  // the last value of each byte.
  always_comb begin
    nu_overlap = 1'b0;
    if (nu.rs2_val[VA_W-1:4] == '0) begin
      nu_overlap = {1'b0, nu.rs2_val[3:0]} < (5'd1 << nu_eew);
    end else if (&nu.rs2_val[VA_W-1:4]) begin
      nu_overlap = {1'b0, nu.rs2_val[3:0]} > (5'd16 - (5'd1 << nu_eew));
    end
    nu_overlap = nu_overlap && take_st && nu.mop == MOP_STRIDE;
  end

  // ================================================================
  // ADDRESS GENERATION CONTROL
  // ================================================================

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ag_state <= AG_IDLE;
    end else if (cur_kill) begin
      ag_state <= AG_IDLE;
    end else begin
      case (ag_state)
        AG_IDLE: begin
          if (accept) begin
            if (nu_empty || nu_stop) ag_state <= AG_END;
            else if (nu_masked) ag_state <= AG_MASK;
            else ag_state <= AG_PREP;
          end
        end
        AG_MASK: begin
          if (ag_abort) ag_state <= AG_END;
          else if (m_idx > m_last && m_out == '0 && !m_rsp) ag_state <= AG_PREP;
        end
        AG_PREP:  if (m_mult == '0) ag_state <= AG_PREP2;
        AG_PREP2: ag_state <= AG_GEN;
        AG_GEN:   if (go_end || ag_abort) ag_state <= AG_END;
        AG_END:   if (emit_fire) ag_state <= AG_IDLE;
        default:  ag_state <= AG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cur_mid     <= nu.mid;
      cur_tag     <= nu.tag;
      cur_store   <= take_st;
      cur_ff      <= !take_st && nu.mop == MOP_UNIT && nu.umop == LUMOP_FF;
      cur_contig  <= nu_contig;
      cur_masked  <= nu_masked;
      cur_eew     <= nu_eew;
      cur_vd      <= nu.vd;
      cur_evl     <= nu_evl;
      cur_vstart  <= VL_W'(nu.vstart);
      cur_base    <= nu.rs1_val;
      cur_stride  <= (nu.mop == MOP_STRIDE) ? nu.rs2_val : VA_W'(4'd1 << nu_eew);
      cur_overlap <= nu_overlap;
      end_limit   <= nu_empty ? nu_evl : VL_W'(nu.vstart);
      end_stopped <= !nu_empty && nu_stop;
      end_poison  <= 1'b0;
    end else if (ag_state == AG_GEN && go_end) begin
      end_limit   <= go_end_limit;
      end_stopped <= go_end_stopped;
      end_poison  <= go_end_poison;
    end
  end

  // PER-SLOT CONTEXT
  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctx_base[nu.mid]   <= nu.rs1_val;
      ctx_stride[nu.mid] <= (nu.mop == MOP_STRIDE) ? nu.rs2_val : VA_W'(4'd1 << nu_eew);
    end
  end

  // ================================================================
  // MASK READ
  // ================================================================

  // The whole mask of the body is read before the first address, one chunk per grant.
  assign m_req = ag_state == AG_MASK && m_idx <= m_last && !ctl.squash_valid;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      m_out <= '0;
    end else begin
      m_out <= m_out + 3'(m_grant) - 3'(m_rsp);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      m_idx  <= (MCHUNK_W + 1)'(nu.vstart >> $clog2(MASK_W));
      m_last <= (MCHUNK_W + 1)'((nu_evl - 1'b1) >> $clog2(MASK_W));
    end else if (m_grant) begin
      m_idx <= m_idx + 1'b1;
    end
    if (m_rsp) begin
      mask_bits[MASK_W*ld_or_st_idx()+:MASK_W] <= m_rsp_bits;
      mask_poison[ld_or_st_idx()] <= m_rsp_poison;
    end
  end

  function automatic logic [MCHUNK_W-1:0] ld_or_st_idx();
    return cur_store ? st_tag_idx[1] : ld_tag_idx[1];
  endfunction

  // OPERAND PORTS
  // Store data reads go first, since they belong to an older or the same store.
  assign op_ld.req_valid = m_req && !cur_store;
  assign op_ld.req_slot = SLOT_W'(cur_mid);
  assign op_ld.req_en = '0;
  assign op_ld.req_grp = '0;
  assign op_ld.req_last = '0;
  assign op_ld.req_mask_en = 1'b1;
  assign op_ld.req_mask_elem = ELEM_W'(m_idx) << $clog2(MASK_W);

  assign op_st.req_valid = sr_valid || (m_req && cur_store);
  assign op_st.req_slot = SLOT_W'(sr_valid ? sr_mid : cur_mid);
  assign op_st.req_en = sr_valid ? 3'b100 : 3'b000;
  assign op_st.req_grp = {sr_grp, {GRP_W{1'b0}}, {GRP_W{1'b0}}};
  assign op_st.req_last = sr_valid ? 3'b100 : 3'b000;
  assign op_st.req_mask_en = !sr_valid;
  assign op_st.req_mask_elem = ELEM_W'(m_idx) << $clog2(MASK_W);

  assign sr_grant = op_st.req_grant && sr_valid;
  assign m_grant = cur_store ? (op_st.req_grant && !sr_valid && m_req) : (op_ld.req_grant && m_req);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ld_tag_mask <= '0;
      st_tag_mask <= '0;
      st_tag_sr   <= '0;
    end else begin
      ld_tag_mask <= {ld_tag_mask[0], op_ld.req_grant && m_req && !cur_store};
      st_tag_mask <= {st_tag_mask[0], op_st.req_grant && !sr_valid && m_req && cur_store};
      st_tag_sr   <= {st_tag_sr[0], sr_grant};
    end
  end

  always_ff @(posedge clk_i) begin
    ld_tag_idx <= {ld_tag_idx[0], MCHUNK_W'(m_idx)};
    st_tag_idx <= {st_tag_idx[0], MCHUNK_W'(m_idx)};
  end

  assign m_rsp        = cur_store ? (op_st.rsp_valid && st_tag_mask[1])
                                  : (op_ld.rsp_valid && ld_tag_mask[1]);
  assign m_rsp_bits = cur_store ? op_st.rsp_mask : op_ld.rsp_mask;
  assign m_rsp_poison = cur_store ? op_st.rsp_mask_poison : op_ld.rsp_mask_poison;
  assign sr_rsp = op_st.rsp_valid && st_tag_sr[1];

  // ================================================================
  // START ADDRESS
  // ================================================================

  // base + vstart * stride by shift and add, one add per cycle
  always_ff @(posedge clk_i) begin
    if (accept) begin
      cur_va <= nu.rs1_val;
      m_cand <= (nu.mop == MOP_STRIDE) ? nu.rs2_val : VA_W'(4'd1 << nu_eew);
      m_mult <= VL_W'(nu.vstart);
    end else if (ag_state == AG_PREP && m_mult != '0) begin
      if (m_mult[0]) cur_va <= cur_va + m_cand;
      m_cand <= m_cand << 1;
      m_mult <= m_mult >> 1;
    end else if (ag_state == AG_GEN && cur_contig && emit_fire && emit_req) begin
      cur_va <= c_last ? {cur_va[VA_W-1:CHUNK_W], cur_va[CHUNK_W-1:0] + c_len[CHUNK_W-1:0]}
                       : {cur_hi_next, CHUNK_W'(0)};
    end else if (ag_state == AG_GEN && !cur_contig && e_step && !e_split) begin
      cur_va <= cur_va + cur_stride;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ag_state == AG_PREP2) begin
      cur_hi_next <= cur_va[VA_W-1:CHUNK_W] + 1'b1;
    end else if (ag_state == AG_GEN && cur_contig && emit_fire && emit_req && !c_last) begin
      cur_hi_next <= cur_hi_next + 1'b1;
    end
  end

  // ================================================================
  // CONTIGUOUS REQUESTS
  // ================================================================

  // Chunks end at burst-size boundaries, so a chunk never crosses a page.
  assign c_room = 8'(CHUNK_B) - 8'(cur_va[CHUNK_W-1:0]);
  assign c_rem  = ro_end - ro_cur;
  assign c_last = c_rem <= RO_W'(c_room);
  assign c_len  = c_last ? 8'(c_rem) : c_room;

  always_comb begin
    c_desc          = '0;
    c_desc.mid      = cur_mid;
    c_desc.tag      = cur_tag;
    c_desc.store    = cur_store;
    c_desc.contig   = 1'b1;
    c_desc.eew      = cur_eew;
    c_desc.vd       = cur_vd;
    c_desc.beats    = 3'((9'(cur_va[BEAT_W-1:0]) + 9'(c_len) + 9'(MEM_DB - 1)) >> BEAT_W);
    c_desc.bo_first = cur_va[BEAT_W-1:0];
    c_desc.end_last = (BEAT_W + 1)'(BEAT_W'(cur_va[BEAT_W-1:0] + BEAT_W'(c_len) - 1'b1)) + 1'b1;
    c_desc.ro_lo    = ro_cur;
    c_desc.ro_hi    = ro_cur + RO_W'(c_len);
    c_desc.e_first  = ELEM_W'(ro_cur >> cur_eew);
    c_desc.front    = c_last ? cur_evl : VL_W'((ro_cur + RO_W'(c_len)) >> cur_eew);
    c_desc.va       = cur_va;
    c_desc.tval     = cur_base + VA_W'(elem_start(ro_cur, cur_eew));
  end

  always_ff @(posedge clk_i) begin
    if (ag_state == AG_PREP) begin
      ro_cur <= RO_W'(cur_vstart) << cur_eew;
      ro_end <= RO_W'(cur_evl) << cur_eew;
    end else if (ag_state == AG_GEN && cur_contig && emit_fire && emit_req) begin
      ro_cur <= ro_cur + RO_W'(c_len);
    end
  end

  // ================================================================
  // ELEMENT-WISE REQUESTS
  // ================================================================

  // An element that crosses a beat is split into two pieces, each translated
  // on its own, so a page-straddling element gets one translation per page.
  assign e_off = cur_va[BEAT_W-1:0];
  assign e_split = !part && (7'(e_off) + 7'(elem_bytes)) > 7'(MEM_DB);
  assign p_lo = part ? 3'(7'(MEM_DB) - 7'(e_off)) : 3'd0;
  assign p_hi = e_split ? 4'(7'(MEM_DB) - 7'(e_off)) : elem_bytes;
  assign p_va = part ? half_va : cur_va;
  assign e_poisoned = cur_masked && mask_poison[elem[VL_W-2:$clog2(MASK_W)]];
  assign e_active = !cur_masked || (mask_bits[elem[VL_W-2:0]] && !e_poisoned);
  assign join_ok    = ov && p_va[VA_W-1:BEAT_W] == o_beat && !part && o_lhi == elem_bytes
                   && ELEM_W'(elem) == o_e1 + 1'b1 && !cur_overlap;

  always_comb begin
    o_desc          = '0;
    o_desc.mid      = cur_mid;
    o_desc.tag      = cur_tag;
    o_desc.store    = cur_store;
    o_desc.contig   = 1'b0;
    o_desc.eew      = cur_eew;
    o_desc.vd       = cur_vd;
    o_desc.beats    = 3'd1;
    o_desc.bo_first = o_pva[BEAT_W-1:0];
    o_desc.ro_lo    = (RO_W'(o_e0) << cur_eew) + RO_W'(o_flo);
    o_desc.ro_hi    = (RO_W'(o_e1) << cur_eew) + RO_W'(o_lhi);
    o_desc.e_first  = o_e0;
    o_desc.e_last   = o_e1;
    o_desc.first_lo = o_flo;
    o_desc.last_hi  = o_lhi;
    o_desc.front    = (o_lhi == elem_bytes) ? VL_W'(o_e1) + 1'b1 : VL_W'(o_e1);
    o_desc.va       = o_va0;
    o_desc.tval     = o_va0;
  end

  // Element step: at most one request leaves per cycle
  always_comb begin
    emit_req       = 1'b0;
    e_step         = 1'b0;
    e_open         = 1'b0;
    e_join         = 1'b0;
    e_close        = 1'b0;
    go_end         = 1'b0;
    go_end_limit   = cur_evl;
    go_end_stopped = 1'b0;
    go_end_poison  = 1'b0;
    if (ag_state == AG_GEN && !ag_abort) begin
      if (cur_contig) begin
        if (stop_hit) begin
          go_end         = 1'b1;
          go_end_limit   = VL_W'(ro_cur >> cur_eew);
          go_end_stopped = 1'b1;
        end else begin
          emit_req = 1'b1;
          go_end   = emit_room && c_last;
        end
      end else if (stop_hit && !part) begin
        if (ov) begin
          emit_req = 1'b1;
          e_close  = emit_room;
        end else begin
          go_end         = 1'b1;
          go_end_limit   = elem;
          go_end_stopped = 1'b1;
        end
      end else if (elem >= cur_evl) begin
        if (ov) begin
          emit_req = 1'b1;
          e_close  = emit_room;
        end else begin
          go_end = 1'b1;
        end
      end else if (e_poisoned && !cur_store && !part) begin
        // The mask bits of a poisoned chunk are unknown, so a load traps at
        // its first element instead of skipping it as inactive.
        if (ov) begin
          emit_req = 1'b1;
          e_close  = emit_room;
        end else begin
          go_end        = 1'b1;
          go_end_limit  = elem;
          go_end_poison = 1'b1;
        end
      end else if (!e_active) begin
        emit_req = ov;
        e_close  = ov && emit_room;
        e_step   = !ov || emit_room;
      end else if (join_ok) begin
        e_join = 1'b1;
        e_step = 1'b1;
      end else begin
        emit_req = ov;
        e_open   = !ov || emit_room;
        e_step   = !ov || emit_room;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || accept) begin
      ov   <= 1'b0;
      part <= 1'b0;
    end else if (ag_state == AG_GEN && !cur_contig) begin
      if (e_open) ov <= 1'b1;
      else if (e_close) ov <= 1'b0;
      if (e_step) part <= e_split;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ag_state == AG_PREP) begin
      elem <= cur_vstart;
    end else if (ag_state == AG_GEN && e_step && !e_split) begin
      elem <= elem + 1'b1;
    end
    if (ag_state == AG_GEN && e_step && e_split) begin
      half_va <= {cur_va[VA_W-1:BEAT_W] + 1'b1, BEAT_W'(0)};
    end
    if (e_open) begin
      o_beat <= p_va[VA_W-1:BEAT_W];
      o_pva  <= p_va;
      o_va0  <= cur_va;
      o_e0   <= ELEM_W'(elem);
      o_e1   <= ELEM_W'(elem);
      o_flo  <= p_lo;
      o_lhi  <= p_hi;
    end else if (e_join) begin
      o_e1  <= ELEM_W'(elem);
      o_lhi <= p_hi;
    end
  end

  // Mask poison of a store drops the element and is logged once per instruction.
  assign mp_start = ag_state == AG_GEN && !cur_contig && e_step && e_poisoned && cur_store
                 && elem < cur_evl && !mp_valid && !mp_logged;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mp_valid <= 1'b0;
    end else if (mp_start) begin
      mp_valid <= 1'b1;
    end else if (mp_valid && err.ready && !sp_err_valid) begin
      mp_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || accept) begin
      mp_logged <= 1'b0;
    end else if (mp_start) begin
      mp_logged <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!mp_valid) begin
      mp_rec      <= '0;
      mp_rec.kind <= ERR_POISON_ST;
      mp_rec.vreg <= 5'd0;
      mp_rec.tag  <= cur_tag;
      mp_rec.addr <= cur_va;
      mp_rec.irq  <= 1'b1;
    end
  end

  assign err.valid    = sp_err_valid || mp_valid;
  assign err.rec      = sp_err_valid ? sp_err_rec : mp_rec;
  assign sp_err_ready = err.ready;

  // ================================================================
  // EMISSION TO TRANSLATION
  // ================================================================

  assign emit_end     = ag_state == AG_END;
  assign emit_desc    = emit_end ? s3_end_token() : (cur_contig ? c_desc : o_desc);
  assign emit_room    = !tq_full && (emit_end || xl.req_ready);
  assign emit_fire    = (emit_req || emit_end) && emit_room && !cur_kill;

  function automatic lsu_desc_t s3_end_token();
    lsu_desc_t token;
    token         = '0;
    token.is_end  = 1'b1;
    token.mid     = cur_mid;
    token.tag     = cur_tag;
    token.store   = cur_store;
    token.contig  = cur_contig;
    token.eew     = cur_eew;
    token.vd      = cur_vd;
    token.limit   = end_limit;
    token.stopped = end_stopped;
    token.trap    = end_poison;
    token.cause   = end_poison ? CAUSE_HW_ERROR : '0;
    token.ff      = cur_ff;
    token.va      = cur_base;
    return token;
  endfunction

  assign xl.req_valid = emit_req && !tq_full && !cur_kill;
  assign xl.req_vaddr = cur_contig ? cur_va : o_pva;
  assign xl.req_bytes = cur_contig ? c_len : 8'(MEM_DB) - 8'(o_pva[BEAT_W-1:0]);
  assign xl.req_store = cur_store;
  assign xl.req_slot  = SLOT_W'(cur_mid);

  pv_lsu_qfifo #(
      .WIDTH($bits(lsu_desc_t)),
      .DEPTH(TQ_DEPTH)
  ) u_tq (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (mid_dead),
      .push_i        (emit_fire),
      .push_mid_i    (cur_mid),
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

  // Translations of squashed requests are still taken off the response port.
  assign xl.rsp_ready = !tq_empty && !tq_head.is_end && (tq_dead || !s3_valid || s3_leave) && !rst_i;
  assign s3_load      = !tq_empty && !tq_dead && (tq_head.is_end || xl.rsp_valid)
                     && (!s3_valid || s3_leave);
  assign tq_pop = !tq_empty && (tq_dead ? (tq_head.is_end || xl.rsp_valid) : s3_load);

  assign s3_dead = mid_dead[s3_desc.mid];
  assign s3_dropped = drop_valid && drop_mid == s3_desc.mid && !s3_desc.is_end;
  assign s3_faults = !s3_desc.is_end && s3_fault != MMU_OK;
  assign s3_issue = s3_valid && !s3_dead && !s3_dropped && !s3_faults;

  always_comb begin
    s3_end = s3_desc;
    if (drop_valid && drop_mid == s3_desc.mid) begin
      s3_end.trap    = 1'b1;
      s3_end.limit   = VL_W'(drop_elem);
      s3_end.cause   = drop_cause;
      s3_end.tval    = drop_tval;
      s3_end.stopped = 1'b0;
    end
  end

  assign s3_walk = s3_desc.is_end ? s3_end : s3_desc;

  always_comb begin
    s3_leave = 1'b0;
    if (s3_valid) begin
      if (!s3_issue) begin
        s3_leave = 1'b1;
      end else if (s3_desc.is_end) begin
        s3_leave = s3_desc.store ? (!stq_full && !rgq_full) : !ldq_full;
      end else if (s3_desc.store) begin
        s3_leave = mem.sa_ready && !stq_full && !rgq_full;
      end else begin
        s3_leave = mem.rd_ready && !ldq_full;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s3_valid <= 1'b0;
    end else if (!s3_valid || s3_leave) begin
      s3_valid <= s3_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_load) begin
      s3_desc  <= tq_head;
      s3_paddr <= xl.rsp_paddr;
      s3_fault <= tq_head.is_end ? MMU_OK : xl.rsp_fault;
    end
  end

  // FIRST FAULT
  // Requests of a faulting instruction behind the fault are dropped up to its end token.
  assign ag_abort = s3_valid && !s3_dead && !s3_dropped && s3_faults && s3_desc.mid == cur_mid
                 && (ag_state == AG_MASK || ag_state == AG_GEN);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      drop_valid <= 1'b0;
    end else if (s3_valid && !s3_dead && !s3_dropped && s3_faults) begin
      drop_valid <= 1'b1;
    end else if ((s3_valid && s3_desc.is_end && s3_leave && drop_mid == s3_desc.mid)
                 || mid_dead[drop_mid]) begin
      drop_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid && !s3_dead && !s3_dropped && s3_faults) begin
      drop_mid <= s3_desc.mid;
      drop_elem <= s3_desc.e_first;
      drop_tval <= s3_desc.tval;
      drop_cause <= (s3_fault == MMU_PAGE_FAULT)
                  ? (s3_desc.store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE)
                  : (s3_desc.store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS);
    end
  end

  // MEMORY SIDE
  assign mem.rd_valid = s3_issue && !s3_desc.is_end && !s3_desc.store && !ldq_full;
  assign mem.rd_addr = {s3_paddr[PA_W-1:MEM_BEAT_OFS_W], {MEM_BEAT_OFS_W{1'b0}}};
  assign mem.rd_beats = s3_desc.beats;
  assign mem.rd_mid = s3_desc.mid;

  assign mem.sa_valid = s3_issue && !s3_desc.is_end && s3_desc.store && !stq_full && !rgq_full;
  assign mem.sa_addr = {s3_paddr[PA_W-1:MEM_BEAT_OFS_W], {MEM_BEAT_OFS_W{1'b0}}};
  assign mem.sa_beats = s3_desc.beats;
  assign mem.sa_mid = s3_desc.mid;
  assign mem.sa_tag = s3_desc.tag;
  assign mem.sa_vaddr = s3_desc.tval;

  assign ldq_push = s3_issue && s3_leave && !s3_desc.store;
  assign stq_push = s3_issue && s3_leave && s3_desc.store;

  always_comb begin
    rgq_in        = '0;
    rgq_in.is_end = s3_desc.is_end;
    rgq_in.mid    = s3_desc.mid;
    rgq_in.vd     = s3_desc.vd;
    rgq_in.grp_lo = LGRP_W'(s3_desc.ro_lo >> BEAT_W);
    rgq_in.grp_hi = LGRP_W'((s3_desc.ro_hi - 1'b1) >> BEAT_W);
  end

  // STORE PROGRESS
  // An id can be dispatched again before this unit accepts the new store, so
  // its progress is withdrawn as the head passes it.
  always_comb begin
    st_known_next = st_known & ~mid_freed & ~mid_dead;
    if (accept) st_known_next[nu.mid] = take_st;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      st_final <= '0;
      st_clean <= '0;
      st_known <= '0;
    end else begin
      st_known <= st_known_next;
      if (accept) begin
        st_final[nu.mid] <= 1'b0;
        st_clean[nu.mid] <= 1'b0;
      end
      if (stq_push && s3_desc.is_end) begin
        st_final[s3_desc.mid] <= 1'b1;
        st_clean[s3_desc.mid] <= !s3_end.trap && !s3_end.stopped;
      end
    end
  end

  // A push and an accept in one cycle name different ids, so both are kept
  always_ff @(posedge clk_i) begin
    if (stq_push) begin
      st_front[s3_desc.mid] <= s3_desc.is_end ? s3_end.limit : s3_desc.front;
    end
    if (accept) begin
      st_front[nu.mid] <= VL_W'(nu.vstart);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      seen_head <= '0;
    end else begin
      seen_head <= ctl.head_ptr;
    end
  end

  always_comb begin
    for (int m = 0; m < MIDS; m++) begin
      mid_freed[m] = MID_W'(MID_W'(m) - seen_head) < MID_W'(ctl.head_ptr - seen_head);
    end
  end

  assign mctl.st_prog_valid = ctl.oldest_uc_valid && st_known[uc_mid];
  assign mctl.st_prog_slot  = ctl.oldest_uc_slot;
  assign mctl.st_prog_count = st_front[uc_mid];
  assign mctl.st_prog_done  = st_final[uc_mid] && st_clean[uc_mid];

  // ================================================================
  // WALKER QUEUES
  // ================================================================

  pv_lsu_qfifo #(
      .WIDTH($bits(lsu_desc_t)),
      .DEPTH(LDQ_DEPTH)
  ) u_ldq (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(ctl.squash_valid),
      .squash_mask_i (mid_dead),
      .push_i        (ldq_push),
      .push_mid_i    (s3_desc.mid),
      .push_data_i   (s3_walk),
      .full_o        (ldq_full),
      .pop_i         (ldq_pop),
      .head_data_o   (ldq_head),
      .head_mid_o    (unused_ldq_mid),
      .head_dead_o   (ldq_dead),
      .empty_o       (ldq_empty),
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
      .push_mid_i    (s3_desc.mid),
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
      .push_mid_i    (s3_desc.mid),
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
      .ctx_base_i    (ctx_base),
      .ctx_stride_i  (ctx_stride),
      .rdat_valid_i  (mem.rdat_valid),
      .rdat_data_i   (mem.rdat_data),
      .rdat_err_i    (mem.rdat_err),
      .rdat_ready_o  (mem.rdat_ready),
      .done_valid_o  (mctl.ld_done_valid),
      .done_slot_o   (mctl.ld_done_slot),
      .wb            (wb_ld),
      .cpl           (cpl_ld)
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
      .rd_valid_o    (sr_valid),
      .rd_mid_o      (sr_mid),
      .rd_grp_o      (sr_grp),
      .rd_grant_i    (sr_grant),
      .rsp_valid_i   (sr_rsp),
      .rsp_data_i    (op_st.rsp_data[2]),
      .rsp_poison_i  (op_st.rsp_poison[2]),
      .sd_valid_o    (mem.sd_valid),
      .sd_ready_i    (mem.sd_ready),
      .sd_data_o     (mem.sd_data),
      .sd_strb_o     (mem.sd_strb),
      .sd_elem_last_o(mem.sd_elem_last),
      .sd_last_o     (mem.sd_last),
      .sd_mid_o      (mem.sd_mid),
      .cpl           (cpl_st),
      .err_valid_o   (sp_err_valid),
      .err_rec_o     (sp_err_rec),
      .err_ready_i   (sp_err_ready)
  );

  // ================================================================
  // SHOOTDOWN DRAIN
  // ================================================================

  // Only the issue stage holds a translated request inside this unit.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      drain_pend <= 1'b0;
      s3_old     <= 1'b0;
    end else begin
      if (sdrain.req) begin
        drain_pend <= 1'b1;
      end else if (sdrain.mem_req) begin
        drain_pend <= 1'b0;
      end
      if (sdrain.req) begin
        s3_old <= s3_valid && !s3_leave;
      end else if (s3_leave) begin
        s3_old <= 1'b0;
      end
    end
  end

  assign sdrain.mem_req  = drain_pend && !(s3_valid && s3_old);
  assign sdrain.lsu_done = !drain_pend;

  logic unused_lsu;
  assign unused_lsu = ^{tq_head.store, mem.rdat_last, mem.rdat_mid, ctl.committed,
                        ctl.squash_slot, op_ld.rsp_data, op_ld.rsp_poison,
                        op_st.rsp_data[1:0], op_st.rsp_poison[1:0], nu,
                        s3_paddr[MEM_BEAT_OFS_W-1:0], e_off, unused_eq_mid, unused_eq_count};

endmodule
