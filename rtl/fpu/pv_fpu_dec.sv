// Decode of a floating-point instruction into lane controls and its element-group range.
module pv_fpu_dec
  import pv_pkg::*;
  import pv_fpu_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // memory and scoreboard fields
    input  uop_t      uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output fpu_insn_t insn_o
);

  localparam int DLEN_B_LOG = $clog2(DLEN_B);

  fpu_ctl_t ctl;
  logic known;
  logic vector_form;
  logic [1:0] sew;

  // FMA OPERAND ROUTES
  function automatic fpu_ctl_t set_fma(input fpu_ctl_t base, input fma_src_e a, input fma_src_e b,
                                       input fma_src_e c, input logic neg_prod,
                                       input logic neg_add);
    fpu_ctl_t routed;
    routed          = base;
    routed.cls      = CLS_FMA;
    routed.a_src    = a;
    routed.b_src    = b;
    routed.c_src    = c;
    routed.neg_prod = neg_prod;
    routed.neg_add  = neg_add;
    return routed;
  endfunction

  // OPERATION
  always_comb begin
    sew          = uop_i.vtype.vsew[1:0];
    vector_form  = (uop_i.funct3 == OPFVV);
    known        = (uop_i.funct3 == OPFVV) || (uop_i.funct3 == OPFVF);

    ctl          = '0;
    ctl.cls      = CLS_MISC;
    ctl.fop      = FOP_MOVB;
    ctl.fp64     = (sew == 2'(SEW_64));
    ctl.lew      = sew;
    ctl.vs1_vec  = vector_form;
    ctl.vs2_vec  = 1'b1;
    ctl.use_mask = !uop_i.vm;
    ctl.mask_wen = !uop_i.vm;
    ctl.rm       = uop_i.frm;
    ctl.sew      = sew;
    ctl.cvt_op   = uop_i.vs1;
    ctl.scalar   = uop_i.rs1_val;

    unique casez (uop_i.funct6)
      F6_VFADD:   ctl = set_fma(ctl, SRC_X, SRC_ONE, SRC_Y, 1'b0, 1'b0);
      F6_VFSUB:   ctl = set_fma(ctl, SRC_X, SRC_ONE, SRC_Y, 1'b0, 1'b1);
      F6_VFRSUB:  ctl = set_fma(ctl, SRC_X, SRC_ONE, SRC_Y, 1'b1, 1'b0);
      F6_VFMUL: begin
        ctl = set_fma(ctl, SRC_X, SRC_Y, SRC_Y, 1'b0, 1'b0);
        ctl.no_add = 1'b1;
      end
      6'b1011??: begin
        // vfmacc, vfnmacc, vfmsac, vfnmsac
        ctl = set_fma(ctl, SRC_Y, SRC_X, SRC_Z, uop_i.funct6[0], uop_i.funct6[0] ^ uop_i.funct6[1]);
        ctl.vd_read = 1'b1;
      end
      6'b1010??: begin
        // vfmadd, vfnmadd, vfmsub, vfnmsub
        ctl = set_fma(ctl, SRC_Y, SRC_Z, SRC_X, uop_i.funct6[0], uop_i.funct6[0] ^ uop_i.funct6[1]);
        ctl.vd_read = 1'b1;
      end
      F6_VFWADD, F6_VFWSUB, F6_VFWADD_W, F6_VFWSUB_W: begin
        ctl            = set_fma(ctl, SRC_X, SRC_ONE, SRC_Y, 1'b0, uop_i.funct6[1]);
        ctl.widen      = 1'b1;
        ctl.x_narrow   = !uop_i.funct6[2];
        ctl.y_narrow   = 1'b1;
        ctl.vs2_factor = uop_i.funct6[2] ? 2'd0 : 2'd1;
        ctl.vs1_factor = 2'd1;
      end
      F6_VFWMUL: begin
        ctl            = set_fma(ctl, SRC_X, SRC_Y, SRC_Y, 1'b0, 1'b0);
        ctl.no_add     = 1'b1;
        ctl.widen      = 1'b1;
        ctl.x_narrow   = 1'b1;
        ctl.y_narrow   = 1'b1;
        ctl.vs2_factor = 2'd1;
        ctl.vs1_factor = 2'd1;
      end
      F6_VFWMACC, F6_VFWNMACC, F6_VFWMSAC, F6_VFWNMSAC: begin
        ctl = set_fma(ctl, SRC_Y, SRC_X, SRC_Z, uop_i.funct6[0], uop_i.funct6[0] ^ uop_i.funct6[1]);
        ctl.vd_read = 1'b1;
        ctl.widen = 1'b1;
        ctl.x_narrow = 1'b1;
        ctl.y_narrow = 1'b1;
        ctl.vs2_factor = 2'd1;
        ctl.vs1_factor = 2'd1;
      end
      F6_VFUNARY0: begin
        ctl.cls     = CLS_CVT;
        ctl.vs1_vec = 1'b0;
        known       = known && vector_form && FP_BLOCKS_PRESENT[FP_BLOCK_CVT];
        unique case (uop_i.vs1[4:3])
          2'b01: begin
            ctl.widen      = 1'b1;
            ctl.vs2_factor = 2'd1;
          end
          2'b10:   ctl.narrow = 1'b1;
          default: ;
        endcase
      end
      F6_VFMIN:   ctl.fop = FOP_MIN;
      F6_VFMAX:   ctl.fop = FOP_MAX;
      F6_VFSGNJ:  ctl.fop = FOP_SGNJ;
      F6_VFSGNJN: ctl.fop = FOP_SGNJN;
      F6_VFSGNJX: ctl.fop = FOP_SGNJX;
      F6_VFUNARY1: begin
        ctl.fop     = FOP_CLASS;
        ctl.vs1_vec = 1'b0;
        known       = known && vector_form && (uop_i.vs1 == 5'b10000);
        if (uop_i.vs1 == 5'b00100 || uop_i.vs1 == 5'b00101) begin
          ctl.cls  = CLS_REC7;
          ctl.sqrt = !uop_i.vs1[0];
          known    = vector_form && FP_BLOCKS_PRESENT[FP_BLOCK_REC7];
        end
        if (uop_i.vs1 == 5'b00000) begin
          ctl.cls   = CLS_DIV;
          ctl.sqrt  = 1'b1;
          ctl.a_src = SRC_X;
          known     = vector_form && FP_BLOCKS_PRESENT[FP_BLOCK_DIVSQRT];
        end
      end
      F6_VFDIV, F6_VFRDIV: begin
        ctl.cls   = CLS_DIV;
        ctl.a_src = (uop_i.funct6 == F6_VFRDIV) ? SRC_Y : SRC_X;
        ctl.b_src = (uop_i.funct6 == F6_VFRDIV) ? SRC_X : SRC_Y;
        known     = known && FP_BLOCKS_PRESENT[FP_BLOCK_DIVSQRT];
      end
      F6_VFMERGE: begin
        ctl.fop      = uop_i.vm ? FOP_MOVB : FOP_MERGE;
        ctl.vs2_vec  = !uop_i.vm;
        ctl.mask_wen = 1'b0;
      end
      F6_VMFEQ, F6_VMFLE, F6_VMFLT, F6_VMFNE, F6_VMFGT, F6_VMFGE: begin
        ctl.mask_dst = 1'b1;
        unique case (uop_i.funct6)
          F6_VMFEQ: ctl.fop = FOP_FEQ;
          F6_VMFLE: ctl.fop = FOP_FLE;
          F6_VMFLT: ctl.fop = FOP_FLT;
          F6_VMFNE: ctl.fop = FOP_FNE;
          F6_VMFGT: ctl.fop = FOP_FGT;
          default:  ctl.fop = FOP_FGE;
        endcase
      end
      default:    known = 1'b0;
    endcase

    if (ctl.widen || ctl.narrow) begin
      ctl.fp64 = (sew == 2'(SEW_32));
      ctl.lew  = sew + 2'd1;
    end
    if (!HAS_FP64 && ctl.fp64) known = 1'b0;
  end

  // ELEMENT RANGE
  logic [     3:0] elem_log;
  logic [VL_W-1:0] evl_minus_one;
  logic [VL_W-1:0] elem_mask;

  always_comb begin
    elem_log      = 4'(DLEN_B_LOG) - 4'(ctl.lew);
    evl_minus_one = uop_i.vl - 1'b1;
    elem_mask     = ~({VL_W{1'b1}} << elem_log);
  end

  always_comb begin
    insn_o = '0;
    insn_o.ctl = ctl;
    insn_o.slot = uop_i.slot;
    insn_o.vd = uop_i.vd;
    insn_o.vs1 = uop_i.vs1;
    insn_o.vs2 = uop_i.vs2;
    insn_o.empty = !known || (VL_W'(uop_i.vstart) >= uop_i.vl);
    // A source read again at a later step keeps its pending-read bit until
    // the final step, as in the integer unit.
    insn_o.late_last = (ctl.vs1_vec && ctl.vs2_vec && (ctl.vs1_factor != ctl.vs2_factor) &&
                        (uop_i.vs1[4:3] == uop_i.vs2[4:3])) ||
                       (ctl.mask_dst && ((ctl.vs2_vec && uop_i.vd[4:3] == uop_i.vs2[4:3]) ||
                                         (ctl.vs1_vec && uop_i.vd[4:3] == uop_i.vs1[4:3])));
    insn_o.first_step = ELEM_W'(VL_W'(uop_i.vstart) >> elem_log);
    insn_o.final_step = ELEM_W'(evl_minus_one >> elem_log);
    insn_o.first_lo = STEP_ELEM_W'(VL_W'(uop_i.vstart) & elem_mask);
    insn_o.final_hi = STEP_ELEM_W'(evl_minus_one & elem_mask) + 1'b1;
    insn_o.elem_log = elem_log;
    insn_o.mask_grp_log = 3'd3 + 3'(sew);
  end

endmodule
