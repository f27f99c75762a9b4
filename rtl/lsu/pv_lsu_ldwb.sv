// Load data alignment, register write-back and load completion.
module pv_lsu_ldwb
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic            clk_i,
    input logic            rst_i,
    input logic            squash_valid_i,
    input logic [MIDS-1:0] squash_mask_i,
    input logic [MIDS-1:0] live_i,          // id holds a window slot

    // DESCRIPTORS
    input  logic                           desc_valid_i,
    input  logic                           desc_dead_i,
    input  lsu_desc_t                      desc_i,
    output logic                           desc_pop_o,
    input  logic                           second_valid_i,
    input  logic                           second_dead_i,
    input  lsu_desc_t                      second_i,
    output logic                           pop_two_o,
    input  logic      [MIDS-1:0][VA_W-1:0] ctx_base_i,
    input  logic      [MIDS-1:0][VA_W-1:0] ctx_stride_i,

    // READ DATA
    input  logic              rdat_valid_i,
    input  logic [MEM_DW-1:0] rdat_data_i,
    input  logic              rdat_err_i,
    output logic              rdat_ready_o,

    // DATA RETURNED
    output logic              done_valid_o,
    output logic [SLOT_W-1:0] done_slot_o,

    pv_wb_if.fu  wb,
    pv_cpl_if.fu cpl
);

  localparam int PIECE_ELEMS = 4;  // strided elements of one beat written per cycle
  localparam int PIECE_ELEM_W = $clog2(PIECE_ELEMS);

  typedef struct packed {
    logic [GRP_W-1:0]  grp;
    logic [DLEN-1:0]   data;
    logic [DLEN_B-1:0] be;
  } wb_entry_t;

  lsu_piece_t              piece;
  logic       [ELEM_W-1:0] piece_elem;
  logic       [  VA_W-1:0] piece_va;
  logic       [       2:0] piece_beat;
  logic                    beat_first;
  logic                    advance;
  logic                    restart;

  // Instruction in progress
  logic                    ip_valid;
  logic       [ MID_W-1:0] ip_mid;
  logic                    ip_kill;

  // Accumulated group
  logic                    acc_valid;
  logic       [LGRP_W-1:0] acc_grp;
  logic       [  DLEN-1:0] acc_data;
  logic       [DLEN_B-1:0] acc_be;

  // First bus error
  logic                    err_seen;
  logic       [ELEM_W-1:0] err_elem;
  logic       [  VA_W-1:0] err_tval;

  logic       [LGRP_W-1:0] piece_grp;
  logic       [BEAT_W-1:0] piece_pos;
  logic       [MEM_DW-1:0] rot;
  logic       [BEAT_W-1:0] gap;  // stride less element size, modulo a beat
  logic       [       2:0] piece_lo;  // first byte taken of the first element
  logic       [DLEN_B-1:0] en_lo;
  logic       [DLEN_B-1:0] en_hi;
  logic       [MEM_DB-1:0] beat_act;  // memory bytes of active elements
  logic       [DLEN_B-1:0] act_pos;  // the same by group position
  logic       [MEM_DB-1:0] err_cand;
  logic       [MEM_DB-1:0] err_upto;
  logic       [BEAT_W-1:0] err_pos;
  logic       [  RO_W-1:0] err_ro;  // first active byte of the beat
  logic                    fills_group;
  logic                    jump;
  logic                    is_req;
  logic                    is_end;
  logic                    beat_err;
  logic                    skip;

  logic                    wb_push;
  wb_entry_t               wb_in;
  wb_entry_t               wb_head;
  logic                    wb_full;
  logic                    wb_empty;
  logic                    wb_dead;
  logic                    wb_pop;
  logic       [ MID_W-1:0] wb_mid;
  logic       [       1:0] wb_count;

  logic                    cpl_pend;
  logic                    end_fault;
  logic                    end_trim;
  logic                    end_hw_error;
  logic       [ MID_W-1:0] cpl_mid;
  logic       [       1:0] cpl_ahead;  // write-backs of the completing load still queued
  logic                    end_flush;
  logic                    end_cpl;
  logic                    end_early;  // end token taken with the last beat
  lsu_desc_t               end_desc;
  logic       [  VL_W-1:0] end_limit;
  logic       [  RO_W+2:0] clip_limit;
  logic       [DLEN_B-1:0] clip_be;

  pv_lsu_piece #(
      .ELEMS(PIECE_ELEMS)
  ) u_piece (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .desc_i      (desc_i),
      .stride_i    (ctx_stride_i[desc_i.mid]),
      .restart_i   (restart),
      .advance_i   (advance),
      .piece_o     (piece),
      .elem_o      (piece_elem),
      .elem_va_o   (piece_va),
      .beat_o      (piece_beat),
      .beat_first_o(beat_first)
  );

  // ================================================================
  // PIECE MERGE
  // ================================================================

  // Nothing is written or completed before the instruction holds its slot
  assign is_req = desc_valid_i && !desc_dead_i && !desc_i.is_end && !squash_valid_i &&
      live_i[desc_i.mid];
  assign is_end = desc_valid_i && !desc_dead_i && desc_i.is_end && !squash_valid_i &&
      live_i[desc_i.mid];
  assign piece_grp = LGRP_W'(piece.ro >> BEAT_W);
  assign piece_pos = piece.ro[BEAT_W-1:0];

  // Each element of a strided piece lies a gap further into the beat than
  // the one before, so it gets its own rotation. A register byte takes the
  // rotation of the element that holds it.
  assign gap = desc_i.contig ? '0 : BEAT_W'(ctx_stride_i[desc_i.mid]) - (BEAT_W'(1) << desc_i.eew);
  assign piece_lo = piece.ro[2:0] & 3'((4'd1 << desc_i.eew) - 4'd1);

  always_comb begin
    logic [PIECE_ELEMS-1:0][MEM_DW-1:0] rot_elem;
    for (int i = 0; i < PIECE_ELEMS; i++) begin
      rot_elem[i] = rotate_bytes(rdat_data_i, piece.bo - piece_pos + BEAT_W'(i) * gap);
    end
    for (int j = 0; j < DLEN_B; j++) begin
      rot[8*j+:8] = rot_elem[elem_of_byte(BEAT_W'(j))][8*j+:8];
    end
  end

  // Element of the piece that holds a group byte, the last one for any byte past it
  function automatic logic [PIECE_ELEM_W-1:0] elem_of_byte(input logic [BEAT_W-1:0] pos);
    logic [BEAT_W:0] offset;
    offset = ({1'b0, pos - piece_pos} + (BEAT_W + 1)'(piece_lo)) >> desc_i.eew;
    if (offset >= (BEAT_W + 1)'(PIECE_ELEMS)) return PIECE_ELEM_W'(PIECE_ELEMS - 1);
    return PIECE_ELEM_W'(offset);
  endfunction

  // MASKED BURSTS
  // Bytes of inactive elements in a masked burst are read but not written.
  always_comb begin
    beat_act = '1;
    if (desc_i.masked) beat_act = MEM_DB'(desc_i.act >> (MEM_DB * int'(piece_beat)));
    act_pos  = rotate_enables(beat_act, piece.bo - piece_pos);
    err_cand = beat_act & ({MEM_DB{1'b1}} << piece.bo);
    err_upto = err_cand;
    for (int s = 1; s < MEM_DB; s = s * 2) err_upto = err_upto | (err_upto << s);
    err_pos = '0;
    for (int j = 0; j < MEM_DB; j++) begin
      if (err_cand[j] && !(j > 0 && err_upto[j-1])) err_pos = err_pos | BEAT_W'(j);
    end
    err_ro = piece.ro + RO_W'(err_pos - piece.bo);
  end

  always_comb begin
    for (int j = 0; j < DLEN_B; j++) begin
      en_lo[j] = (j >= int'(piece_pos)) && (j < int'(piece_pos) + int'(piece.len)) && act_pos[j];
      en_hi[j] = (j + DLEN_B < int'(piece_pos) + int'(piece.len)) && act_pos[j];
    end
  end

  assign fills_group = (7'(piece_pos) + 7'(piece.len)) >= 7'(DLEN_B);
  assign beat_err = rdat_err_i && beat_first;
  assign skip = err_seen || beat_err;
  assign jump = acc_valid && !skip && (piece_grp != acc_grp);
  assign advance = is_req && rdat_valid_i && !wb_full && !jump;
  assign rdat_ready_o = advance && piece.beat_end && !rst_i;
  assign restart = ip_kill || (desc_valid_i && desc_dead_i);

  assign ip_kill = squash_valid_i && ip_valid && squash_mask_i[ip_mid];

  // ================================================================
  // END OF INSTRUCTION
  // ================================================================

  // An end token right behind the last request leaves in the cycle of the
  // last beat when that beat closes its group cleanly, so that the next load's
  // first beat does not wait a cycle and lose the stream past the buffer.
  assign end_early = advance && piece.req_end && second_valid_i && !second_dead_i &&
      second_i.is_end && second_i.mid == desc_i.mid && !skip && fills_group && !(|en_hi) &&
      (!cpl_pend || cpl_ahead == '0);
  assign end_desc = end_early ? second_i : desc_i;

  logic unused_end_desc;
  assign unused_end_desc = ^end_desc;

  // A read error ends the load at its token as well, clipped at the failing
  // element, and the beats of later elements are skipped until then. Commit
  // takes the trap from the queued status and may keep the slot, which must
  // not leave the window before the load's last descriptors have passed here.
  assign end_limit = (err_seen && (!end_desc.is_end || VL_W'(err_elem) < end_desc.limit)) ?
      VL_W'(err_elem) : end_desc.limit;
  assign clip_limit = (RO_W + 3)'(end_limit) << desc_i.eew;

  always_comb begin
    for (int j = 0; j < DLEN_B; j++) begin
      clip_be[j] = (((RO_W + 3)'(acc_grp) << $clog2(DLEN_B)) + (RO_W + 3)'(j)) < clip_limit;
    end
  end

  assign end_flush = is_end && acc_valid && !wb_full;
  // The end token leaves as soon as the last group is queued, so the next
  // load's beats are not held while that group waits for its grant.
  assign end_cpl = (is_end && !acc_valid && (!cpl_pend || cpl_ahead == '0)) || end_early;

  assign desc_pop_o = (desc_valid_i && desc_dead_i) || (advance && piece.req_end) || end_cpl;
  assign pop_two_o = end_early;

  // DATA RETURNED
  // The end token follows the last beat, so a clean load may commit here,
  // before its last groups are granted.
  always_ff @(posedge clk_i) begin
    if (rst_i) done_valid_o <= 1'b0;
    else done_valid_o <= end_cpl && !err_seen && !end_desc.trap && !end_desc.stopped;
  end

  always_ff @(posedge clk_i) begin
    if (end_cpl) done_slot_o <= SLOT_W'(desc_i.mid);
  end

  // ================================================================
  // STATE
  // ================================================================

  always_ff @(posedge clk_i) begin
    if (rst_i || ip_kill) begin
      ip_valid  <= 1'b0;
      acc_valid <= 1'b0;
      err_seen  <= 1'b0;
    end else begin
      if (advance) begin
        ip_valid <= !end_early;
        if (beat_err && !err_seen) err_seen <= 1'b1;
        if (!skip) acc_valid <= fills_group ? |en_hi : 1'b1;
      end else if (jump && !wb_full && is_req && rdat_valid_i) begin
        acc_valid <= 1'b0;
      end else if (end_flush) begin
        acc_valid <= 1'b0;
      end else if (end_cpl) begin
        ip_valid <= 1'b0;
        err_seen <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      ip_mid <= desc_i.mid;
      if (beat_err && !err_seen) begin
        err_elem <= desc_i.contig ? ELEM_W'(err_ro >> desc_i.eew) : piece_elem;
        err_tval <= desc_i.contig ? ctx_base_i[desc_i.mid] + VA_W'(elem_start(
            err_ro, desc_i.eew
        )) : piece_va;
      end
      if (!skip) begin
        for (int j = 0; j < DLEN_B; j++) begin
          if (fills_group) begin
            acc_data[8*j+:8] <= rot[8*j+:8];
            acc_be[j]        <= en_hi[j];
          end else if (en_lo[j]) begin
            acc_data[8*j+:8] <= rot[8*j+:8];
            acc_be[j]        <= 1'b1;
          end else if (!acc_valid) begin
            acc_be[j] <= 1'b0;
          end
        end
        acc_grp <= fills_group ? piece_grp + 1'b1 : piece_grp;
      end
    end
  end

  // ================================================================
  // WRITE-BACK QUEUE
  // ================================================================

  always_comb begin
    wb_push = 1'b0;
    wb_in = '{grp: '0, data: acc_data, be: acc_be};
    wb_in.grp = GRP_W'(GRP_W'(desc_i.vd) * GRP_W'(GROUPS_PER_REG)) + GRP_W'(acc_grp);
    if (advance && !skip && fills_group) begin
      wb_push   = 1'b1;
      wb_in.grp = GRP_W'(GRP_W'(desc_i.vd) * GRP_W'(GROUPS_PER_REG)) + GRP_W'(piece_grp);
      for (int j = 0; j < DLEN_B; j++) begin
        if (en_lo[j]) wb_in.data[8*j+:8] = rot[8*j+:8];
        wb_in.be[j] = en_lo[j] || (acc_valid && acc_be[j]);
      end
    end else if (jump && is_req && rdat_valid_i) begin
      wb_push = !wb_full;
    end else if (end_flush) begin
      wb_push  = 1'b1;
      wb_in.be = acc_be & clip_be;
    end
  end

  // The queue head is the write request register. A third entry lets a beat
  // stream go on past one refused grant.
  pv_lsu_qfifo #(
      .WIDTH   ($bits(wb_entry_t)),
      .DEPTH   (3),
      .HEAD_REG(1'b1)
  ) u_wbq (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(squash_valid_i),
      .squash_mask_i (squash_mask_i),
      .push_i        (wb_push && (wb_in.be != '0)),
      .push_mid_i    (desc_i.mid),
      .push_data_i   (wb_in),
      .full_o        (wb_full),
      .pop_i         (wb_pop),
      .head_data_o   (wb_head),
      .head_mid_o    (wb_mid),
      .head_dead_o   (wb_dead),
      .empty_o       (wb_empty),
      .count_o       (wb_count)
  );

  assign wb.valid  = !wb_empty && !wb_dead;
  assign wb.slot   = SLOT_W'(wb_mid);
  assign wb.grp    = wb_head.grp;
  assign wb.data   = wb_head.data;
  assign wb.be     = wb_head.be;
  assign wb.poison = '0;
  assign wb.last   = 1'b1;
  assign wb_pop    = !wb_empty && (wb_dead || wb.grant);

  logic unused_wb_mid;
  assign unused_wb_mid = wb_mid[MID_W-1];

  // ================================================================
  // COMPLETION
  // ================================================================

  // A completion still queued when its slot is squashed is dropped.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      cpl_pend  <= 1'b0;
      cpl_ahead <= '0;
    end else if (end_cpl) begin
      cpl_pend  <= 1'b1;
      cpl_ahead <= wb_count + 2'(wb_push && (wb_in.be != '0)) - 2'(wb_pop);
    end else if (cpl_pend) begin
      if (cpl_ahead == '0 || (squash_valid_i && squash_mask_i[cpl_mid])) begin
        cpl_pend <= 1'b0;
      end
      if (cpl_ahead != '0 && wb_pop) cpl_ahead <= cpl_ahead - 1'b1;
    end
  end

  assign cpl.valid = cpl_pend && cpl_ahead == '0 && !(squash_valid_i && squash_mask_i[cpl_mid]);

  // A fault-only-first load that faults past element 0 completes with vl
  // trimmed to the faulting element instead of trapping.
  assign end_fault = err_seen || end_desc.trap;
  assign end_hw_error = end_desc.trap && end_desc.cause == CAUSE_HW_ERROR &&
      end_limit == end_desc.limit;
  assign end_trim = end_desc.ff && end_fault && end_limit != '0 && !end_hw_error;

  always_ff @(posedge clk_i) begin
    if (end_cpl) begin
      cpl.cpl         <= '0;
      cpl.cpl.slot    <= SLOT_W'(desc_i.mid);
      cpl_mid         <= desc_i.mid;
      cpl.cpl.trap    <= end_fault && !end_trim;
      cpl.cpl.trim    <= end_trim;
      cpl.cpl.stopped <= !err_seen && !end_desc.trap && end_desc.stopped;
      cpl.cpl.cause   <= err_seen ? CAUSE_LD_ACCESS : end_desc.cause;
      cpl.cpl.tval    <= err_seen ? err_tval : end_desc.tval;
      cpl.cpl.vstart  <= end_limit;
    end
  end

endmodule
