// Pre-decode of one instruction word on its way into the issue queue.
module pv_issue_decode
  import pv_pkg::*;
  import pv_issue_pkg::*;
#(
    parameter logic [NUM_FU-1:0] FU_EN = FU_PRESENT,
    parameter logic [3:0] MEM_FORMS_EN = MEM_FORMS_PRESENT,
    parameter bit RANGE_CSR = 1'b0
) (
    input  logic       [    31:0] insn_i,
    input  logic       [XLEN-1:0] rs1_i,
    input  logic       [XLEN-1:0] rs2_i,
    output predecode_t            pd_o
);

  localparam int ELEN_LOG = $clog2(ELEN / 8);
  localparam int VLENB_LOG = $clog2(VLEN / 8);

  // FIELDS
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic       vm;
  logic [4:0] vs1;
  logic [4:0] vs2;
  logic [4:0] vd;
  logic [2:0] nf;
  logic       mew;
  logic [1:0] mop;
  logic       is_vv;
  logic       is_imm;

  assign opcode = insn_i[6:0];
  assign funct3 = insn_i[14:12];
  assign funct6 = insn_i[31:26];
  assign vm     = insn_i[25];
  assign vs2    = insn_i[24:20];
  assign vs1    = insn_i[19:15];
  assign vd     = insn_i[11:7];
  assign nf     = insn_i[31:29];
  assign mew    = insn_i[28];
  assign mop    = insn_i[27:26];
  assign is_vv  = (funct3 == OPIVV) || (funct3 == OPMVV) || (funct3 == OPFVV);
  assign is_imm = (funct3 == OPIVI);

  // VSETVL FAMILY
  logic        [XLEN-1:0] cfg_raw;
  logic                   cfg_reserved;
  vtype_t                 cfg_vtype;
  logic                   cfg_vill;
  logic signed [     3:0] cfg_lmul;
  logic        [     3:0] cfg_vlmax_log;
  logic        [VL_W-1:0] cfg_vlmax;
  logic        [XLEN-1:0] cfg_avl;
  logic                   cfg_avl_big;
  logic        [VL_W-1:0] cfg_avl_min;

  always_comb begin
    cfg_raw = '0;
    if (!insn_i[31]) begin
      cfg_raw[10:0] = insn_i[30:20];
    end else if (insn_i[30]) begin
      cfg_raw[9:0] = insn_i[29:20];
    end else begin
      cfg_raw = rs2_i;
    end
  end

  assign cfg_reserved = (cfg_raw[XLEN-1:8] != '0);
  assign cfg_lmul = lmul_log2(cfg_raw[2:0]);
  assign cfg_vill = cfg_reserved || (cfg_raw[2:0] == 3'b100) || (cfg_raw[5:3] > 3'(ELEN_LOG)) ||
      (cfg_lmul < 0 && $signed(
      {1'b0, cfg_raw[5:3]}
  ) > $signed(
      4'(ELEN_LOG)
  ) + cfg_lmul);

  always_comb begin
    cfg_vtype = '0;
    if (cfg_vill) begin
      cfg_vtype.vill = 1'b1;
    end else begin
      cfg_vtype.vma   = cfg_raw[7];
      cfg_vtype.vta   = cfg_raw[6];
      cfg_vtype.vsew  = cfg_raw[5:3];
      cfg_vtype.vlmul = cfg_raw[2:0];
    end
  end

  // VLMAX and the clamp of AVL
  assign cfg_vlmax_log = 4'($signed(4'(VLENB_LOG)) - $signed({1'b0, cfg_raw[5:3]}) + cfg_lmul);
  assign cfg_vlmax = cfg_vill ? '0 : VL_W'(1) << cfg_vlmax_log;
  assign cfg_avl = (insn_i[31:30] == 2'b11) ? XLEN'(vs1) : rs1_i;
  assign cfg_avl_big = (cfg_avl[XLEN-1:VL_W] != '0) || (cfg_avl[VL_W-1:0] > cfg_vlmax);
  assign cfg_avl_min = cfg_avl_big ? cfg_vlmax : cfg_avl[VL_W-1:0];

  // CSR ACCESS
  logic      [11:0] csr_addr;
  logic             csr_known;
  csr_port_e        csr_port;
  logic             csr_wen;

  assign csr_addr = insn_i[31:20];
  assign csr_wen  = (funct3[1:0] == 2'b01) || (vs1 != 5'd0);

  always_comb begin
    csr_known = 1'b1;
    csr_port  = CSRP_OWN;
    unique case (csr_addr)
      CSR_VL, CSR_VTYPE, CSR_VLENB, CSR_VXRM: csr_port = CSRP_OWN;
      CSR_VSTART, CSR_VXSAT, CSR_VCSR: csr_port = CSRP_COMMIT;
      CSR_SCRUB: csr_port = CSRP_VRF;
      CSR_ERRINFO, CSR_ERRADDR, CSR_ERRPOP, CSR_ERROVF: csr_port = CSRP_ERR;
      default: begin
        csr_known = RANGE_CSR && csr_addr[11:3] == CSR_RGN0[11:3];
        csr_port  = CSRP_RANGE;
      end
    endcase
  end

  // MAIN DECODE
  predecode_t       pd;
  logic       [2:0] forms;  // encodings allowed for this funct6: {imm, scalar, vector}
  logic             fields_ok;
  logic             form_ok;

  always_comb begin
    pd           = '0;
    pd.cls       = CLS_VEC;
    pd.illegal   = 1'b1;
    pd.fu        = FU_NONE;
    pd.fpw       = FPW_NONE;
    pd.avl       = AVL_REG;
    pd.csr_port  = CSRP_OWN;
    pd.vd_shape  = shape(EMUL_LMUL, 3'sd0);
    pd.vs2_shape = shape(EMUL_LMUL, 3'sd0);
    pd.vs1_shape = shape(EMUL_LMUL, 3'sd0);
    pd.vs2_ovl   = OVL_FREE;
    pd.vs1_ovl   = OVL_FREE;
    forms        = 3'b000;
    fields_ok    = 1'b1;
    form_ok      = 1'b0;

    unique case (opcode)
      // CONFIGURATION AND ARITHMETIC
      OPC_OP_V: begin
        if (funct3 == OPCFG) begin
          pd.cls       = CLS_CFG;
          pd.illegal   = insn_i[31] && !insn_i[30] && (insn_i[29:25] != 5'd0);
          pd.cfg_vtype = cfg_vtype;
          pd.cfg_vlmax = cfg_vlmax;
          if (insn_i[31:30] == 2'b11) begin
            pd.avl = AVL_IMM;
          end else if (vs1 != 5'd0) begin
            pd.avl = AVL_REG;
          end else if (vd != 5'd0) begin
            pd.avl = AVL_MAX;
          end else begin
            pd.avl = AVL_KEEP;
          end
          pd.cfg_vl = (pd.avl == AVL_MAX) ? cfg_vlmax : cfg_avl_min;
        end else begin
          pd.uses_vtype = 1'b1;
          pd.fu         = FU_ALU;
          pd.vd_wr      = 1'b1;
          pd.vs2_rd     = 1'b1;
          pd.vs1_rd     = is_vv;
          pd.v0_rd      = !vm;

          unique case (funct3)
            // OPI
            OPIVV, OPIVX, OPIVI: begin
              unique case (funct6)
                F6_VADD, F6_VAND, F6_VOR, F6_VXOR, F6_VSADDU, F6_VSADD, F6_VSLL, F6_VSRL,
                F6_VSRA, F6_VSSRL, F6_VSSRA:
                forms = 3'b111;
                F6_VSUB, F6_VMINU, F6_VMIN, F6_VMAXU, F6_VMAX, F6_VSSUBU, F6_VSSUB: forms = 3'b011;
                F6_VRSUB: forms = 3'b110;
                F6_VRGATHER: begin
                  forms      = 3'b111;
                  pd.fu      = FU_PERM;
                  pd.vs2_ovl = OVL_NONE;
                  pd.vs1_ovl = OVL_NONE;
                end
                F6_VSLIDEUP: begin
                  forms      = 3'b111;
                  pd.fu      = FU_PERM;
                  pd.vs2_ovl = OVL_NONE;
                  if (is_vv) begin
                    // vrgatherei16
                    pd.eew       = 3'(SEW_16);
                    pd.vs1_shape = shape(EMUL_EEW, 3'sd0);
                    pd.vs1_ovl   = OVL_NONE;
                  end
                end
                F6_VSLIDEDOWN: begin
                  forms = 3'b110;
                  pd.fu = FU_PERM;
                end
                F6_VADC: begin
                  forms     = 3'b111;
                  fields_ok = !vm;
                end
                F6_VSBC: begin
                  forms     = 3'b011;
                  fields_ok = !vm;
                end
                F6_VMADC, F6_VMSBC: begin
                  forms         = (funct6 == F6_VMADC) ? 3'b111 : 3'b011;
                  pd.mask_vd    = 1'b1;
                  pd.vd_shape   = shape(EMUL_FIXED, 3'sd0);
                  pd.v0_dest_ok = 1'b1;
                  pd.vs2_ovl    = OVL_LOW;
                  pd.vs1_ovl    = OVL_LOW;
                end
                F6_VMERGE: begin
                  forms = 3'b111;
                  if (vm) begin
                    // vmv.v.v, vmv.v.x, vmv.v.i
                    fields_ok = (vs2 == 5'd0);
                    pd.vs2_rd = 1'b0;
                  end
                end
                F6_VMSEQ, F6_VMSNE, F6_VMSLEU, F6_VMSLE, F6_VMSLTU, F6_VMSLT, F6_VMSGTU,
                F6_VMSGT: begin
                  unique case (funct6)
                    F6_VMSLTU, F6_VMSLT: forms = 3'b011;
                    F6_VMSGTU, F6_VMSGT: forms = 3'b110;
                    default:             forms = 3'b111;
                  endcase
                  pd.mask_vd    = 1'b1;
                  pd.vd_shape   = shape(EMUL_FIXED, 3'sd0);
                  pd.v0_dest_ok = 1'b1;
                  pd.vs2_ovl    = OVL_LOW;
                  pd.vs1_ovl    = OVL_LOW;
                end
                F6_VSMUL: begin
                  forms = 3'b111;
                  if (is_imm) begin
                    // vmv<nr>r.v takes its group size from the encoding, but it
                    // still traps under vill, unlike whole-register loads and stores
                    fields_ok = vm && (vs1 == 5'd0 || vs1 == 5'd1 || vs1 == 5'd3 || vs1 == 5'd7);
                    pd.v0_rd  = 1'b0;
                    unique case (vs1[2:0])
                      3'd1:    pd.vd_shape = shape(EMUL_FIXED, 3'sd1);
                      3'd3:    pd.vd_shape = shape(EMUL_FIXED, 3'sd2);
                      3'd7:    pd.vd_shape = shape(EMUL_FIXED, 3'sd3);
                      default: pd.vd_shape = shape(EMUL_FIXED, 3'sd0);
                    endcase
                    pd.vs2_shape = pd.vd_shape;
                  end else begin
                    pd.fu = FU_MUL;
                  end
                end
                F6_VNSRL, F6_VNSRA, F6_VNCLIPU, F6_VNCLIP: begin
                  forms        = 3'b111;
                  pd.wide_vs2  = 1'b1;
                  pd.vs2_shape = shape(EMUL_LMUL, 3'sd1);
                  pd.vs2_ovl   = OVL_LOW;
                end
                F6_VWREDSUMU, F6_VWREDSUM: begin
                  forms          = 3'b001;
                  pd.fu          = FU_PERM;
                  pd.wide_vd     = 1'b1;
                  pd.vd_shape    = shape(EMUL_FIXED, 3'sd0);
                  pd.vs1_shape   = shape(EMUL_FIXED, 3'sd0);
                  pd.v0_dest_ok  = 1'b1;
                  pd.vstart_zero = 1'b1;
                end
                default: forms = 3'b000;
              endcase
            end

            // OPM
            OPMVV, OPMVX: begin
              unique casez (funct6)
                6'b000???: begin
                  // integer reductions
                  forms          = 3'b001;
                  pd.fu          = FU_PERM;
                  pd.vd_shape    = shape(EMUL_FIXED, 3'sd0);
                  pd.vs1_shape   = shape(EMUL_FIXED, 3'sd0);
                  pd.v0_dest_ok  = 1'b1;
                  pd.vstart_zero = 1'b1;
                end
                F6_VAADDU, F6_VAADD, F6_VASUBU, F6_VASUB: forms = 3'b011;
                F6_VSLIDE1UP: begin
                  forms      = 3'b010;
                  pd.fu      = FU_PERM;
                  pd.vs2_ovl = OVL_NONE;
                end
                F6_VSLIDE1DN: begin
                  forms = 3'b010;
                  pd.fu = FU_PERM;
                end
                F6_VWXUNARY0: begin
                  forms = 3'b011;
                  pd.fu = FU_PERM;
                  if (is_vv) begin
                    pd.vs1_rd     = 1'b0;
                    pd.vd_wr      = 1'b0;
                    pd.scalar_ret = 1'b1;
                    pd.vs2_shape  = shape(EMUL_FIXED, 3'sd0);
                    unique case (vs1)
                      5'b00000: fields_ok = vm;  // vmv.x.s
                      5'b10000, 5'b10001: pd.vstart_zero = 1'b1;  // vcpop.m, vfirst.m
                      default: fields_ok = 1'b0;
                    endcase
                  end else begin
                    // vmv.s.x
                    fields_ok   = vm && (vs2 == 5'd0);
                    pd.vs2_rd   = 1'b0;
                    pd.vd_shape = shape(EMUL_FIXED, 3'sd0);
                  end
                end
                F6_VXUNARY0: begin
                  forms      = 3'b001;
                  pd.vs1_rd  = 1'b0;
                  pd.vs2_ovl = OVL_HIGH;
                  unique case (vs1)
                    5'b00010, 5'b00011: begin
                      pd.vs2_shape = shape(EMUL_LMUL, -3'sd3);
                      pd.sew_min   = 2'd3;
                    end
                    5'b00100, 5'b00101: begin
                      pd.vs2_shape = shape(EMUL_LMUL, -3'sd2);
                      pd.sew_min   = 2'd2;
                    end
                    5'b00110, 5'b00111: begin
                      pd.vs2_shape = shape(EMUL_LMUL, -3'sd1);
                      pd.sew_min   = 2'd1;
                    end
                    default: fields_ok = 1'b0;
                  endcase
                end
                F6_VMUNARY0: begin
                  forms     = 3'b001;
                  pd.fu     = FU_PERM;
                  pd.vs1_rd = 1'b0;
                  unique case (vs1)
                    5'b00001, 5'b00010, 5'b00011: begin
                      // vmsbf, vmsof, vmsif
                      pd.mask_vd     = 1'b1;
                      pd.vd_shape    = shape(EMUL_FIXED, 3'sd0);
                      pd.vs2_shape   = shape(EMUL_FIXED, 3'sd0);
                      pd.vs2_ovl     = OVL_NONE;
                      pd.vstart_zero = 1'b1;
                    end
                    5'b10000: begin
                      // viota
                      pd.vs2_shape   = shape(EMUL_FIXED, 3'sd0);
                      pd.vs2_ovl     = OVL_NONE;
                      pd.vstart_zero = 1'b1;
                    end
                    5'b10001: begin
                      // vid
                      fields_ok = (vs2 == 5'd0);
                      pd.vs2_rd = 1'b0;
                    end
                    default: fields_ok = 1'b0;
                  endcase
                end
                F6_VCOMPRESS: begin
                  forms          = 3'b001;
                  fields_ok      = vm;
                  pd.fu          = FU_PERM;
                  pd.vs1_shape   = shape(EMUL_FIXED, 3'sd0);
                  pd.vs2_ovl     = OVL_NONE;
                  pd.vs1_ovl     = OVL_NONE;
                  pd.vstart_zero = 1'b1;
                end
                6'b011???: begin
                  // mask-register logical
                  forms        = 3'b001;
                  fields_ok    = vm;
                  pd.mask_vd   = 1'b1;
                  pd.vd_shape  = shape(EMUL_FIXED, 3'sd0);
                  pd.vs2_shape = shape(EMUL_FIXED, 3'sd0);
                  pd.vs1_shape = shape(EMUL_FIXED, 3'sd0);
                end
                6'b1000??, 6'b1001??: begin
                  // divide and multiply
                  forms = 3'b011;
                  pd.fu = FU_MUL;
                end
                F6_VMADD, F6_VNMSUB, F6_VMACC, F6_VNMSAC: begin
                  forms    = 3'b011;
                  pd.fu    = FU_MUL;
                  pd.vd_rd = 1'b1;
                end
                6'b1100??, 6'b1101??: begin
                  // widening add and subtract, .vv/.vx and .wv/.wx
                  forms       = 3'b011;
                  pd.wide_vd  = 1'b1;
                  pd.vd_shape = shape(EMUL_LMUL, 3'sd1);
                  pd.vs1_ovl  = OVL_HIGH;
                  if (funct6[2]) begin
                    pd.wide_vs2  = 1'b1;
                    pd.vs2_shape = shape(EMUL_LMUL, 3'sd1);
                  end else begin
                    pd.vs2_ovl = OVL_HIGH;
                  end
                end
                F6_VWMULU, F6_VWMULSU, F6_VWMUL, F6_VWMACCU, F6_VWMACC, F6_VWMACCUS, F6_VWMACCSU:
                begin
                  forms       = (funct6 == F6_VWMACCUS) ? 3'b010 : 3'b011;
                  pd.fu       = FU_MUL;
                  pd.wide_vd  = 1'b1;
                  pd.vd_rd    = funct6[2];
                  pd.vd_shape = shape(EMUL_LMUL, 3'sd1);
                  pd.vs2_ovl  = OVL_HIGH;
                  pd.vs1_ovl  = OVL_HIGH;
                end
                default:                                  forms = 3'b000;
              endcase
            end

            // OPF
            default: begin
              pd.fu    = FU_FPU;
              pd.is_fp = 1'b1;
              pd.fpw   = FPW_SEW;
              unique casez (funct6)
                F6_VFADD, F6_VFSUB, F6_VFMIN, F6_VFMAX, F6_VFSGNJ, F6_VFSGNJN, F6_VFSGNJX,
                F6_VFDIV, F6_VFMUL:
                forms = 3'b011;
                F6_VFRDIV, F6_VFRSUB: forms = 3'b010;
                6'b1010??, 6'b1011??: begin
                  // fused multiply-add
                  forms    = 3'b011;
                  pd.vd_rd = 1'b1;
                end
                F6_VFREDUSUM, F6_VFREDOSUM, F6_VFREDMIN, F6_VFREDMAX: begin
                  forms          = 3'b001;
                  pd.fu          = FU_PERM;
                  pd.vd_shape    = shape(EMUL_FIXED, 3'sd0);
                  pd.vs1_shape   = shape(EMUL_FIXED, 3'sd0);
                  pd.v0_dest_ok  = 1'b1;
                  pd.vstart_zero = 1'b1;
                end
                F6_VFWREDUSUM, F6_VFWREDOSUM: begin
                  forms          = 3'b001;
                  pd.fu          = FU_PERM;
                  pd.fpw         = FPW_BOTH;
                  pd.wide_vd     = 1'b1;
                  pd.vd_shape    = shape(EMUL_FIXED, 3'sd0);
                  pd.vs1_shape   = shape(EMUL_FIXED, 3'sd0);
                  pd.v0_dest_ok  = 1'b1;
                  pd.vstart_zero = 1'b1;
                end
                F6_VFSLIDE1UP, F6_VFSLIDE1DN: begin
                  forms    = 3'b010;
                  pd.fu    = FU_PERM;
                  pd.is_fp = 1'b0;
                  pd.vs2_ovl = (funct6 == F6_VFSLIDE1UP) ? OVL_NONE : OVL_FREE;
                end
                F6_VWFUNARY0: begin
                  forms    = 3'b011;
                  pd.fu    = FU_PERM;
                  pd.is_fp = 1'b0;
                  if (is_vv) begin
                    // vfmv.f.s
                    fields_ok     = vm && (vs1 == 5'd0);
                    pd.vs1_rd     = 1'b0;
                    pd.vd_wr      = 1'b0;
                    pd.scalar_ret = 1'b1;
                    pd.vs2_shape  = shape(EMUL_FIXED, 3'sd0);
                  end else begin
                    // vfmv.s.f
                    fields_ok   = vm && (vs2 == 5'd0);
                    pd.vs2_rd   = 1'b0;
                    pd.vd_shape = shape(EMUL_FIXED, 3'sd0);
                  end
                end
                F6_VFUNARY0: begin
                  forms     = 3'b001;
                  pd.vs1_rd = 1'b0;
                  unique case (vs1)
                    5'b00000, 5'b00001, 5'b00110, 5'b00111: pd.fpw = FPW_SEW;
                    5'b00010, 5'b00011:                     pd.fpw = FPW_SEW;
                    5'b01000, 5'b01001, 5'b01110, 5'b01111, 5'b01010, 5'b01011, 5'b01100: begin
                      // widening conversions
                      pd.wide_vd  = 1'b1;
                      pd.vd_shape = shape(EMUL_LMUL, 3'sd1);
                      pd.vs2_ovl  = OVL_HIGH;
                      unique case (vs1[2:0])
                        3'b010, 3'b011: pd.fpw = FPW_WIDE;
                        3'b100:         pd.fpw = FPW_BOTH;
                        default:        pd.fpw = FPW_SEW;
                      endcase
                    end
                    5'b10000, 5'b10001, 5'b10110, 5'b10111, 5'b10010, 5'b10011, 5'b10100,
                    5'b10101: begin
                      // narrowing conversions
                      pd.wide_vs2  = 1'b1;
                      pd.vs2_shape = shape(EMUL_LMUL, 3'sd1);
                      pd.vs2_ovl   = OVL_LOW;
                      unique case (vs1[2:0])
                        3'b010, 3'b011: pd.fpw = FPW_SEW;
                        3'b100, 3'b101: pd.fpw = FPW_BOTH;
                        default:        pd.fpw = FPW_WIDE;
                      endcase
                    end
                    default:                                fields_ok = 1'b0;
                  endcase
                end
                F6_VFUNARY1: begin
                  forms = 3'b001;
                  pd.vs1_rd = 1'b0;
                  fields_ok = (vs1 == 5'b00000) || (vs1 == 5'b00100) || (vs1 == 5'b00101) ||
                      (vs1 == 5'b10000);
                end
                F6_VFMERGE: begin
                  forms = 3'b010;
                  if (vm) begin
                    // vfmv.v.f
                    fields_ok = (vs2 == 5'd0);
                    pd.vs2_rd = 1'b0;
                  end
                end
                F6_VMFEQ, F6_VMFLE, F6_VMFLT, F6_VMFNE, F6_VMFGT, F6_VMFGE: begin
                  forms         = (funct6 == F6_VMFGT || funct6 == F6_VMFGE) ? 3'b010 : 3'b011;
                  pd.mask_vd    = 1'b1;
                  pd.vd_shape   = shape(EMUL_FIXED, 3'sd0);
                  pd.v0_dest_ok = 1'b1;
                  pd.vs2_ovl    = OVL_LOW;
                  pd.vs1_ovl    = OVL_LOW;
                end
                F6_VFWADD, F6_VFWSUB, F6_VFWMUL, F6_VFWMACC, F6_VFWNMACC, F6_VFWMSAC,
                F6_VFWNMSAC: begin
                  forms       = 3'b011;
                  pd.fpw      = FPW_BOTH;
                  pd.wide_vd  = 1'b1;
                  pd.vd_rd    = funct6[2];
                  pd.vd_shape = shape(EMUL_LMUL, 3'sd1);
                  pd.vs2_ovl  = OVL_HIGH;
                  pd.vs1_ovl  = OVL_HIGH;
                end
                F6_VFWADD_W, F6_VFWSUB_W: begin
                  forms        = 3'b011;
                  pd.fpw       = FPW_BOTH;
                  pd.wide_vd   = 1'b1;
                  pd.wide_vs2  = 1'b1;
                  pd.vd_shape  = shape(EMUL_LMUL, 3'sd1);
                  pd.vs2_shape = shape(EMUL_LMUL, 3'sd1);
                  pd.vs1_ovl   = OVL_HIGH;
                end
                default: forms = 3'b000;
              endcase

              // Operations of FPU blocks outside this build
              if ((funct6 == F6_VFDIV || funct6 == F6_VFRDIV ||
                   (funct6 == F6_VFUNARY1 && vs1 == 5'b00000)) &&
                  !FP_BLOCKS_PRESENT[FP_BLOCK_DIVSQRT])
                fields_ok = 1'b0;
              if (funct6 == F6_VFUNARY0 && !FP_BLOCKS_PRESENT[FP_BLOCK_CVT]) fields_ok = 1'b0;
              if (funct6 == F6_VFUNARY1 && (vs1 == 5'b00100 || vs1 == 5'b00101) &&
                  !FP_BLOCKS_PRESENT[FP_BLOCK_REC7])
                fields_ok = 1'b0;
            end
          endcase

          // The x and f forms share bit 1; OPIVI is the only immediate form.
          form_ok    = is_vv ? forms[0] : (is_imm ? forms[2] : forms[1]);
          pd.illegal = !(form_ok && fields_ok);
        end
      end

      // VECTOR LOADS AND STORES
      OPC_LOAD_FP, OPC_STORE_FP: begin
        pd.uses_vtype = 1'b1;
        pd.is_load    = (opcode == OPC_LOAD_FP);
        pd.is_store   = (opcode == OPC_STORE_FP);
        pd.fu         = pd.is_load ? FU_LD : FU_ST;
        pd.vd_wr      = pd.is_load;
        pd.vd_rd      = pd.is_store;
        pd.vd_seg     = 1'b1;
        pd.vd_shape   = shape(EMUL_EEW, 3'sd0);
        pd.v0_rd      = !vm;

        unique case (funct3)
          VWIDTH_8:  pd.eew = 3'(SEW_8);
          VWIDTH_16: pd.eew = 3'(SEW_16);
          VWIDTH_32: pd.eew = 3'(SEW_32);
          VWIDTH_64: pd.eew = 3'(SEW_64);
          default:   fields_ok = 1'b0;
        endcase
        if (mew || pd.eew > 3'(ELEN_LOG)) fields_ok = 1'b0;

        unique case (mop)
          MOP_UNIT: begin
            unique case (vs2)
              LUMOP_UNIT: ;
              LUMOP_FF: begin
                fields_ok = fields_ok && pd.is_load && MEM_FORMS_EN[MEM_FORM_FF];
                pd.is_ff  = 1'b1;
              end
              LUMOP_WHOLE: begin
                fields_ok = fields_ok && vm && (nf == 3'd0 || nf == 3'd1 || nf == 3'd3 ||
                    nf == 3'd7) && (pd.is_load || funct3 == VWIDTH_8);
                pd.uses_vtype = 1'b0;
                pd.vd_seg = 1'b0;
                unique case (nf)
                  3'd1:    pd.vd_shape = shape(EMUL_FIXED, 3'sd1);
                  3'd3:    pd.vd_shape = shape(EMUL_FIXED, 3'sd2);
                  3'd7:    pd.vd_shape = shape(EMUL_FIXED, 3'sd3);
                  default: pd.vd_shape = shape(EMUL_FIXED, 3'sd0);
                endcase
              end
              LUMOP_MASK: begin
                fields_ok   = fields_ok && vm && (nf == 3'd0) && (funct3 == VWIDTH_8) &&
                    MEM_FORMS_EN[MEM_FORM_MASK];
                pd.vd_seg   = 1'b0;
                pd.vd_shape = shape(EMUL_FIXED, 3'sd0);
              end
              default:    fields_ok = 1'b0;
            endcase
          end
          MOP_STRIDE: ;
          default: begin
            if (!MEM_FORMS_EN[MEM_FORM_INDEXED]) fields_ok = 1'b0;
            // indexed: data at SEW, index at EEW
            pd.vd_shape  = shape(EMUL_LMUL, 3'sd0);
            pd.vs2_rd    = 1'b1;
            pd.vs2_shape = shape(EMUL_EEW, 3'sd0);
            pd.vs2_ovl   = pd.is_load ? OVL_INDEX : OVL_FREE;
          end
        endcase
        if (nf != 3'd0 && pd.vd_seg && !MEM_FORMS_EN[MEM_FORM_SEGMENT]) fields_ok = 1'b0;
        pd.illegal = !fields_ok;
      end

      // CSR ACCESS
      OPC_SYSTEM: begin
        pd.cls      = CLS_CSR;
        pd.csr_port = csr_port;
        pd.csr_wen  = csr_wen;
        pd.illegal  = (funct3[1:0] == 2'b00) || !csr_known || (csr_wen && csr_addr[11:10] == 2'b11);
      end

      default: pd.illegal = 1'b1;
    endcase

    // A mask destination keeps its tail bits, so its old value is read
    if (pd.mask_vd) pd.vd_rd = 1'b1;

    // Instructions for a unit outside this build are illegal.
    if (pd.cls == CLS_VEC && !pd.illegal && !FU_EN[pd.fu]) pd.illegal = 1'b1;

    // FP moves and slides of the permute unit take their scalar from the FP
    // registers, so they come with the FPU. FP reductions also need the
    // permute unit's FP adders.
    if (pd.cls == CLS_VEC && pd.fu == FU_PERM && pd.fpw != FPW_NONE) begin
      if (!FU_EN[FU_FPU]) pd.illegal = 1'b1;
      if (!PERM_FP_REDUCE && pd.vstart_zero) pd.illegal = 1'b1;
    end
  end

  assign pd_o = pd;

endmodule
