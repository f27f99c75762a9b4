// Decode of an ALU instruction into lane controls and its element-group range.
module pv_alu_dec
  import pv_pkg::*;
  import pv_alu_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // memory and scoreboard fields
    input  uop_t      uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output alu_insn_t insn_o
);

  localparam int DLEN_B_LOG = $clog2(DLEN_B);
  localparam int VLENB_LOG = $clog2(VLEN / 8);

  alu_ctl_t            ctl;
  logic                known;
  logic                whole;
  logic                vec_vs1;
  logic                is_imm;
  logic                uimm;
  logic     [XLEN-1:0] imm;
  logic     [     3:0] elem_log;
  logic     [VL_W-1:0] evl;
  logic     [VL_W-1:0] evl_minus_one;
  logic     [VL_W-1:0] elem_mask;
  logic     [     3:0] nregs;

  // OPERATION
  always_comb begin
    ctl          = '0;
    ctl.sew      = uop_i.vtype.vsew[1:0];
    ctl.lew      = uop_i.vtype.vsew[1:0];
    ctl.vxrm     = uop_i.vxrm;
    ctl.vs2_vec  = 1'b1;
    ctl.use_mask = !uop_i.vm;
    ctl.mask_wen = !uop_i.vm;
    known        = 1'b1;
    whole        = 1'b0;
    uimm         = 1'b0;
    is_imm       = (uop_i.funct3 == OPIVI);
    vec_vs1      = (uop_i.funct3 == OPIVV) || (uop_i.funct3 == OPMVV);

    unique case (uop_i.funct3)
      OPIVV, OPIVX, OPIVI: begin
        unique case (uop_i.funct6)
          F6_VADD:   ctl.op = LOP_ADD;
          F6_VSUB:   ctl.op = LOP_SUB;
          F6_VRSUB:  ctl.op = LOP_RSUB;
          F6_VMINU:  ctl.op = LOP_MINU;
          F6_VMIN:   ctl.op = LOP_MIN;
          F6_VMAXU:  ctl.op = LOP_MAXU;
          F6_VMAX:   ctl.op = LOP_MAX;
          F6_VAND:   ctl.op = LOP_AND;
          F6_VOR:    ctl.op = LOP_OR;
          F6_VXOR:   ctl.op = LOP_XOR;
          F6_VADC: begin
            ctl.op       = LOP_ADC;
            ctl.mask_wen = 1'b0;
          end
          F6_VSBC: begin
            ctl.op       = LOP_SBC;
            ctl.mask_wen = 1'b0;
          end
          F6_VMADC: begin
            ctl.op       = LOP_MADC;
            ctl.mask_dst = 1'b1;
            ctl.mask_wen = 1'b0;
          end
          F6_VMSBC: begin
            ctl.op       = LOP_MSBC;
            ctl.mask_dst = 1'b1;
            ctl.mask_wen = 1'b0;
          end
          F6_VMERGE: begin
            ctl.op       = uop_i.vm ? LOP_MOVB : LOP_MERGE;
            ctl.vs2_vec  = !uop_i.vm;
            ctl.mask_wen = 1'b0;
          end
          F6_VMSEQ, F6_VMSNE, F6_VMSLTU, F6_VMSLT, F6_VMSLEU, F6_VMSLE, F6_VMSGTU, F6_VMSGT: begin
            ctl.mask_dst = 1'b1;
            unique case (uop_i.funct6[2:0])
              3'd0: ctl.op = LOP_SEQ;
              3'd1: ctl.op = LOP_SNE;
              3'd2: ctl.op = LOP_SLTU;
              3'd3: ctl.op = LOP_SLT;
              3'd4: ctl.op = LOP_SLEU;
              3'd5: ctl.op = LOP_SLE;
              3'd6: ctl.op = LOP_SGTU;
              default: ctl.op = LOP_SGT;
            endcase
          end
          F6_VSADDU: ctl.op = LOP_SADDU;
          F6_VSADD:  ctl.op = LOP_SADD;
          F6_VSSUBU: ctl.op = LOP_SSUBU;
          F6_VSSUB:  ctl.op = LOP_SSUB;
          F6_VSLL: begin
            ctl.op = LOP_SLL;
            uimm   = 1'b1;
          end
          F6_VSRL: begin
            ctl.op = LOP_SRL;
            uimm   = 1'b1;
          end
          F6_VSRA: begin
            ctl.op = LOP_SRA;
            uimm   = 1'b1;
          end
          F6_VSSRL: begin
            ctl.op = LOP_SSRL;
            uimm   = 1'b1;
          end
          F6_VSSRA: begin
            ctl.op = LOP_SSRA;
            uimm   = 1'b1;
          end
          F6_VNSRL, F6_VNSRA, F6_VNCLIPU, F6_VNCLIP: begin
            unique case (uop_i.funct6[1:0])
              2'd0: ctl.op = LOP_SRL;
              2'd1: ctl.op = LOP_SRA;
              2'd2: ctl.op = LOP_NCLIPU;
              default: ctl.op = LOP_NCLIP;
            endcase
            uimm           = 1'b1;
            ctl.lew        = ctl.sew + 2'd1;
            ctl.vs1_factor = 2'd1;
            ctl.narrow     = 1'b1;
          end
          F6_VSMUL: begin
            // Only the OPIVI form (vmv<nr>r) reaches this unit
            ctl.op       = LOP_PASSA;
            whole        = 1'b1;
            vec_vs1      = 1'b0;
            ctl.use_mask = 1'b0;
            ctl.mask_wen = 1'b0;
          end
          default:   known = 1'b0;
        endcase
      end

      OPMVV, OPMVX: begin
        unique case (uop_i.funct6)
          F6_VAADDU: ctl.op = LOP_AADDU;
          F6_VAADD:  ctl.op = LOP_AADD;
          F6_VASUBU: ctl.op = LOP_ASUBU;
          F6_VASUB:  ctl.op = LOP_ASUB;
          F6_VXUNARY0: begin
            ctl.op         = LOP_PASSA;
            vec_vs1        = 1'b0;
            ctl.vs2_signed = uop_i.vs1[0];
            unique case (uop_i.vs1[2:1])
              2'd1:    ctl.vs2_factor = 2'd3;
              2'd2:    ctl.vs2_factor = 2'd2;
              default: ctl.vs2_factor = 2'd1;
            endcase
          end
          F6_VMANDN, F6_VMAND, F6_VMOR, F6_VMXOR, F6_VMORN, F6_VMNAND, F6_VMNOR, F6_VMXNOR: begin
            unique case (uop_i.funct6[2:0])
              3'd0: ctl.op = LOP_MANDN;
              3'd1: ctl.op = LOP_MAND;
              3'd2: ctl.op = LOP_MOR;
              3'd3: ctl.op = LOP_MXOR;
              3'd4: ctl.op = LOP_MORN;
              3'd5: ctl.op = LOP_MNAND;
              3'd6: ctl.op = LOP_MNOR;
              default: ctl.op = LOP_MXNOR;
            endcase
            ctl.mask_logic = 1'b1;
            ctl.use_mask   = 1'b0;
            ctl.mask_wen   = 1'b0;
          end
          F6_VWADDU, F6_VWADD, F6_VWSUBU, F6_VWSUB,
          F6_VWADDU_W, F6_VWADD_W, F6_VWSUBU_W, F6_VWSUB_W: begin
            ctl.op         = uop_i.funct6[1] ? LOP_SUB : LOP_ADD;
            ctl.lew        = ctl.sew + 2'd1;
            ctl.vs1_factor = 2'd1;
            ctl.vs2_factor = uop_i.funct6[2] ? 2'd0 : 2'd1;
            ctl.vs1_signed = uop_i.funct6[0];
            ctl.vs2_signed = uop_i.funct6[0];
          end
          default:   known = 1'b0;
        endcase
      end

      default: known = 1'b0;
    endcase

    ctl.vs1_vec = vec_vs1;
    imm         = uimm ? XLEN'(uop_i.vs1) : {{(XLEN - 5) {uop_i.vs1[4]}}, uop_i.vs1};
    ctl.scalar  = is_imm ? imm : uop_i.rs1_val;
  end

  // ELEMENT RANGE
  // Whole-register moves run over NREG registers at SEW and ignore vl.
  assign nregs = {1'b0, uop_i.vs1[2:0]} + 4'd1;

  always_comb begin
    if (ctl.mask_logic) elem_log = 4'($clog2(DLEN));
    else elem_log = 4'(DLEN_B_LOG) - 4'(ctl.lew);

    if (whole) evl = VL_W'(nregs) << (VLENB_LOG - int'(ctl.sew));
    else evl = uop_i.vl;

    evl_minus_one = evl - 1'b1;
    elem_mask     = ~({VL_W{1'b1}} << elem_log);
  end

  always_comb begin
    insn_o = '0;
    insn_o.ctl = ctl;
    insn_o.slot = uop_i.slot;
    insn_o.vd = uop_i.vd;
    insn_o.vs1 = uop_i.vs1;
    insn_o.vs2 = uop_i.vs2;
    insn_o.empty = !known || (VL_W'(uop_i.vstart) >= evl);
    // A narrow vs1 can overlap a wide vs2, and a compare destination can sit
    // on a source, and then one group is read again at a later step. Such
    // sources are released only with the final read, because an early last
    // would let a younger writer in before the second read. Any overlap within
    // one aligned block of eight registers counts.
    insn_o.late_last = (ctl.vs1_vec && ctl.vs2_vec && (ctl.vs1_factor != ctl.vs2_factor) &&
                        (uop_i.vs1[4:3] == uop_i.vs2[4:3])) ||
                       (ctl.mask_dst && ((ctl.vs2_vec && uop_i.vd[4:3] == uop_i.vs2[4:3]) ||
                                         (ctl.vs1_vec && uop_i.vd[4:3] == uop_i.vs1[4:3])));
    insn_o.first_step = ELEM_W'(VL_W'(uop_i.vstart) >> elem_log);
    insn_o.final_step = ELEM_W'(evl_minus_one >> elem_log);
    insn_o.first_lo = STEP_ELEM_W'(VL_W'(uop_i.vstart) & elem_mask);
    insn_o.final_hi = STEP_ELEM_W'(evl_minus_one & elem_mask) + 1'b1;
    insn_o.elem_log = elem_log;
    insn_o.mask_grp_log = ctl.mask_logic ? 3'd0 : 3'd3 + 3'(ctl.sew);
  end

endmodule
