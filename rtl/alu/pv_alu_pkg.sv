// Operation codes and per-step controls of the integer and fixed-point unit.
package pv_alu_pkg;
  import pv_pkg::*;

  // SIZES
  localparam int LANE_B = LANE_W / 8;
  localparam int STEP_ELEM_W = $clog2(DLEN) + 1;  // element position in a step, 0 to DLEN
  localparam int WBQ_DEPTH = 8;
  localparam int WBQ_IDX_W = $clog2(WBQ_DEPTH);

  // LANE OPERATIONS
  typedef enum logic [5:0] {
    LOP_ADD,
    LOP_SUB,
    LOP_RSUB,
    LOP_ADC,
    LOP_SBC,
    LOP_MADC,
    LOP_MSBC,
    LOP_AND,
    LOP_OR,
    LOP_XOR,
    LOP_SLL,
    LOP_SRL,
    LOP_SRA,
    LOP_MINU,
    LOP_MIN,
    LOP_MAXU,
    LOP_MAX,
    LOP_SEQ,
    LOP_SNE,
    LOP_SLTU,
    LOP_SLT,
    LOP_SLEU,
    LOP_SLE,
    LOP_SGTU,
    LOP_SGT,
    LOP_MERGE,
    LOP_MOVB,
    LOP_PASSA,
    LOP_SADDU,
    LOP_SADD,
    LOP_SSUBU,
    LOP_SSUB,
    LOP_AADDU,
    LOP_AADD,
    LOP_ASUBU,
    LOP_ASUB,
    LOP_SSRL,
    LOP_SSRA,
    LOP_NCLIPU,
    LOP_NCLIP,
    LOP_MANDN,
    LOP_MAND,
    LOP_MOR,
    LOP_MXOR,
    LOP_MORN,
    LOP_MNAND,
    LOP_MNOR,
    LOP_MXNOR
  } lane_op_e;

  // INSTRUCTION CONTROLS
  // Widths are log2 of bytes, factors log2 of lane width over operand width.
  typedef struct packed {
    lane_op_e        op;
    logic [1:0]      sew;
    logic [1:0]      lew;         // lane element width
    logic [1:0]      vs1_factor;
    logic [1:0]      vs2_factor;
    logic            vs1_signed;
    logic            vs2_signed;
    logic            vs1_vec;     // vs1 is read, otherwise the scalar is used
    logic            vs2_vec;
    logic            narrow;      // destination is SEW, written in halves
    logic            mask_dst;    // compares and carry-out ops
    logic            mask_logic;  // mask-register logical ops
    logic            use_mask;    // v0 is read as mask, carry or select
    logic            mask_wen;    // v0 acts as a write enable
    logic [1:0]      vxrm;
    logic [XLEN-1:0] scalar;      // rs1 or immediate, not yet truncated
  } alu_ctl_t;

  typedef struct packed {
    alu_ctl_t               ctl;
    logic [SLOT_W-1:0]      slot;
    logic [4:0]             vd;
    logic [4:0]             vs1;
    logic [4:0]             vs2;
    logic                   empty;         // no element to process, completion only
    logic                   late_last;     // sources may share groups, last read at the end
    logic [ELEM_W-1:0]      first_step;
    logic [ELEM_W-1:0]      final_step;
    logic [STEP_ELEM_W-1:0] first_lo;      // first body element of the first step
    logic [STEP_ELEM_W-1:0] final_hi;      // end of the body in the final step
    logic [3:0]             elem_log;      // log2 of elements per step
    logic [2:0]             mask_grp_log;  // log2 of steps per mask destination group
  } alu_insn_t;

  // One element group on its way from operand request to write-back
  typedef struct packed {
    alu_ctl_t               ctl;
    logic [SLOT_W-1:0]      slot;
    logic [WBQ_IDX_W-1:0]   entry;
    logic [2:0]             vs1_part;
    logic [2:0]             vs2_part;
    logic                   half;
    logic [STEP_ELEM_W-1:0] lo;
    logic [STEP_ELEM_W-1:0] hi;
    logic [3:0]             elem_log;
    logic [5:0]             mask_idx;    // step within its mask destination group
    logic [GRP_W-1:0]       grp;
    logic                   first;       // first step of the instruction
    logic                   final_step;
    logic                   grp_start;   // old destination is read with this step
    logic                   wr;
    logic                   last;
    logic                   credit;      // holds a write-back queue entry
  } alu_step_t;

  typedef struct packed {
    logic [GRP_W-1:0]  grp;
    logic [DLEN-1:0]   data;
    logic [DLEN_B-1:0] be;
    logic [LANES-1:0]  poison;
    logic              last;
    logic              vxsat;
  } alu_wb_t;

endpackage
