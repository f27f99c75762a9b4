// Store data reads, beat packing with byte strobes and store completion.
module pv_lsu_stpk
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic            clk_i,
    input logic            rst_i,
    input logic            squash_valid_i,
    input logic [MIDS-1:0] squash_mask_i,
    input logic [MIDS-1:0] live_i,          // id holds a window slot

    // REQUEST DESCRIPTORS
    input  logic                           desc_valid_i,
    input  logic                           desc_dead_i,
    input  lsu_desc_t                      desc_i,
    output logic                           desc_pop_o,
    input  logic      [MIDS-1:0][VA_W-1:0] ctx_stride_i,

    // GROUPS TO READ
    input  logic        range_valid_i,
    input  logic        range_dead_i,
    input  lsu_grange_t range_i,
    output logic        range_pop_o,

    // TRANSLATION PROGRESS
    input logic [MIDS-1:0][VL_W-1:0] front_i,
    input logic [MIDS-1:0]           final_i,

    // OPERAND READS
    // A read is taken into a request register and comes back as one event,
    // with data when it is alive.
    output logic              rd_valid_o,
    output logic [ MID_W-1:0] rd_mid_o,
    output logic [ GRP_W-1:0] rd_grp_o,
    output logic [LGRP_W-1:0] rd_lgrp_o,
    input  logic              rd_take_i,
    input  logic              rsp_valid_i,
    input  logic              rsp_alive_i,
    input  logic [ MID_W-1:0] rsp_mid_i,
    input  logic [LGRP_W-1:0] rsp_lgrp_i,
    input  logic [  DLEN-1:0] rsp_data_i,
    input  logic [ LANES-1:0] rsp_poison_i,

    // STORE DATA
    output logic              sd_valid_o,
    input  logic              sd_ready_i,
    output logic [MEM_DW-1:0] sd_data_o,
    output logic [MEM_DB-1:0] sd_strb_o,
    output logic [ELEM_W-1:0] sd_elem_last_o,
    output logic              sd_last_o,
    output logic [ MID_W-1:0] sd_mid_o,

    pv_cpl_if.fu cpl,

    // POISON LOG
    output logic     err_valid_o,
    output err_rec_t err_rec_o,
    input  logic     err_ready_i
);

  localparam int GQ_DEPTH = 6;  // a read is counted from its take to its data, four cycles
  localparam int LANE_B = LANE_W / 8;
  localparam int GQ_CNT_W = $clog2(GQ_DEPTH + 1);

  typedef struct packed {
    logic [LGRP_W-1:0] grp;
    logic [DLEN-1:0]   data;
    logic [LANES-1:0]  poison;
  } group_t;

  typedef enum logic [1:0] {
    SRC_NONE,
    SRC_LO,
    SRC_HI,
    SRC_GQ
  } win_src_e;

  typedef struct packed {
    logic [MEM_DW-1:0] data;
    logic [MEM_DB-1:0] strb;
    logic [ELEM_W-1:0] elem_last;
    logic              last;
  } beat_t;

  function automatic logic [MEM_DB-1:0] rotate_bits(input logic [MEM_DB-1:0] bits,
                                                    input logic [MEM_BEAT_OFS_W-1:0] amount);
    logic [MEM_DB-1:0] result;
    for (int j = 0; j < MEM_DB; j++) begin
      result[j] = bits[(j+int'(amount))%MEM_DB];
    end
    return result;
  endfunction

  // ================================================================
  // STORE DATA READS
  // ================================================================

  logic                  sr_active;
  logic   [   MID_W-1:0] sr_mid;
  logic   [    LGRP_W:0] sr_next;
  logic   [    LGRP_W:0] sr_from;
  logic   [GQ_CNT_W-1:0] sr_inflight;
  logic   [  LGRP_W-1:0] rd_lgrp;
  logic                  rsp_take;

  logic                  gq_push;
  group_t                gq_in;
  group_t                gq_head;
  logic                  gq_full;
  logic                  gq_empty;
  logic                  gq_dead;
  logic                  gq_pop;
  logic   [   MID_W-1:0] gq_mid;
  logic   [GQ_CNT_W-1:0] gq_count;
  logic                  unused_gq;

  logic                  range_req;

  assign range_req = range_valid_i && !range_dead_i && !range_i.is_end && live_i[range_i.mid];
  assign sr_from    = (sr_active && sr_next > {1'b0, range_i.grp_lo}) ? sr_next
                                                                      : {1'b0, range_i.grp_lo};
  assign rd_lgrp = sr_from[LGRP_W-1:0];
  assign rd_valid_o = range_req && sr_from <= {1'b0, range_i.grp_hi}
                   && (sr_inflight + gq_count) < GQ_CNT_W'(GQ_DEPTH) && !squash_valid_i;
  assign rd_mid_o = range_i.mid;
  assign rd_lgrp_o = rd_lgrp;
  assign rd_grp_o = GRP_W'(GRP_W'(range_i.vd) * GRP_W'(GROUPS_PER_REG)) + GRP_W'(rd_lgrp);

  assign range_pop_o = range_valid_i
                    && (range_dead_i || range_i.is_end
                        || sr_from > {1'b0, range_i.grp_hi}
                        || (rd_take_i && sr_from == {1'b0, range_i.grp_hi}));

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      sr_active   <= 1'b0;
      sr_inflight <= '0;
    end else begin
      if ((range_valid_i && (range_dead_i || range_i.is_end))
          || (squash_valid_i && squash_mask_i[sr_mid])) begin
        sr_active <= 1'b0;
      end else if (rd_take_i) begin
        sr_active <= 1'b1;
      end
      sr_inflight <= sr_inflight + GQ_CNT_W'(rd_take_i) - GQ_CNT_W'(rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take_i) begin
      sr_next <= sr_from + 1'b1;
      sr_mid  <= range_i.mid;
    end
  end

  // Data of a read whose slot was squashed while in flight is dropped on arrival.
  assign unused_gq = gq_full;
  assign rsp_take = rsp_valid_i && rsp_alive_i && !(squash_valid_i && squash_mask_i[rsp_mid_i]);
  assign gq_push  = rsp_take;
  assign gq_in    = '{grp: rsp_lgrp_i, data: rsp_data_i, poison: rsp_poison_i};

  pv_lsu_qfifo #(
      .WIDTH($bits(group_t)),
      .DEPTH(GQ_DEPTH)
  ) u_gq (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .squash_valid_i(squash_valid_i),
      .squash_mask_i (squash_mask_i),
      .push_i        (gq_push),
      .push_mid_i    (rsp_mid_i),
      .push_data_i   (gq_in),
      .full_o        (gq_full),
      .pop_i         (gq_pop),
      .head_data_o   (gq_head),
      .head_mid_o    (gq_mid),
      .head_dead_o   (gq_dead),
      .empty_o       (gq_empty),
      .count_o       (gq_count)
  );

  // ================================================================
  // PACKER
  // ================================================================

  lsu_piece_t                piece;
  logic       [  ELEM_W-1:0] unused_piece_elem;
  logic       [    VA_W-1:0] unused_piece_va;
  logic       [         2:0] piece_beat;
  logic       [  MEM_DB-1:0] beat_act;
  logic       [  MEM_DB-1:0] take_act;
  logic                      beat_first;
  logic                      advance;
  logic                      restart;

  logic                      ip_valid;
  logic       [   MID_W-1:0] ip_mid;
  logic                      ip_kill;
  logic       [   MID_W-1:0] win_mid;
  logic                      win_kill;

  // Two-group window
  logic                      lo_valid;
  logic       [  LGRP_W-1:0] lo_grp;
  logic       [    DLEN-1:0] lo_data;
  logic       [   LANES-1:0] lo_poison;
  logic                      hi_valid;
  logic       [  LGRP_W-1:0] hi_grp;
  logic       [    DLEN-1:0] hi_data;
  logic       [   LANES-1:0] hi_poison;

  logic                      is_req;
  logic                      is_end;
  logic       [  LGRP_W-1:0] piece_grp;
  logic       [  BEAT_W-1:0] piece_pos;
  logic                      need_hi;
  win_src_e                  src_lo;
  win_src_e                  src_hi;
  logic                      gq_ok;
  logic                      win_ready;
  logic                      load_lo;
  group_t                    eff_lo;
  group_t                    eff_hi;
  logic       [  ELEM_W-1:0] piece_last;
  logic                      released;
  logic       [    VL_W-1:0] limit;
  logic       [    RO_W+2:0] clip_limit;

  logic       [  2*DLEN-1:0] win_data;
  logic       [2*DLEN_B-1:0] win_poison;
  logic       [  MEM_DW-1:0] take_data;
  logic       [  MEM_DB-1:0] take_keep;
  logic       [  MEM_DB-1:0] take_poison;
  logic       [  MEM_DW-1:0] place_data;
  logic       [  MEM_DB-1:0] place_strb;
  logic                      poison_drop;

  logic                      beat_open;
  logic       [  MEM_DW-1:0] beat_data;
  logic       [  MEM_DB-1:0] beat_strb;

  logic                      beat_ready;
  beat_t                     beat_out;

  logic                      end_cpl;
  logic                      cpl_pend;
  logic       [   MID_W-1:0] cpl_mid;

  pv_lsu_piece u_piece (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .desc_i      (desc_i),
      .stride_i    (ctx_stride_i[desc_i.mid]),
      .restart_i   (restart),
      .advance_i   (advance),
      .piece_o     (piece),
      .elem_o      (unused_piece_elem),
      .elem_va_o   (unused_piece_va),
      .beat_o      (piece_beat),
      .beat_first_o(beat_first)
  );

  // Nothing is written or completed before the instruction holds its slot
  assign is_req = desc_valid_i && !desc_dead_i && !desc_i.is_end && !squash_valid_i &&
      live_i[desc_i.mid];
  assign is_end = desc_valid_i && !desc_dead_i && desc_i.is_end && !squash_valid_i &&
      live_i[desc_i.mid];
  assign piece_grp = LGRP_W'(piece.ro >> BEAT_W);
  assign piece_pos = piece.ro[BEAT_W-1:0];
  assign need_hi = (7'(piece_pos) + 7'(piece.len)) > 7'(DLEN_B);
  assign gq_ok = !gq_empty && !gq_dead;

  // WINDOW
  // The queue head is used in the cycle it is needed, so aligned and misaligned
  // beats both pack at one per cycle.
  always_comb begin
    src_lo = SRC_NONE;
    if (lo_valid && lo_grp == piece_grp) src_lo = SRC_LO;
    else if (hi_valid && hi_grp == piece_grp) src_lo = SRC_HI;
    else if (gq_ok && gq_head.grp == piece_grp) src_lo = SRC_GQ;
    src_hi = SRC_NONE;
    if (need_hi) begin
      if (src_lo == SRC_LO && hi_valid && hi_grp == piece_grp + 1'b1) begin
        src_hi = SRC_HI;
      end else if ((src_lo == SRC_LO || src_lo == SRC_HI) && gq_ok
                   && gq_head.grp == piece_grp + 1'b1) begin
        src_hi = SRC_GQ;
      end
    end
  end

  always_comb begin
    case (src_lo)
      SRC_HI:  eff_lo = '{grp: hi_grp, data: hi_data, poison: hi_poison};
      SRC_GQ:  eff_lo = gq_head;
      default: eff_lo = '{grp: lo_grp, data: lo_data, poison: lo_poison};
    endcase
    eff_hi = (src_hi == SRC_GQ) ? gq_head : '{grp: hi_grp, data: hi_data, poison: hi_poison};
  end

  // A piece that needs two groups from the queue loads the first one and waits a cycle.
  assign win_ready = src_lo != SRC_NONE && (!need_hi || src_hi != SRC_NONE);
  assign load_lo = is_req && !win_ready && gq_ok && (src_lo == SRC_NONE || src_lo == SRC_GQ);
  assign gq_pop    = !gq_empty
                  && (gq_dead || load_lo || (advance && (src_lo == SRC_GQ || src_hi == SRC_GQ)));

  // Only elements that are translated may be packed, because a later fault or
  // stop can still cut the beat.
  assign piece_last = ELEM_W'((piece.ro + RO_W'(piece.len) - 1'b1) >> desc_i.eew);
  assign limit = front_i[desc_i.mid];
  assign released = final_i[desc_i.mid] || VL_W'(piece_last) < limit;
  assign clip_limit = (RO_W + 3)'(limit) << desc_i.eew;

  // A finished beat goes to the store buffer in the cycle it is packed, so
  // the buffer is the only queue between packing and W.
  assign beat_ready = is_req && win_ready && released;
  assign advance = beat_ready && (!piece.beat_end || sd_ready_i);
  assign restart = ip_kill || (desc_valid_i && desc_dead_i);
  assign ip_kill = squash_valid_i && ip_valid && squash_mask_i[ip_mid];
  assign win_kill = squash_valid_i && (lo_valid || hi_valid) && squash_mask_i[win_mid];

  // BYTE SELECTION
  // Inactive bytes of a masked burst keep their strobes low and are never
  // counted as poison drops.
  always_comb begin
    beat_act = '1;
    if (desc_i.masked) beat_act = MEM_DB'(desc_i.act >> (MEM_DB * int'(piece_beat)));
    take_act = rotate_enables(beat_act, piece.bo);
    win_data = {eff_hi.data, eff_lo.data};
    for (int l = 0; l < LANES; l++) begin
      win_poison[LANE_B*l+:LANE_B]        = {LANE_B{eff_lo.poison[l]}};
      win_poison[DLEN_B+LANE_B*l+:LANE_B] = {LANE_B{eff_hi.poison[l]}};
    end
    take_data   = MEM_DW'(win_data >> (8 * piece_pos));
    take_poison = MEM_DB'(win_poison >> piece_pos);
    for (int i = 0; i < MEM_DB; i++) begin
      take_keep[i] = (i < int'(piece.len)) && !take_poison[i] && take_act[i]
                  && ((RO_W + 3)'(piece.ro) + (RO_W + 3)'(i) < clip_limit);
    end
    poison_drop = 1'b0;
    for (int i = 0; i < MEM_DB; i++) begin
      if (i < int'(piece.len) && take_poison[i] && take_act[i]) poison_drop = 1'b1;
    end
    place_data = rotate_bytes(take_data, MEM_BEAT_OFS_W'(MEM_DB) - piece.bo);
    place_strb = rotate_bits(take_keep, MEM_BEAT_OFS_W'(MEM_DB) - piece.bo);
  end

  // BEAT ASSEMBLY
  always_comb begin
    beat_out.data = beat_data;
    beat_out.strb = beat_strb;
    if (beat_first || !beat_open) beat_out.strb = '0;
    for (int j = 0; j < MEM_DB; j++) begin
      if (place_strb[j]) begin
        beat_out.data[8*j+:8] = place_data[8*j+:8];
        beat_out.strb[j]      = 1'b1;
      end
    end
    beat_out.elem_last = piece_last;
    if (final_i[desc_i.mid] && VL_W'(piece_last) >= limit) begin
      beat_out.elem_last = (limit == '0) ? '0 : ELEM_W'(limit - 1'b1);
    end
    beat_out.last = piece.req_end;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || restart) begin
      beat_open <= 1'b0;
    end else if (advance) begin
      beat_open <= !piece.beat_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      beat_data <= beat_out.data;
      beat_strb <= beat_out.strb;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || ip_kill || win_kill || (is_end && end_cpl)) begin
      lo_valid <= 1'b0;
      hi_valid <= 1'b0;
      ip_valid <= 1'b0;
    end else begin
      if (advance) begin
        ip_valid <= 1'b1;
        lo_valid <= 1'b1;
        if (need_hi) hi_valid <= 1'b1;
        else if (src_lo != SRC_LO) hi_valid <= 1'b0;
      end else if (load_lo) begin
        lo_valid <= 1'b1;
        hi_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) ip_mid <= desc_i.mid;
    if (load_lo || (advance && (src_lo == SRC_GQ || src_hi == SRC_GQ))) win_mid <= gq_mid;
    if (advance) begin
      lo_grp    <= eff_lo.grp;
      lo_data   <= eff_lo.data;
      lo_poison <= eff_lo.poison;
    end else if (load_lo) begin
      lo_grp    <= gq_head.grp;
      lo_data   <= gq_head.data;
      lo_poison <= gq_head.poison;
    end
    if (advance && need_hi) begin
      hi_grp    <= eff_hi.grp;
      hi_data   <= eff_hi.data;
      hi_poison <= eff_hi.poison;
    end
  end

  assign sd_valid_o     = beat_ready && piece.beat_end;
  assign sd_data_o      = beat_out.data;
  assign sd_strb_o      = beat_out.strb;
  assign sd_elem_last_o = beat_out.elem_last;
  assign sd_last_o      = beat_out.last;
  assign sd_mid_o       = desc_i.mid;

  // ================================================================
  // POISON LOG
  // ================================================================

  // A second poisoned beat while a record waits is not logged.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      err_valid_o <= 1'b0;
    end else if (advance && poison_drop && !err_valid_o) begin
      err_valid_o <= 1'b1;
    end else if (err_ready_i) begin
      err_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && poison_drop && !err_valid_o) begin
      err_rec_o      <= '0;
      err_rec_o.kind <= ERR_POISON_ST;
      err_rec_o.vreg <= desc_i.vd + 5'(piece_grp >> $clog2(GROUPS_PER_REG));
      err_rec_o.tag  <= desc_i.tag;
      err_rec_o.addr <= desc_i.tval;
      err_rec_o.irq  <= 1'b1;
    end
  end

  // ================================================================
  // COMPLETION
  // ================================================================

  assign end_cpl    = is_end;
  assign desc_pop_o = (desc_valid_i && desc_dead_i) || (advance && piece.req_end) || end_cpl;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      cpl_pend <= 1'b0;
    end else begin
      cpl_pend <= end_cpl;
    end
  end

  assign cpl.valid = cpl_pend && !(squash_valid_i && squash_mask_i[cpl_mid]);

  always_ff @(posedge clk_i) begin
    if (end_cpl) begin
      cpl.cpl         <= '0;
      cpl.cpl.slot    <= SLOT_W'(desc_i.mid);
      cpl_mid         <= desc_i.mid;
      cpl.cpl.trap    <= desc_i.trap;
      cpl.cpl.stopped <= !desc_i.trap && desc_i.stopped;
      cpl.cpl.cause   <= desc_i.cause;
      cpl.cpl.tval    <= desc_i.tval;
      cpl.cpl.vstart  <= desc_i.limit;
    end
  end

endmodule
