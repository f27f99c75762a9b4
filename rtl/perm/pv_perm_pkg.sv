// Operation codes, decoded instruction and per-step records of the permute unit.
package pv_perm_pkg;
  import pv_pkg::*;

  // SIZES
  localparam int DLEN_B_LOG = $clog2(DLEN_B);
  localparam int DLEN_LOG = $clog2(DLEN);
  localparam int LANE_B = LANE_W / 8;
  localparam int LANE_B_LOG = $clog2(LANE_B);
  localparam int RED_W = ELEN;  // reduction arithmetic width
  localparam int TREE_LEVELS = DLEN_B_LOG;
  localparam int WBQ_DEPTH = 8;
  localparam int WBQ_IDX_W = $clog2(WBQ_DEPTH);
  localparam int POS_W = DLEN_LOG + 1;  // element or bit position in a step, 0 to DLEN
  localparam int IDX_W = VL_W + 2;  // group counters, signed, with room for slide offsets
  localparam int HALVES = LANE_W / 32;  // FP32 elements in a lane word
  localparam int FADD_STAGES = 4;  // lane adder latency, also the partial values per stream
  localparam int FRED_DEPTH = 4;  // FP reduction group buffer
  localparam int FRED_CREDIT_W = $clog2(FRED_DEPTH + 1);

  // OPERATIONS
  typedef enum logic [3:0] {
    POP_NONE,
    POP_SLIDEUP,
    POP_SLIDEDN,
    POP_GATHER,
    POP_COMPRESS,
    POP_RED,
    POP_CPOP,
    POP_FIRST,
    POP_MSET,      // vmsbf, vmsif, vmsof
    POP_IOTA,
    POP_ID,
    POP_MV_XS,     // vmv.x.s, vfmv.f.s
    POP_MV_SX      // vmv.s.x, vfmv.s.f
  } perm_op_e;

  // Reduction functions in the order of the OPM funct6 low bits
  typedef enum logic [2:0] {
    RED_SUM  = 3'd0,
    RED_AND  = 3'd1,
    RED_OR   = 3'd2,
    RED_XOR  = 3'd3,
    RED_MINU = 3'd4,
    RED_MIN  = 3'd5,
    RED_MAXU = 3'd6,
    RED_MAX  = 3'd7
  } red_fn_e;

  // Lane adder operations
  typedef enum logic [1:0] {
    FADD_ADD,
    FADD_MIN,
    FADD_MAX
  } fadd_op_e;

  // vs1 field of VMUNARY0, low bits
  typedef enum logic [1:0] {
    MSET_SBF = 2'd1,
    MSET_SOF = 2'd2,
    MSET_SIF = 2'd3
  } mset_fn_e;

  // INSTRUCTION CONTROLS
  // Widths are log2 of bytes. Positions count elements, or bits for mask operands.
  typedef struct packed {
    perm_op_e        op;
    logic [1:0]      sew;
    logic [3:0]      elem_log;    // log2 of elements (or mask bits) per step
    logic            masked;
    logic            one;         // vslide1up, vslide1down and FP forms
    logic            fp;          // NaN-boxed scalar in or out
    logic            ei16;
    logic            index_vec;   // gather index from vs1
    red_fn_e         red_fn;
    logic            red_signed;  // elements are sign-extended
    logic            widen;
    logic            fp_red;      // FP reduction
    logic            ordered;     // vfredosum, vfwredosum
    logic [2:0]      rm;
    mset_fn_e        mset_fn;
    logic [VL_W-1:0] vl;
    logic [VL_W-1:0] vlmax;
    logic [VL_W-1:0] offset;      // slide amount or gather index, clamped to VLMAX
    logic [XLEN-1:0] scalar;      // inserted element, NaN-boxed for FP forms
  } perm_ctl_t;

  typedef struct packed {
    perm_ctl_t         ctl;
    logic [SLOT_W-1:0] slot;
    logic [4:0]        vd;
    logic [4:0]        vs1;
    logic [4:0]        vs2;
    logic              empty;      // completion only
    logic              late_last;  // vs1 and vs2 may share groups, released at the end
    logic [IDX_W-1:0]  j_first;
    logic [IDX_W-1:0]  j_last;
    logic [IDX_W-1:0]  k_first;
    logic [IDX_W-1:0]  k_last;
    logic [IDX_W-1:0]  src_last;   // last group of a source register group
    logic [VL_W-1:0]   start;      // first body element
    logic [VL_W-1:0]   stop;       // end of the body
  } perm_insn_t;

  // One step on its way from operand request to write-back
  typedef struct packed {
    perm_ctl_t         ctl;
    logic [SLOT_W-1:0] slot;
    logic [IDX_W-1:0]  j;
    logic [IDX_W-1:0]  k;
    logic [2:0]        rd_en;       // operand slots read by this step
    logic [POS_W-1:0]  lo;          // body of this step
    logic [POS_W-1:0]  hi;
    logic [GRP_W-1:0]  grp;
    logic [GRP_W-1:0]  vd_grp;      // first group of vd
    logic              empty;
    logic              first;       // first step of the instruction
    logic              final_step;
    logic              first_k;     // first source group of a gather destination
    logic              last_k;
    logic              flush;       // compress tail step
    logic              credit;      // holds a write-back queue entry
  } perm_step_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GRP_W-1:0]  grp;
    logic [DLEN-1:0]   data;        // the scalar result sits in the low bits
    logic [DLEN_B-1:0] be;
    logic [LANES-1:0]  poison;
    logic              has_scalar;
    logic              trap;        // poisoned scalar result
    logic [4:0]        fflags;
  } perm_wb_t;

endpackage
