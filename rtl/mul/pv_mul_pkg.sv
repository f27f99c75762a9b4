// Controls, step records and queue entries of the multiply and divide unit.
package pv_mul_pkg;
  import pv_pkg::*;

  // SIZES
  localparam int LANE_B = LANE_W / 8;
  localparam int PROD_W = 2 * LANE_W;  // double-width product layout of one lane
  localparam int STEP_ELEM_W = $clog2(DLEN) + 1;
  localparam int WBQ_DEPTH = 8;
  localparam int WBQ_IDX_W = $clog2(WBQ_DEPTH);
  localparam int MUL_STAGES = 4;  // operand arrival to queue fill

  // RESULT SELECTION
  // Which part of each double-width product becomes the result element.
  typedef enum logic [1:0] {
    PICK_LOW   = 2'd0,
    PICK_HIGH  = 2'd1,
    PICK_ROUND = 2'd2,  // vsmul window, bits SEW-1 to 2*SEW-2
    PICK_WIDE  = 2'd3
  } pick_e;

  // Controls of one multiplier lane
  typedef struct packed {
    logic [1:0] ew;        // source element width, log2 bytes
    pick_e      pick;
    logic       a_signed;
    logic       b_signed;
    logic       negate;    // result is addend minus product
    logic       add_en;
    logic [1:0] vxrm;
  } lane_ctl_t;

  // INSTRUCTION CONTROLS
  typedef struct packed {
    lane_ctl_t       lane;
    logic            div;         // divider, not multiplier
    logic            rem;
    logic            div_signed;
    logic            widen;       // destination is 2 x SEW
    logic            vs1_vec;     // vs1 is read, otherwise rs1
    logic            vd_rd;       // old destination is a source
    logic            vd_product;  // vmadd and vnmsub multiply vd and add vs2
    logic            use_mask;
    logic [XLEN-1:0] scalar;
  } mul_ctl_t;

  typedef struct packed {
    mul_ctl_t               ctl;
    logic [SLOT_W-1:0]      slot;
    logic [4:0]             vd;
    logic [4:0]             vs1;
    logic [4:0]             vs2;
    logic                   empty;       // no element to process, completion only
    logic [ELEM_W-1:0]      first_step;
    logic [ELEM_W-1:0]      final_step;
    logic [STEP_ELEM_W-1:0] first_lo;
    logic [STEP_ELEM_W-1:0] final_hi;
    logic [3:0]             elem_log;    // log2 of elements per step
  } mul_insn_t;

  // One element group from operand request to its queue entry
  typedef struct packed {
    mul_ctl_t               ctl;
    logic [SLOT_W-1:0]      slot;
    logic [WBQ_IDX_W-1:0]   entry;
    logic [GRP_W-1:0]       grp;
    logic                   half;        // source half of a widening step
    logic [STEP_ELEM_W-1:0] lo;
    logic [STEP_ELEM_W-1:0] hi;
    logic                   first;
    logic                   final_step;
    logic                   wr;
  } mul_step_t;

  // Queue entry as filled by the multiplier or the divider
  typedef struct packed {
    logic [GRP_W-1:0]  grp;
    logic [DLEN-1:0]   data;
    logic [DLEN_B-1:0] be;
    logic [LANES-1:0]  poison;
    logic              live;    // carries a register write
    logic              ends;    // last entry of its instruction
    logic              first;   // first entry of its instruction
    logic              vxsat;
  } mul_wb_t;

endpackage
