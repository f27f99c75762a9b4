// Formats, operation codes and per-step controls of the floating-point unit.
package pv_fpu_pkg;
  import pv_pkg::*;

  // SIZES
  localparam int LANE_B = LANE_W / 8;
  localparam int STEP_ELEM_W = $clog2(DLEN) + 1;  // element position in a step, 0 to DLEN
  localparam int WBQ_DEPTH = 16;  // power of two, the queue pointers wrap
  localparam int WBQ_IDX_W = $clog2(WBQ_DEPTH);
  localparam int FMA_LATENCY = 4;
  localparam int HALVES = LANE_W / 32;  // FP32 elements per lane word

  // ROUNDING MODES
  localparam logic [2:0] RM_RNE = 3'd0;
  localparam logic [2:0] RM_RTZ = 3'd1;
  localparam logic [2:0] RM_RDN = 3'd2;
  localparam logic [2:0] RM_RUP = 3'd3;
  localparam logic [2:0] RM_RMM = 3'd4;

  // FFLAGS BITS
  localparam int FLAG_NX = 0;
  localparam int FLAG_UF = 1;
  localparam int FLAG_OF = 2;
  localparam int FLAG_DZ = 3;
  localparam int FLAG_NV = 4;

  // CANONICAL VALUES
  localparam logic [31:0] QNAN_S = 32'h7fc0_0000;
  localparam logic [63:0] QNAN_D = 64'h7ff8_0000_0000_0000;
  localparam logic [31:0] ONE_S = 32'h3f80_0000;
  localparam logic [63:0] ONE_D = 64'h3ff0_0000_0000_0000;

  // UNPACKED OPERANDS
  // The significand carries its integer bit. A subnormal has exponent 1 and
  // integer bit 0, and the multiplier front end normalizes it.
  typedef struct packed {
    logic           sign;
    logic [7:0]     exp;
    logic [23:0]    sig;
    logic           zero;
    logic infinite;
    logic           nan;
    logic           snan;
  } fps_t;

  typedef struct packed {
    logic           sign;
    logic [10:0]    exp;
    logic [52:0]    sig;
    logic           zero;
    logic infinite;
    logic           nan;
    logic           snan;
  } fpd_t;

  function automatic fps_t unpack_s(input logic [31:0] bits);
    fps_t value;
    value.sign = bits[31];
    value.exp = (bits[30:23] == '0) ? 8'd1 : bits[30:23];
    value.sig = {bits[30:23] != '0, bits[22:0]};
    value.zero = (bits[30:0] == '0);
    value.infinite = (bits[30:23] == '1) && (bits[22:0] == '0);
    value.nan = (bits[30:23] == '1) && (bits[22:0] != '0);
    value.snan = value.nan && !bits[22];
    return value;
  endfunction

  function automatic fpd_t unpack_d(input logic [63:0] bits);
    fpd_t value;
    value.sign = bits[63];
    value.exp = (bits[62:52] == '0) ? 11'd1 : bits[62:52];
    value.sig = {bits[62:52] != '0, bits[51:0]};
    value.zero = (bits[62:0] == '0);
    value.infinite = (bits[62:52] == '1) && (bits[51:0] == '0);
    value.nan = (bits[62:52] == '1) && (bits[51:0] != '0);
    value.snan = value.nan && !bits[51];
    return value;
  endfunction

  // FP32 operand of a widening operation, rebiased to the FP64 range. It is
  // exact, because the FMA front end normalizes a subnormal significand.
  function automatic fpd_t widen_s(input logic [31:0] bits);
    fps_t narrow;
    fpd_t value;
    narrow         = unpack_s(bits);
    value.sign     = narrow.sign;
    value.exp      = 11'(narrow.exp) + 11'd896;
    value.sig      = {narrow.sig, 29'd0};
    value.zero     = narrow.zero;
    value.infinite = narrow.infinite;
    value.nan      = narrow.nan;
    value.snan     = narrow.snan;
    return value;
  endfunction

  // An FP32 scalar whose upper word is not all ones reads as the canonical NaN.
  function automatic logic [31:0] unbox_s(input logic [63:0] bits);
    return (bits[63:32] == '1) ? bits[31:0] : QNAN_S;
  endfunction

  // OPERATION CLASSES
  typedef enum logic [2:0] {
    CLS_FMA  = 3'd0,
    CLS_MISC = 3'd1,
    CLS_CVT  = 3'd2,
    CLS_DIV  = 3'd3,
    CLS_REC7 = 3'd4
  } fp_class_e;

  typedef enum logic [3:0] {
    FOP_MIN,
    FOP_MAX,
    FOP_SGNJ,
    FOP_SGNJN,
    FOP_SGNJX,
    FOP_CLASS,
    FOP_MERGE,
    FOP_MOVB,
    FOP_FEQ,
    FOP_FNE,
    FOP_FLT,
    FOP_FLE,
    FOP_FGT,
    FOP_FGE
  } misc_op_e;

  // FMA operand sources: X is vs2, Y is vs1 or the scalar, Z the old vd.
  typedef enum logic [1:0] {
    SRC_X   = 2'd0,
    SRC_Y   = 2'd1,
    SRC_Z   = 2'd2,
    SRC_ONE = 2'd3
  } fma_src_e;

  // INSTRUCTION CONTROLS
  typedef struct packed {
    fp_class_e       cls;
    misc_op_e        fop;
    fma_src_e        a_src;
    fma_src_e        b_src;
    fma_src_e        c_src;
    logic            neg_prod;
    logic            neg_add;
    logic            no_add;
    logic            fp64;        // operation runs at FP64
    logic            widen;       // destination is 2 x SEW
    logic            narrow;      // vs2 is 2 x SEW, destination written in halves
    logic [4:0]      cvt_op;      // vs1 field of a conversion
    logic            sqrt;        // square root, or the reciprocal square-root estimate
    logic [1:0]      sew;
    logic            x_narrow;    // vs2 is SEW and widened
    logic            y_narrow;    // vs1 or the scalar is SEW and widened
    logic [1:0]      lew;         // lane element width, log2 bytes
    logic [1:0]      vs1_factor;
    logic [1:0]      vs2_factor;
    logic            vs1_vec;
    logic            vs2_vec;
    logic            vd_read;     // old destination is an FMA operand
    logic            mask_dst;
    logic            use_mask;
    logic            mask_wen;
    logic [2:0]      rm;
    logic [XLEN-1:0] scalar;
  } fpu_ctl_t;

  typedef struct packed {
    fpu_ctl_t               ctl;
    logic [SLOT_W-1:0]      slot;
    logic [4:0]             vd;
    logic [4:0]             vs1;
    logic [4:0]             vs2;
    logic                   empty;
    logic                   late_last;
    logic [ELEM_W-1:0]      first_step;
    logic [ELEM_W-1:0]      final_step;
    logic [STEP_ELEM_W-1:0] first_lo;
    logic [STEP_ELEM_W-1:0] final_hi;
    logic [3:0]             elem_log;
    logic [2:0]             mask_grp_log;
  } fpu_insn_t;

  typedef struct packed {
    fpu_ctl_t               ctl;
    logic [SLOT_W-1:0]      slot;
    logic [WBQ_IDX_W-1:0]   entry;
    logic [2:0]             vs1_part;
    logic [2:0]             vs2_part;
    logic [STEP_ELEM_W-1:0] lo;
    logic [STEP_ELEM_W-1:0] hi;
    logic [3:0]             elem_log;
    logic [5:0]             mask_idx;
    logic [GRP_W-1:0]       grp;
    logic                   half;        // upper half of a narrowing destination group
    logic                   first;
    logic                   final_step;
    logic                   grp_start;
    logic                   wr;
    logic                   last;
    logic                   credit;
  } fpu_step_t;

  typedef struct packed {
    logic [GRP_W-1:0]  grp;
    logic [DLEN-1:0]   data;
    logic [DLEN_B-1:0] be;
    logic [LANES-1:0]  poison;
    logic              last;
    logic [4:0]        fflags;
  } fpu_wb_t;

endpackage
