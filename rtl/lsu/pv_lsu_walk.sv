// Element walker of the address generator, which sends one request per element or per run of fields in one beat.
module pv_lsu_walk
  import pv_pkg::*;
  import pv_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    // INSTRUCTION
    input logic             accept_i,
    input logic             prep_i,     // start element known
    input logic             prep2_i,    // start address known
    input logic             run_i,
    input logic [MID_W-1:0] mid_i,
    input logic [TAG_W-1:0] tag_i,
    input logic             store_i,
    input logic [      1:0] eew_i,
    input logic [      4:0] vd_i,
    input logic [ VL_W-1:0] evl_i,      // counted in fields
    input logic [ VL_W-1:0] vstart_i,   // counted in fields
    input logic [ VL_W-1:0] svstart_i,  // counted in segments
    input logic             seg_i,
    input logic [      2:0] nf_i,
    input logic             masked_i,
    input logic             indexed_i,
    input logic             overlap_i,
    input logic [ VA_W-1:0] stride_i,
    input logic [ VA_W-1:0] va_i,
    input logic             stop_i,

    // MASK
    input logic [       VLMAX_MAX-1:0] mask_i,
    input logic [VLMAX_MAX/MASK_W-1:0] mask_poison_i,

    // ELEMENT ADDRESSES OF INDEXED ACCESSES
    input logic            ix_valid_i,
    input logic [VA_W-1:0] ix_va_i,
    input logic            ix_poison_i,

    // REQUESTS
    output logic                 req_o,
    output lsu_desc_t            desc_o,
    output logic      [VA_W-1:0] xl_va_o,
    input  logic                 room_i,
    output logic                 pop_o,          // an element or field is done
    output logic                 drop_o,         // a store element dropped for mask poison
    output logic      [VA_W-1:0] va_o,           // address of the current element
    output logic                 end_o,
    output logic      [VL_W-1:0] end_limit_o,
    output logic                 end_stopped_o,
    output logic                 end_poison_o
);

  // ================================================================
  // DECLARATIONS
  // ================================================================

  // Cursor
  logic [3:0] elem_bytes;
  logic [VL_W-1:0] elem;
  logic [2:0] field;
  logic [VL_W-1:0] segment;
  logic [VA_W-1:0] cur_va;  // next element of a strided or unit-stride access
  logic [VA_W-1:0] seg_va;
  logic seg_start;
  logic [VL_W-2:0] mask_elem;

  // Element pieces
  logic [VA_W-1:0] el_va;
  logic part;
  logic [VA_W-1:0] half_va;
  logic [BEAT_W-1:0] e_off;
  logic e_split;
  logic [2:0] p_lo;
  logic [3:0] p_hi;
  logic [VA_W-1:0] p_va;
  logic e_active;
  logic e_poisoned;

  // Open request
  logic ov;
  logic join_ok;
  logic [VA_W-BEAT_W-1:0] o_beat;
  logic [VA_W-1:0] o_pva;
  logic [VA_W-1:0] o_va0;
  logic [ELEM_W-1:0] o_e0;
  logic [ELEM_W-1:0] o_e1;
  logic [2:0] o_flo;
  logic [3:0] o_lhi;

  // Step
  logic req;
  logic e_step;
  logic e_open;
  logic e_join;
  logic e_close;
  logic done;
  logic [VL_W-1:0] end_limit;
  logic end_stopped;
  logic end_poison;

  // ================================================================
  // ELEMENT PIECES
  // ================================================================

  assign elem_bytes = 4'd1 << eew_i;

  // An element that crosses a beat is split into two pieces, each translated
  // on its own, so a page-straddling element gets one translation per page.
  assign el_va = indexed_i ? ix_va_i : cur_va;
  assign e_off = el_va[BEAT_W-1:0];
  assign e_split = !part && (7'(e_off) + 7'(elem_bytes)) > 7'(MEM_DB);
  assign p_lo = part ? 3'(7'(MEM_DB) - 7'(e_off)) : 3'd0;
  assign p_hi = e_split ? 4'(7'(MEM_DB) - 7'(e_off)) : elem_bytes;
  assign p_va = part ? half_va : el_va;
  assign mask_elem = seg_i ? segment[VL_W-2:0] : elem[VL_W-2:0];
  assign e_poisoned = masked_i && mask_poison_i[mask_elem[VL_W-2:$clog2(MASK_W)]];
  assign e_active = !masked_i || (mask_i[mask_elem] && !e_poisoned);
  assign seg_start = field == '0;

  // A request never joins two segments, so the walkers step its elements one
  // field apart. Indexed elements join only as fields of one segment, because
  // separate indices may repeat or straddle.
  assign join_ok    = ov && p_va[VA_W-1:BEAT_W] == o_beat && !part && o_lhi == elem_bytes
                   && ELEM_W'(elem) == o_e1 + 1'b1 && !overlap_i && !(seg_i && seg_start)
                   && (!indexed_i || seg_i);

  always_comb begin
    desc_o          = '0;
    desc_o.mid      = mid_i;
    desc_o.tag      = tag_i;
    desc_o.store    = store_i;
    desc_o.contig   = 1'b0;
    desc_o.eew      = eew_i;
    desc_o.vd       = vd_i;
    desc_o.beats    = 3'd1;
    desc_o.bo_first = o_pva[BEAT_W-1:0];
    desc_o.ro_lo    = (RO_W'(o_e0) << eew_i) + RO_W'(o_flo);
    desc_o.ro_hi    = (RO_W'(o_e1) << eew_i) + RO_W'(o_lhi);
    desc_o.e_first  = o_e0;
    desc_o.e_last   = o_e1;
    desc_o.first_lo = o_flo;
    desc_o.last_hi  = o_lhi;
    desc_o.front    = (o_lhi == elem_bytes) ? VL_W'(o_e1) + 1'b1 : VL_W'(o_e1);
    desc_o.va       = o_va0;
    desc_o.tval     = o_va0;
  end

  // ================================================================
  // ELEMENT STEP
  // ================================================================

  // At most one request leaves per cycle
  always_comb begin
    req         = 1'b0;
    e_step      = 1'b0;
    e_open      = 1'b0;
    e_join      = 1'b0;
    e_close     = 1'b0;
    done        = 1'b0;
    end_limit   = evl_i;
    end_stopped = 1'b0;
    end_poison  = 1'b0;
    if (run_i) begin
      // A stop that meets the end of the walk is not taken, because every
      // request has been issued by then and the access retires as done.
      if (stop_i && !part && seg_start && elem < evl_i) begin
        if (ov) begin
          req = 1'b1;
          e_close = room_i;
        end else begin
          done        = 1'b1;
          end_limit   = elem;
          end_stopped = 1'b1;
        end
      end else if (elem >= evl_i) begin
        if (ov) begin
          req = 1'b1;
          e_close = room_i;
        end else begin
          done = 1'b1;
        end
      end else if (e_poisoned && !store_i && !part && seg_start) begin
        // The mask bits of a poisoned chunk are unknown, so a load traps at
        // its first element instead of skipping it as inactive.
        if (ov) begin
          req = 1'b1;
          e_close = room_i;
        end else begin
          done       = 1'b1;
          end_limit  = elem;
          end_poison = 1'b1;
        end
      end else if (indexed_i && !part && !ix_valid_i) begin
        req = ov;
        e_close = ov && room_i;
      end else if (!e_active) begin
        req = ov;
        e_close = ov && room_i;
        e_step = !ov || room_i;
      end else if (indexed_i && !part && ix_poison_i) begin
        // A poisoned index word cannot become an address, so the access traps
        // at this element, load or store.
        if (ov) begin
          req = 1'b1;
          e_close = room_i;
        end else begin
          done       = 1'b1;
          end_limit  = elem;
          end_poison = 1'b1;
        end
      end else if (join_ok) begin
        e_join = 1'b1;
        e_step = 1'b1;
      end else begin
        req = ov;
        e_open = !ov || room_i;
        e_step = !ov || room_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || accept_i) begin
      ov   <= 1'b0;
      part <= 1'b0;
    end else if (run_i) begin
      if (e_open) ov <= 1'b1;
      else if (e_close) ov <= 1'b0;
      if (e_step) part <= e_split;
    end
  end

  // CURSOR
  always_ff @(posedge clk_i) begin
    if (prep_i) begin
      elem    <= vstart_i;
      field   <= '0;
      segment <= svstart_i;
    end else if (e_step && !e_split) begin
      elem <= elem + 1'b1;
      if (field != nf_i) begin
        field <= field + 1'b1;
      end else begin
        field   <= '0;
        segment <= segment + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep2_i) begin
      cur_va <= va_i;
      seg_va <= va_i;
    end else if (e_step && !e_split) begin
      cur_va <= (field != nf_i) ? cur_va + VA_W'(elem_bytes) : seg_va + stride_i;
      if (field == nf_i) seg_va <= seg_va + stride_i;
    end
    if (e_step && e_split) begin
      half_va <= {el_va[VA_W-1:BEAT_W] + 1'b1, BEAT_W'(0)};
    end
  end

  // OPEN REQUEST
  always_ff @(posedge clk_i) begin
    if (e_open) begin
      o_beat <= p_va[VA_W-1:BEAT_W];
      o_pva  <= p_va;
      o_va0  <= el_va;
      o_e0   <= ELEM_W'(elem);
      o_e1   <= ELEM_W'(elem);
      o_flo  <= p_lo;
      o_lhi  <= p_hi;
    end else if (e_join) begin
      o_e1  <= ELEM_W'(elem);
      o_lhi <= p_hi;
    end
  end

  assign req_o         = req;
  assign xl_va_o       = o_pva;
  assign pop_o         = e_step && !e_split;
  assign drop_o        = e_step && e_poisoned && store_i && elem < evl_i;
  assign va_o          = el_va;
  assign end_o         = done;
  assign end_limit_o   = end_limit;
  assign end_stopped_o = end_stopped;
  assign end_poison_o  = end_poison;

endmodule
