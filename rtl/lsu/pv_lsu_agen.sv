// Address generator of the load-store unit: splits each access into translation requests.
module pv_lsu_agen
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic             clk_i,
    input logic             rst_i,
    input logic             squash_valid_i,
    input logic [ MIDS-1:0] squash_mask_i,
    input logic [ MIDS-1:0] live_i,          // id holds a window slot
    input logic             stop_valid_i,
    input logic [MID_W-1:0] stop_mid_i,

    // ENTRY QUEUE HEAD
    input  logic       entry_valid_i,
    input  logic       entry_dead_i,
    input  lsu_entry_t entry_i,
    output logic       entry_pop_o,
    output logic       accept_o,

    // MASK READS
    output logic                mask_req_o,
    output logic                mask_store_o,
    output logic [   MID_W-1:0] mask_mid_o,
    output logic [  ELEM_W-1:0] mask_elem_o,
    input  logic                mask_grant_i,
    input  logic                mask_rsp_valid_i,
    input  logic [MCHUNK_W-1:0] mask_rsp_idx_i,
    input  logic [  MASK_W-1:0] mask_rsp_bits_i,
    input  logic                mask_rsp_poison_i,

    // ELEMENT ADDRESSES OF INDEXED ACCESSES
    output logic            ix_run_o,
    input  logic            ix_busy_i,
    input  logic            ix_valid_i,
    input  logic [VA_W-1:0] ix_va_i,
    input  logic            ix_poison_i,
    output logic            ix_pop_o,

    // FIRST FAULT
    input logic             fault_valid_i,
    input logic [MID_W-1:0] fault_mid_i,
    input logic [ MIDS-1:0] rd_err_i,       // first read error known

    // TRANSLATION REQUESTS
    output logic                   xl_req_valid_o,
    input  logic                   xl_req_ready_i,
    output logic      [  VA_W-1:0] xl_req_vaddr_o,
    output logic      [       7:0] xl_req_bytes_o,
    output logic                   xl_req_store_o,
    output logic      [SLOT_W-1:0] xl_req_slot_o,
    input  logic                   tq_full_i,
    output logic                   emit_fire_o,
    output lsu_desc_t              emit_desc_o,

    // PER-INSTRUCTION CONTEXT
    output logic [MIDS-1:0][VA_W-1:0] ctx_base_o,
    output logic [MIDS-1:0][VA_W-1:0] ctx_stride_o,

    // MASK POISON RECORD
    output logic     mp_valid_o,
    output err_rec_t mp_rec_o,
    input  logic     mp_ready_i
);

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

  // Instruction select
  lsu_entry_t nu;
  logic take_st;
  logic take;
  logic accept;
  logic [1:0] nu_eew;
  logic nu_overlap;
  logic [VL_W-1:0] nu_evl;
  logic nu_whole;
  logic nu_maskls;
  logic nu_contig;
  logic nu_masked;
  logic nu_mburst;
  logic nu_indexed;
  logic nu_empty;
  logic nu_stop;
  logic nu_seg;
  logic [3:0] nu_fields;
  logic [VL_W-1:0] nu_ievl;  // segment accesses count elements field by field
  logic [VL_W-1:0] nu_ivstart;
  logic [VA_W-1:0] nu_stride;

  // Current instruction
  ag_state_e ag_state;
  logic [MID_W-1:0] cur_mid;
  logic [TAG_W-1:0] cur_tag;
  logic cur_store;
  logic cur_ff;
  logic cur_contig;
  logic cur_masked;
  logic cur_mburst;  // masked unit-stride in bursts
  logic cur_indexed;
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
  logic cur_seg;
  logic [2:0] cur_nf;
  logic [3:0] cur_fields;
  logic [VL_W-1:0] cur_svstart;

  // Mask
  logic [VLMAX_MAX-1:0] mask_bits;
  logic [VLMAX_MAX/MASK_W-1:0] mask_poison;
  logic [MCHUNK_W:0] m_idx;
  logic [MCHUNK_W:0] m_last;
  logic [2:0] m_out;
  logic m_req;
  logic m_grant;
  logic m_rsp;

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
  logic c_adv;
  lsu_desc_t c_desc;

  // Masked bursts
  logic mb_run;
  logic mb_req;
  lsu_desc_t mb_desc;
  logic [VA_W-1:0] mb_xl_va;
  logic [7:0] mb_xl_bytes;
  logic mb_adv;
  logic mb_end;
  logic [VL_W-1:0] mb_end_limit;
  logic mb_end_stopped;
  logic mb_end_poison;
  logic mb_drop_pend;
  logic [VA_W-1:0] mb_drop_va;
  logic mb_drop_ack;
  // Segment boundary check
  logic [RO_W-1:0] chk_ro;
  logic [ELEM_W:0] chk_elem;
  logic [RO_W-1:0] chk_ro2;
  logic chk_whole;  // chk_ro2 is a segment boundary
  logic chk_done;
  logic c_stop_ok;

  // Element walker
  logic w_run;
  logic w_req;
  lsu_desc_t w_desc;
  logic [VA_W-1:0] w_xl_va;
  logic w_pop;
  logic w_drop;
  logic [VA_W-1:0] w_va;
  logic w_end;
  logic [VL_W-1:0] w_end_limit;
  logic w_end_stopped;
  logic w_end_poison;

  // Emission
  logic emit_req;
  logic emit_end;
  lsu_desc_t emit_desc;
  logic emit_room;
  logic emit_fire;
  logic go_end;
  logic [VL_W-1:0] go_end_limit;
  logic go_end_stopped;
  logic go_end_poison;
  logic ag_abort;
  logic err_abort;  // a read error ends the access

  // Mask poison record
  logic mp_valid;
  logic mp_start;
  logic mp_logged;  // this instruction has logged its mask poison
  err_rec_t mp_rec;

  // ================================================================
  // INSTRUCTION SELECT
  // ================================================================

  assign nu = entry_i;

  // Masked and indexed accesses need v0 or the index register, which only the
  // scoreboard releases, so they start once they hold a window slot.
  assign take_st = nu.store;
  assign take = entry_valid_i && !entry_dead_i && !ix_busy_i &&
      (!(nu_masked || nu_indexed) || live_i[nu.mid]);
  assign accept = (ag_state == AG_IDLE) && take && !rst_i;
  assign entry_pop_o = accept || (entry_valid_i && entry_dead_i);
  assign accept_o = accept;

  assign nu_whole = nu.mop == MOP_UNIT && nu.umop == LUMOP_WHOLE;
  assign nu_maskls = nu.mop == MOP_UNIT && nu.umop == LUMOP_MASK;
  assign nu_eew = nu_maskls ? 2'd0 : nu.eew[1:0];
  assign nu_contig = (nu.mop == MOP_UNIT && (nu.vm || nu_whole || nu_maskls)) || nu_mburst;
  assign nu_masked = !nu.vm && !nu_whole && !nu_maskls;
  assign nu_mburst = nu_masked && nu.mop == MOP_UNIT && nu.nf == '0;
  assign nu_indexed = nu.mop == MOP_INDEX_UO || nu.mop == MOP_INDEX_O;

  // A segment access walks fields as elements, nf+1 per segment, in memory order.
  assign nu_seg = nu.nf != '0 && !nu_whole && !nu_maskls;
  assign nu_fields = nu_seg ? {1'b0, nu.nf} + 4'd1 : 4'd1;
  assign nu_ievl = VL_W'(times_fields(RO_W'(nu_evl), nu_fields));
  assign nu_ivstart = VL_W'(times_fields(RO_W'(nu.vstart), nu_fields));

  always_comb begin
    if (nu.mop == MOP_STRIDE) nu_stride = nu.rs2_val;
    else if (nu_seg) nu_stride = VA_W'(nu_fields) << nu_eew;
    else nu_stride = VA_W'(4'd1 << nu_eew);
  end

  always_comb begin
    if (nu_whole) begin
      nu_evl = VL_W'((({7'd0, nu.nf} + 10'd1) << $clog2(VLEN / 8)) >> nu_eew);
    end else if (nu_maskls) begin
      nu_evl = VL_W'((nu.vl + VL_W'(7)) >> 3);
    end else begin
      nu_evl = nu.vl;
    end
  end

  assign nu_empty = VL_W'(nu.vstart) >= nu_evl;
  assign nu_stop = stop_valid_i && stop_mid_i == nu.mid;

  assign stop_hit = stop_valid_i && stop_mid_i == cur_mid;
  assign cur_kill = squash_mask_i[cur_mid] && ag_state != AG_IDLE;
  assign err_abort = rd_err_i[cur_mid] && (ag_state == AG_MASK || ag_state == AG_GEN);
  assign ag_abort = (fault_valid_i && fault_mid_i == cur_mid &&
      (ag_state == AG_MASK || ag_state == AG_GEN)) || err_abort;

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
      cur_mburst  <= nu_mburst;
      cur_indexed <= nu_indexed;
      cur_eew     <= nu_eew;
      cur_vd      <= nu.vd;
      cur_evl     <= nu_ievl;
      cur_vstart  <= nu_ivstart;
      cur_svstart <= VL_W'(nu.vstart);
      cur_seg     <= nu_seg;
      cur_nf      <= nu_seg ? nu.nf : 3'd0;
      cur_fields  <= nu_fields;
      cur_base    <= nu.rs1_val;
      cur_stride  <= nu_stride;
      cur_overlap <= nu_overlap;
      end_limit   <= nu_empty ? nu_ievl : nu_ivstart;
      end_stopped <= !nu_empty && nu_stop;
      end_poison  <= 1'b0;
    end else if (ag_state == AG_GEN && go_end) begin
      end_limit   <= go_end_limit;
      end_stopped <= go_end_stopped;
      end_poison  <= go_end_poison;
    end else if (err_abort) begin
      // Load write-back clips the access at its read error
      end_limit <= cur_evl;
    end
  end

  // PER-SLOT CONTEXT
  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctx_base_o[nu.mid]   <= nu.rs1_val;
      ctx_stride_o[nu.mid] <= nu_seg ? VA_W'(4'd1 << nu_eew) : nu_stride;
    end
  end

  // ================================================================
  // MASK READ
  // ================================================================

  // The whole mask of the body is read before the first address, one chunk per grant.
  assign m_req = ag_state == AG_MASK && m_idx <= m_last && !squash_valid_i;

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
      mask_bits[MASK_W*mask_rsp_idx_i+:MASK_W] <= mask_rsp_bits_i;
      mask_poison[mask_rsp_idx_i] <= mask_rsp_poison_i;
    end
  end

  assign mask_req_o   = m_req;
  assign mask_store_o = cur_store;
  assign mask_mid_o   = cur_mid;
  assign mask_elem_o  = ELEM_W'(m_idx) << $clog2(MASK_W);
  assign m_grant      = mask_grant_i && m_req;
  assign m_rsp        = mask_rsp_valid_i;

  // ================================================================
  // START ADDRESS
  // ================================================================

  // base + vstart * stride by shift and add, one add per cycle
  always_ff @(posedge clk_i) begin
    if (accept) begin
      cur_va <= nu.rs1_val;
      m_cand <= nu_stride;
      m_mult <= VL_W'(nu.vstart);
    end else if (ag_state == AG_PREP && m_mult != '0) begin
      if (m_mult[0]) cur_va <= cur_va + m_cand;
      m_cand <= m_cand << 1;
      m_mult <= m_mult >> 1;
    end else if (ag_state == AG_GEN && cur_contig && c_adv) begin
      cur_va <= c_last ? {cur_va[VA_W-1:CHUNK_W], cur_va[CHUNK_W-1:0] + c_len[CHUNK_W-1:0]}
                       : {cur_hi_next, CHUNK_W'(0)};
    end
  end

  always_ff @(posedge clk_i) begin
    if (ag_state == AG_PREP2) begin
      cur_hi_next <= cur_va[VA_W-1:CHUNK_W] + 1'b1;
    end else if (ag_state == AG_GEN && cur_contig && c_adv && !c_last) begin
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
  assign c_adv  = cur_mburst ? mb_adv : emit_fire && emit_req;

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

  // MASKED BURSTS
  assign mb_run = ag_state == AG_GEN && cur_mburst && !ag_abort && !cur_kill;
  assign mb_drop_ack = mb_drop_pend && !mp_valid;

  pv_lsu_mask u_mask (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .eew_i        (cur_eew),
      .store_i      (cur_store),
      .evl_i        (cur_evl),
      .base_i       (cur_base),
      .mask_i       (mask_bits),
      .poison_i     (mask_poison),
      .place_i      (ag_state == AG_PREP2 && cur_mburst),
      .clear_i      (cur_kill),
      .run_i        (mb_run),
      .va_i         (cur_va),
      .ro_i         (ro_cur),
      .len_i        (c_len),
      .last_i       (c_last),
      .stop_i       (stop_hit),
      .chunk_desc_i (c_desc),
      .req_o        (mb_req),
      .desc_o       (mb_desc),
      .xl_va_o      (mb_xl_va),
      .xl_bytes_o   (mb_xl_bytes),
      .room_i       (emit_room),
      .adv_o        (mb_adv),
      .end_o        (mb_end),
      .end_limit_o  (mb_end_limit),
      .end_stopped_o(mb_end_stopped),
      .end_poison_o (mb_end_poison),
      .drop_pend_o  (mb_drop_pend),
      .drop_va_o    (mb_drop_va),
      .drop_ack_i   (mb_drop_ack)
  );

  always_ff @(posedge clk_i) begin
    if (ag_state == AG_PREP) begin
      ro_cur <= RO_W'(cur_vstart) << cur_eew;
      ro_end <= RO_W'(cur_evl) << cur_eew;
    end else if (ag_state == AG_GEN && cur_contig && c_adv) begin
      ro_cur <= ro_cur + RO_W'(c_len);
    end
  end

  // SEGMENT BOUNDARY CHECK
  // A contiguous segment access stops only where a request ends on a segment
  // boundary, so that a stopped store never leaves part of a segment behind.
  // The check takes two cycles, and emission pauses for it while a stop is asked.
  always_ff @(posedge clk_i) begin
    chk_ro    <= ro_cur;
    chk_elem  <= (ELEM_W + 1)'(ro_cur >> cur_eew);
    chk_ro2   <= chk_ro;
    chk_whole <= seg_multiple(chk_elem, cur_fields);
  end

  assign chk_done  = chk_ro2 == ro_cur && chk_ro == ro_cur;
  assign c_stop_ok = !cur_seg || (chk_done && chk_whole);

  function automatic logic seg_multiple(input logic [ELEM_W:0] value, input logic [3:0] fields);
    logic [SEG_FRAC_W-1:0] product;
    logic [  SEG_FRAC_W:0] reciprocal;
    reciprocal = seg_reciprocal(fields, SEG_FRAC_W);
    product = SEG_FRAC_W'((SEG_FRAC_W + 1)'(value) * reciprocal);
    return fields == 4'd1 || (SEG_FRAC_W + 1)'(product) < reciprocal;
  endfunction

  // ================================================================
  // ELEMENT-WISE REQUESTS
  // ================================================================

  assign w_run = ag_state == AG_GEN && !ag_abort && !cur_contig;

  pv_lsu_walk u_walk (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .accept_i     (accept),
      .prep_i       (ag_state == AG_PREP),
      .prep2_i      (ag_state == AG_PREP2),
      .run_i        (w_run),
      .mid_i        (cur_mid),
      .tag_i        (cur_tag),
      .store_i      (cur_store),
      .eew_i        (cur_eew),
      .vd_i         (cur_vd),
      .evl_i        (cur_evl),
      .vstart_i     (cur_vstart),
      .svstart_i    (cur_svstart),
      .seg_i        (cur_seg),
      .nf_i         (cur_nf),
      .masked_i     (cur_masked),
      .indexed_i    (cur_indexed),
      .overlap_i    (cur_overlap),
      .stride_i     (cur_stride),
      .va_i         (cur_va),
      .stop_i       (stop_hit),
      .mask_i       (mask_bits),
      .mask_poison_i(mask_poison),
      .ix_valid_i   (ix_valid_i),
      .ix_va_i      (ix_va_i),
      .ix_poison_i  (ix_poison_i),
      .req_o        (w_req),
      .desc_o       (w_desc),
      .xl_va_o      (w_xl_va),
      .room_i       (emit_room),
      .pop_o        (w_pop),
      .drop_o       (w_drop),
      .va_o         (w_va),
      .end_o        (w_end),
      .end_limit_o  (w_end_limit),
      .end_stopped_o(w_end_stopped),
      .end_poison_o (w_end_poison)
  );

  // Request select
  always_comb begin
    emit_req       = 1'b0;
    go_end         = 1'b0;
    go_end_limit   = cur_evl;
    go_end_stopped = 1'b0;
    go_end_poison  = 1'b0;
    if (ag_state == AG_GEN && !ag_abort) begin
      if (cur_mburst) begin
        emit_req       = mb_req;
        go_end         = mb_end;
        go_end_limit   = mb_end_limit;
        go_end_stopped = mb_end_stopped;
        go_end_poison  = mb_end_poison;
      end else if (cur_contig) begin
        if (stop_hit && c_stop_ok) begin
          go_end         = 1'b1;
          go_end_limit   = VL_W'(ro_cur >> cur_eew);
          go_end_stopped = 1'b1;
        end else if (!(stop_hit && cur_seg && !chk_done)) begin
          emit_req = 1'b1;
          go_end   = emit_room && c_last;
        end
      end else begin
        emit_req       = w_req;
        go_end         = w_end;
        go_end_limit   = w_end_limit;
        go_end_stopped = w_end_stopped;
        go_end_poison  = w_end_poison;
      end
    end
  end

  // Mask poison of a store drops the element and is logged once per instruction.
  assign mp_start = ((w_drop && !mp_valid) || mb_drop_ack) && !mp_logged;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mp_valid <= 1'b0;
    end else if (mp_start) begin
      mp_valid <= 1'b1;
    end else if (mp_valid && mp_ready_i) begin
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
      mp_rec.addr <= cur_mburst ? mb_drop_va : w_va;
      mp_rec.irq  <= 1'b1;
    end
  end

  assign mp_valid_o = mp_valid;
  assign mp_rec_o = mp_rec;

  // ================================================================
  // EMISSION TO TRANSLATION
  // ================================================================

  // A masked store ends only after its drop record has been started
  assign emit_end = ag_state == AG_END && !mb_drop_pend;
  assign emit_desc = emit_end ? end_token() : (cur_mburst ? mb_desc : cur_contig ? c_desc : w_desc);
  assign emit_room = !tq_full_i && (emit_end || xl_req_ready_i);
  assign emit_fire = (emit_req || emit_end) && emit_room && !cur_kill;

  function automatic lsu_desc_t end_token();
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

  assign xl_req_valid_o = emit_req && !tq_full_i && !cur_kill;
  assign xl_req_vaddr_o = cur_mburst ? mb_xl_va : cur_contig ? cur_va : w_xl_va;
  assign xl_req_bytes_o = cur_mburst ? mb_xl_bytes : cur_contig ? c_len : 8'(MEM_DB) - 8'(w_xl_va[BEAT_W-1:0]);
  assign xl_req_store_o = cur_store;
  assign xl_req_slot_o = SLOT_W'(cur_mid);

  // INDEX FETCH
  assign ix_run_o = cur_indexed && !squash_valid_i &&
      (ag_state == AG_PREP || ag_state == AG_PREP2 || ag_state == AG_GEN);
  assign ix_pop_o = cur_indexed && w_pop;

  assign emit_fire_o = emit_fire;
  assign emit_desc_o = emit_desc;

  logic unused_agen;
  assign unused_agen = ^{nu};

endmodule
