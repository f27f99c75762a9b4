// Descriptors passed along the address pipeline of the load-store unit.
package pv_lsu_pkg;
  import pv_pkg::*;

  localparam int RO_W = $clog2(
      8 * VLEN / 8
  ) + 1;  // byte offset in a register group, one past the end
  localparam int LGRP_W = $clog2(8 * GROUPS_PER_REG);  // group within a register group
  localparam int BEAT_W = MEM_BEAT_OFS_W;  // a beat and a group have the same size
  localparam int CHUNK_B = AXI_MAX_BEATS * MEM_DB;  // longest burst
  localparam int CHUNK_W = $clog2(CHUNK_B);
  localparam int MCHUNK_W = $clog2(VLMAX_MAX / MASK_W);  // mask chunk of one operand response

  // Memory instruction taken at dispatch
  typedef struct packed {
    logic [MID_W-1:0]  mid;
    logic [TAG_W-1:0]  tag;
    logic              store;
    mop_e              mop;
    logic [4:0]        umop;
    logic              vm;
    logic [4:0]        vd;
    logic [2:0]        nf;
    logic [2:0]        eew;      // data EEW, SEW for indexed accesses
    logic [1:0]        ieew;     // index EEW
    logic [4:0]        vs2;      // index register
    logic [VL_W-1:0]   vl;
    logic [ELEM_W-1:0] vstart;
    logic [XLEN-1:0]   rs1_val;
    logic [XLEN-1:0]   rs2_val;
  } lsu_entry_t;

  // A request covers beats of one page. It is either a contiguous run of body
  // bytes (unit-stride, whole-register) or a run of consecutive elements that
  // share one beat. An end token closes an instruction.
  typedef struct packed {
    logic is_end;
    logic [MID_W-1:0] mid;
    logic [TAG_W-1:0] tag;
    logic store;
    logic contig;
    logic [1:0] eew;
    logic [4:0] vd;
    // request
    logic [2:0] beats;
    logic [BEAT_W-1:0] bo_first;  // first body byte in the first beat
    logic [BEAT_W:0] end_last;  // one past the last body byte in the last beat
    logic [RO_W-1:0] ro_lo;  // register offset of the first byte
    logic [RO_W-1:0] ro_hi;  // register offset one past the last byte
    logic [ELEM_W-1:0] e_first;
    logic [ELEM_W-1:0] e_last;
    logic [2:0] first_lo;  // element-wise: first byte taken of e_first
    logic [3:0] last_hi;  // element-wise: one past the last byte taken of e_last
    logic [VL_W-1:0] front;  // elements below this are translated once this request is
    logic [VA_W-1:0] va;  // element-wise: address of e_first; end: base address
    logic [VA_W-1:0] tval;  // address of the first element, reported on a fault
    logic masked;  // contiguous: only the bytes set in act belong to active elements
    logic [CHUNK_B-1:0] act;  // per byte of the request's beats, from its first beat
    // end token
    logic [VL_W-1:0] limit;  // first element not done
    logic stopped;
    logic trap;
    logic ff;  // fault-only-first: a fault past element 0 trims vl
    logic [5:0] cause;
  } lsu_desc_t;

  // Groups of store data a request needs
  typedef struct packed {
    logic              is_end;
    logic [MID_W-1:0]  mid;
    logic [4:0]        vd;
    logic [LGRP_W-1:0] grp_lo;
    logic [LGRP_W-1:0] grp_hi;
  } lsu_grange_t;

  // Operand reads of the load-store unit, tagged through the request register
  typedef enum logic [1:0] {
    RD_MASK,
    RD_INDEX,
    RD_FILL,   // field group of a segment store
    RD_PASS    // store data group of any other store
  } lsu_rd_kind_e;

  typedef struct packed {
    lsu_rd_kind_e        kind;
    logic [MID_W-1:0]    mid;
    logic [LGRP_W-1:0]   lgrp;   // store data group within its register group
    logic [MCHUNK_W-1:0] chunk;  // mask chunk
  } lsu_rd_step_t;

  // One piece of a beat: bytes [bo, bo+len) of the beat hold register bytes [ro, ro+len)
  typedef struct packed {
    logic [BEAT_W-1:0] bo;
    logic [RO_W-1:0]   ro;
    logic [BEAT_W:0]   len;
    logic              beat_end;  // last piece of its beat
    logic              req_end;   // last piece of its request
  } lsu_piece_t;

  // Register offset of the first byte of the element holding byte ro
  function automatic logic [RO_W-1:0] elem_start(input logic [RO_W-1:0] ro, input logic [1:0] eew);
    return (ro >> eew) << eew;
  endfunction

  function automatic logic [MEM_DB-1:0] rotate_enables(input logic [MEM_DB-1:0] bits,
                                                       input logic [MEM_BEAT_OFS_W-1:0] amount);
    logic [MEM_DB-1:0] result;
    for (int j = 0; j < MEM_DB; j++) begin
      result[j] = bits[(j+int'(amount))%MEM_DB];
    end
    return result;
  endfunction

  // SEGMENT ARITHMETIC
  // Quotients by a field count of 2 to 8 are taken as a product with a
  // rounded-up reciprocal, which is exact for the dividend widths used here.
  localparam int SEG_FRAC_W = 16;  // dividends below 2048
  localparam int SGRP_FRAC_W = 8;  // dividends below 32

  function automatic logic [SEG_FRAC_W:0] seg_reciprocal(input logic [3:0] fields,
                                                         input int frac_w);
    logic [SEG_FRAC_W:0] result;
    result = '0;
    for (int n = 2; n <= 8; n++) begin
      if (int'(fields) == n) result = (SEG_FRAC_W + 1)'(((1 << frac_w) / n) + 1);
    end
    return result;
  endfunction

  // Segment of an element counted in fields
  function automatic logic [ELEM_W-1:0] seg_index(input logic [ELEM_W:0] elem,
                                                  input logic [3:0] fields);
    logic [ELEM_W+SEG_FRAC_W+1:0] product;
    product = (ELEM_W + SEG_FRAC_W + 2)'(elem) *
        (ELEM_W + SEG_FRAC_W + 2)'(seg_reciprocal(fields, SEG_FRAC_W));
    return ELEM_W'(product >> SEG_FRAC_W);
  endfunction

  function automatic logic [RO_W-1:0] times_fields(input logic [RO_W-1:0] value,
                                                   input logic [3:0] fields);
    logic [RO_W-1:0] result;
    result = '0;
    for (int b = 0; b < 4; b++) begin
      if (fields[b]) result = result + (value << b);
    end
    return result;
  endfunction

  function automatic logic [MEM_DW-1:0] rotate_bytes(input logic [MEM_DW-1:0] data,
                                                     input logic [MEM_BEAT_OFS_W-1:0] amount);
    logic [MEM_DW-1:0] result;
    for (int j = 0; j < MEM_DB; j++) begin
      result[8*j+:8] = data[8*((j+int'(amount))%MEM_DB)+:8];
    end
    return result;
  endfunction

endpackage
