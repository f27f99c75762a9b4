// Reference decoder for the issue unit testbench, written from the RVV 1.0 tables.
package pv_issue_ref_pkg;
  import pv_pkg::*;

  // STATE SEEN BY AN INSTRUCTION
  typedef struct {
    vtype_t vtype;
    int     vl;
    int     vstart;
    int     vxrm;
  } ref_state_t;

  // CSR ACCESS EXPECTED AT DISPATCH
  typedef struct {
    bit          active;
    int          port;    // 0 issue, 1 commit, 2 vrf, 3 error log
    bit [11:0]   addr;
    bit          wen;
    int          op;      // 1 write, 2 set, 3 clear
    logic [63:0] source;
  } ref_csr_t;

  typedef struct {
    uop_t     uop;
    ref_csr_t csr;
    bit       changes_vtype;
    bit       is_ff;
  } ref_out_t;

  // OPERAND KINDS
  typedef enum int {
    K_NONE,
    K_SEW,    // vector group at SEW
    K_WIDE,   // vector group at 2 x SEW
    K_MASK,   // one register of mask bits
    K_ELEM0,  // element 0 of one register
    K_EXT2,   // group at SEW/2
    K_EXT4,
    K_EXT8,
    K_EI16,   // group at EEW 16
    K_WHOLE   // nr whole registers
  } kind_t;

  typedef struct {
    string name;
    fu_e   fu;
    kind_t d;
    kind_t s2;
    kind_t s1;
    bit    d_read;         // vd is also a source
    bit    v0_write_ok;    // masked form may have vd = v0
    bit    no_ovl_s2;      // vd may not overlap vs2 at all
    bit    no_ovl_s1;
    bit    vstart0;
    bit    depends_vtype;
    int    fp;             // 0 none, 1 SEW float, 2 2*SEW float, 3 both
    bit    scalar_ret;
    bit    fp_flags;
    int    whole;          // register count of whole-register forms
    bit    reduction;
    bit    wide_red;       // widening reduction, result at 2 x SEW in element 0
  } op_t;

  // OP-V FUNCT6 TABLES
  // Each returns a name and the allowed forms as a string of V, X, I or F.
  function automatic void opi_table(input int f6, output string name, output string forms);
    name  = "";
    forms = "";
    case (f6)
      'h00: begin
        name  = "vadd";
        forms = "VXI";
      end
      'h02: begin
        name  = "vsub";
        forms = "VX";
      end
      'h03: begin
        name  = "vrsub";
        forms = "XI";
      end
      'h04: begin
        name  = "vminu";
        forms = "VX";
      end
      'h05: begin
        name  = "vmin";
        forms = "VX";
      end
      'h06: begin
        name  = "vmaxu";
        forms = "VX";
      end
      'h07: begin
        name  = "vmax";
        forms = "VX";
      end
      'h09: begin
        name  = "vand";
        forms = "VXI";
      end
      'h0a: begin
        name  = "vor";
        forms = "VXI";
      end
      'h0b: begin
        name  = "vxor";
        forms = "VXI";
      end
      'h0c: begin
        name  = "vrgather";
        forms = "VXI";
      end
      'h0e: begin
        name  = "vslideup";
        forms = "VXI";
      end
      'h0f: begin
        name  = "vslidedown";
        forms = "XI";
      end
      'h10: begin
        name  = "vadc";
        forms = "VXI";
      end
      'h11: begin
        name  = "vmadc";
        forms = "VXI";
      end
      'h12: begin
        name  = "vsbc";
        forms = "VX";
      end
      'h13: begin
        name  = "vmsbc";
        forms = "VX";
      end
      'h17: begin
        name  = "vmerge";
        forms = "VXI";
      end
      'h18: begin
        name  = "vmseq";
        forms = "VXI";
      end
      'h19: begin
        name  = "vmsne";
        forms = "VXI";
      end
      'h1a: begin
        name  = "vmsltu";
        forms = "VX";
      end
      'h1b: begin
        name  = "vmslt";
        forms = "VX";
      end
      'h1c: begin
        name  = "vmsleu";
        forms = "VXI";
      end
      'h1d: begin
        name  = "vmsle";
        forms = "VXI";
      end
      'h1e: begin
        name  = "vmsgtu";
        forms = "XI";
      end
      'h1f: begin
        name  = "vmsgt";
        forms = "XI";
      end
      'h20: begin
        name  = "vsaddu";
        forms = "VXI";
      end
      'h21: begin
        name  = "vsadd";
        forms = "VXI";
      end
      'h22: begin
        name  = "vssubu";
        forms = "VX";
      end
      'h23: begin
        name  = "vssub";
        forms = "VX";
      end
      'h25: begin
        name  = "vsll";
        forms = "VXI";
      end
      'h27: begin
        name  = "vsmul";
        forms = "VXI";
      end
      'h28: begin
        name  = "vsrl";
        forms = "VXI";
      end
      'h29: begin
        name  = "vsra";
        forms = "VXI";
      end
      'h2a: begin
        name  = "vssrl";
        forms = "VXI";
      end
      'h2b: begin
        name  = "vssra";
        forms = "VXI";
      end
      'h2c: begin
        name  = "vnsrl";
        forms = "VXI";
      end
      'h2d: begin
        name  = "vnsra";
        forms = "VXI";
      end
      'h2e: begin
        name  = "vnclipu";
        forms = "VXI";
      end
      'h2f: begin
        name  = "vnclip";
        forms = "VXI";
      end
      'h30: begin
        name  = "vwredsumu";
        forms = "V";
      end
      'h31: begin
        name  = "vwredsum";
        forms = "V";
      end
      default: ;
    endcase
  endfunction

  function automatic void opm_table(input int f6, output string name, output string forms);
    string red[8] = '{
        "vredsum",
        "vredand",
        "vredor",
        "vredxor",
        "vredminu",
        "vredmin",
        "vredmaxu",
        "vredmax"
    };
    string mlog[8] = '{"vmandn", "vmand", "vmor", "vmxor", "vmorn", "vmnand", "vmnor", "vmxnor"};
    string mul[8] = '{"vdivu", "vdiv", "vremu", "vrem", "vmulhu", "vmul", "vmulhsu", "vmulh"};
    string wadd[8] = '{
        "vwaddu",
        "vwadd",
        "vwsubu",
        "vwsub",
        "vwaddu.w",
        "vwadd.w",
        "vwsubu.w",
        "vwsub.w"
    };
    name  = "";
    forms = "";
    if (f6 < 8) begin
      name  = red[f6];
      forms = "V";
    end else if (f6 >= 'h18 && f6 <= 'h1f) begin
      name  = mlog[f6-'h18];
      forms = "V";
    end else if (f6 >= 'h20 && f6 <= 'h27) begin
      name  = mul[f6-'h20];
      forms = "VX";
    end else if (f6 >= 'h30 && f6 <= 'h37) begin
      name  = wadd[f6-'h30];
      forms = "VX";
    end else begin
      case (f6)
        'h08: begin
          name  = "vaaddu";
          forms = "VX";
        end
        'h09: begin
          name  = "vaadd";
          forms = "VX";
        end
        'h0a: begin
          name  = "vasubu";
          forms = "VX";
        end
        'h0b: begin
          name  = "vasub";
          forms = "VX";
        end
        'h0e: begin
          name  = "vslide1up";
          forms = "X";
        end
        'h0f: begin
          name  = "vslide1down";
          forms = "X";
        end
        'h10: begin
          name  = "wxunary0";
          forms = "VX";
        end
        'h12: begin
          name  = "xunary0";
          forms = "V";
        end
        'h14: begin
          name  = "munary0";
          forms = "V";
        end
        'h17: begin
          name  = "vcompress";
          forms = "V";
        end
        'h29: begin
          name  = "vmadd";
          forms = "VX";
        end
        'h2b: begin
          name  = "vnmsub";
          forms = "VX";
        end
        'h2d: begin
          name  = "vmacc";
          forms = "VX";
        end
        'h2f: begin
          name  = "vnmsac";
          forms = "VX";
        end
        'h38: begin
          name  = "vwmulu";
          forms = "VX";
        end
        'h3a: begin
          name  = "vwmulsu";
          forms = "VX";
        end
        'h3b: begin
          name  = "vwmul";
          forms = "VX";
        end
        'h3c: begin
          name  = "vwmaccu";
          forms = "VX";
        end
        'h3d: begin
          name  = "vwmacc";
          forms = "VX";
        end
        'h3e: begin
          name  = "vwmaccus";
          forms = "X";
        end
        'h3f: begin
          name  = "vwmaccsu";
          forms = "VX";
        end
        default: ;
      endcase
    end
  endfunction

  function automatic void opf_table(input int f6, output string name, output string forms);
    string fma[8] = '{
        "vfmadd",
        "vfnmadd",
        "vfmsub",
        "vfnmsub",
        "vfmacc",
        "vfnmacc",
        "vfmsac",
        "vfnmsac"
    };
    name  = "";
    forms = "";
    if (f6 >= 'h28 && f6 <= 'h2f) begin
      name  = fma[f6-'h28];
      forms = "VF";
    end else begin
      case (f6)
        'h00: begin
          name  = "vfadd";
          forms = "VF";
        end
        'h01: begin
          name  = "vfredusum";
          forms = "V";
        end
        'h02: begin
          name  = "vfsub";
          forms = "VF";
        end
        'h03: begin
          name  = "vfredosum";
          forms = "V";
        end
        'h04: begin
          name  = "vfmin";
          forms = "VF";
        end
        'h05: begin
          name  = "vfredmin";
          forms = "V";
        end
        'h06: begin
          name  = "vfmax";
          forms = "VF";
        end
        'h07: begin
          name  = "vfredmax";
          forms = "V";
        end
        'h08: begin
          name  = "vfsgnj";
          forms = "VF";
        end
        'h09: begin
          name  = "vfsgnjn";
          forms = "VF";
        end
        'h0a: begin
          name  = "vfsgnjx";
          forms = "VF";
        end
        'h0e: begin
          name  = "vfslide1up";
          forms = "F";
        end
        'h0f: begin
          name  = "vfslide1down";
          forms = "F";
        end
        'h10: begin
          name  = "wfunary0";
          forms = "VF";
        end
        'h12: begin
          name  = "funary0";
          forms = "V";
        end
        'h13: begin
          name  = "funary1";
          forms = "V";
        end
        'h17: begin
          name  = "vfmerge";
          forms = "F";
        end
        'h18: begin
          name  = "vmfeq";
          forms = "VF";
        end
        'h19: begin
          name  = "vmfle";
          forms = "VF";
        end
        'h1b: begin
          name  = "vmflt";
          forms = "VF";
        end
        'h1c: begin
          name  = "vmfne";
          forms = "VF";
        end
        'h1d: begin
          name  = "vmfgt";
          forms = "F";
        end
        'h1f: begin
          name  = "vmfge";
          forms = "F";
        end
        'h20: begin
          name  = "vfdiv";
          forms = "VF";
        end
        'h21: begin
          name  = "vfrdiv";
          forms = "F";
        end
        'h24: begin
          name  = "vfmul";
          forms = "VF";
        end
        'h27: begin
          name  = "vfrsub";
          forms = "F";
        end
        'h30: begin
          name  = "vfwadd";
          forms = "VF";
        end
        'h31: begin
          name  = "vfwredusum";
          forms = "V";
        end
        'h32: begin
          name  = "vfwsub";
          forms = "VF";
        end
        'h33: begin
          name  = "vfwredosum";
          forms = "V";
        end
        'h34: begin
          name  = "vfwadd.w";
          forms = "VF";
        end
        'h36: begin
          name  = "vfwsub.w";
          forms = "VF";
        end
        'h38: begin
          name  = "vfwmul";
          forms = "VF";
        end
        'h3c: begin
          name  = "vfwmacc";
          forms = "VF";
        end
        'h3d: begin
          name  = "vfwnmacc";
          forms = "VF";
        end
        'h3e: begin
          name  = "vfwmsac";
          forms = "VF";
        end
        'h3f: begin
          name  = "vfwnmsac";
          forms = "VF";
        end
        default: ;
      endcase
    end
  endfunction

  function automatic bit has_form(input string forms, input byte form);
    foreach (forms[i]) if (forms[i] == form) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit starts_with(input string s, input string prefix);
    if (s.len() < prefix.len()) return 1'b0;
    return s.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // OP-V INSTRUCTION PROPERTIES
  // Returns 0 when the encoding is reserved.
  function automatic bit opv_op(input logic [31:0] insn, output op_t op);
    int    f6 = int'(insn[31:26]);
    int    f3 = int'(insn[14:12]);
    bit    vm = insn[25];
    int    rs1 = int'(insn[19:15]);
    int    rs2 = int'(insn[24:20]);
    byte   form;
    string name;
    string forms;

    op = '{
        name: "",
        fu: FU_ALU,
        d: K_SEW,
        s2: K_SEW,
        s1: K_NONE,
        d_read: 0,
        v0_write_ok: 0,
        no_ovl_s2: 0,
        no_ovl_s1: 0,
        vstart0: 0,
        depends_vtype: 1,
        fp: 0,
        scalar_ret: 0,
        fp_flags: 0,
        whole: 0,
        reduction: 0,
        wide_red: 0
    };
    case (f3)
      0: begin
        opi_table(f6, name, forms);
        form = "V";
      end
      3: begin
        opi_table(f6, name, forms);
        form = "I";
      end
      4: begin
        opi_table(f6, name, forms);
        form = "X";
      end
      2: begin
        opm_table(f6, name, forms);
        form = "V";
      end
      6: begin
        opm_table(f6, name, forms);
        form = "X";
      end
      1: begin
        opf_table(f6, name, forms);
        form = "V";
      end
      5: begin
        opf_table(f6, name, forms);
        form = "F";
      end
      default: return 0;
    endcase
    if (name == "" || !has_form(forms, form)) return 0;
    if (form == "V") op.s1 = K_SEW;

    // names that depend on the form or on a sub-opcode field
    if (name == "vslideup" && form == "V") name = "vrgatherei16";
    if (name == "vsmul" && form == "I") name = "vmvnr";
    if (name == "vmerge" && vm) name = "vmv.v";
    if (name == "vfmerge" && vm) name = "vfmv.v.f";
    if (name == "wxunary0") begin
      if (form == "X") name = (rs2 == 0) ? "vmv.s.x" : "";
      else if (rs1 == 0) name = "vmv.x.s";
      else if (rs1 == 16) name = "vcpop";
      else if (rs1 == 17) name = "vfirst";
      else name = "";
    end
    if (name == "wfunary0") begin
      if (form == "F") name = (rs2 == 0) ? "vfmv.s.f" : "";
      else name = (rs1 == 0) ? "vfmv.f.s" : "";
    end
    if (name == "xunary0") begin
      case (rs1)
        2, 3: name = "vext8";
        4, 5: name = "vext4";
        6, 7: name = "vext2";
        default: name = "";
      endcase
    end
    if (name == "munary0") begin
      case (rs1)
        1: name = "vmsbf";
        2: name = "vmsof";
        3: name = "vmsif";
        16: name = "viota";
        17: name = (rs2 == 0) ? "vid" : "";
        default: name = "";
      endcase
    end
    if (name == "funary0") begin
      case (rs1)
        0, 1, 6, 7: name = "vfcvt.int.f";
        2, 3: name = "vfcvt.f.int";
        8, 9, 14, 15: name = "vfwcvt.int.f";
        10, 11: name = "vfwcvt.f.int";
        12: name = "vfwcvt.f.f";
        16, 17, 22, 23: name = "vfncvt.int.f";
        18, 19: name = "vfncvt.f.int";
        20, 21: name = "vfncvt.f.f";
        default: name = "";
      endcase
    end
    if (name == "funary1") name = (rs1 == 0 || rs1 == 4 || rs1 == 5 || rs1 == 16) ? "vfunary1" : "";
    if (name == "") return 0;
    op.name = name;

    // fixed vm bit
    if (name inside {"vadc", "vsbc"} && vm) return 0;
    if (name inside {"vmv.v", "vfmv.v.f"} && rs2 != 0) return 0;
    if (!vm && (name inside {"vmvnr", "vmv.x.s", "vmv.s.x", "vfmv.f.s", "vfmv.s.f", "vcompress"} ||
                (f3 == 2 && f6 >= 'h18 && f6 <= 'h1f)))
      return 0;

    // unit
    if (f3 == 1 || f3 == 5) begin
      op.fu       = FU_FPU;
      op.fp       = 1;
      op.fp_flags = 1;
    end
    if (name inside {"vsmul", "vdivu", "vdiv", "vremu", "vrem", "vmulhu", "vmul", "vmulhsu",
                     "vmulh", "vmadd", "vnmsub", "vmacc", "vnmsac", "vwmulu", "vwmulsu", "vwmul",
                     "vwmaccu", "vwmacc", "vwmaccus", "vwmaccsu"})
      op.fu = FU_MUL;
    if (name inside {"vrgather", "vrgatherei16", "vslideup", "vslidedown", "vslide1up",
                     "vslide1down", "vfslide1up", "vfslide1down", "vcompress", "vcpop", "vfirst",
                     "viota", "vid", "vmsbf", "vmsif", "vmsof", "vmv.x.s", "vmv.s.x", "vfmv.f.s",
                     "vfmv.s.f"} || starts_with(
            name, "vred"
        ) || starts_with(
            name, "vwred"
        ) || starts_with(
            name, "vfred"
        ) || starts_with(
            name, "vfwred"
        ))
      op.fu = FU_PERM;
    if (name inside {"vfslide1up", "vfslide1down", "vfmv.f.s", "vfmv.s.f"}) op.fp_flags = 0;

    // operand kinds
    if (starts_with(name, "vred") || starts_with(name, "vfred")) begin
      op.d = K_ELEM0;
      op.s1 = K_ELEM0;
      op.reduction = 1;
    end
    if (starts_with(name, "vwred") || starts_with(name, "vfwred")) begin
      op.d = K_ELEM0;
      op.s1 = K_ELEM0;
      op.wide_red = 1;
      op.reduction = 1;
      if (op.fp != 0) op.fp = 3;
    end
    if (op.reduction) op.vstart0 = 1;
    if (name inside {"vmadc", "vmsbc", "vmseq", "vmsne", "vmsltu", "vmslt", "vmsleu", "vmsle",
                     "vmsgtu", "vmsgt", "vmfeq", "vmfle", "vmflt", "vmfne", "vmfgt", "vmfge"})
      op.d = K_MASK;
    if (f3 == 2 && f6 >= 'h18 && f6 <= 'h1f) begin
      op.d  = K_MASK;
      op.s2 = K_MASK;
      op.s1 = K_MASK;
    end
    if (name inside {"vnsrl", "vnsra", "vnclipu", "vnclip"}) op.s2 = K_WIDE;
    if (name inside {"vwaddu", "vwadd", "vwsubu", "vwsub", "vwmulu", "vwmulsu", "vwmul",
                     "vwmaccu", "vwmacc", "vwmaccus", "vwmaccsu", "vfwadd", "vfwsub", "vfwmul",
                     "vfwmacc", "vfwnmacc", "vfwmsac", "vfwnmsac"}) begin
      op.d = K_WIDE;
      if (op.fp != 0) op.fp = 3;
    end
    if (name inside {"vwaddu.w", "vwadd.w", "vwsubu.w", "vwsub.w", "vfwadd.w", "vfwsub.w"}) begin
      op.d  = K_WIDE;
      op.s2 = K_WIDE;
      if (op.fp != 0) op.fp = 3;
    end
    if (name inside {"vmacc", "vnmsac", "vmadd", "vnmsub", "vwmaccu", "vwmacc", "vwmaccus",
                     "vwmaccsu", "vfmadd", "vfnmadd", "vfmsub", "vfnmsub", "vfmacc", "vfnmacc",
                     "vfmsac", "vfnmsac", "vfwmacc", "vfwnmacc", "vfwmsac", "vfwnmsac"})
      op.d_read = 1;
    if (name inside {"vmv.v", "vfmv.v.f", "vid"}) op.s2 = K_NONE;
    if (name == "vext2") begin
      op.s2 = K_EXT2;
      op.s1 = K_NONE;
    end
    if (name == "vext4") begin
      op.s2 = K_EXT4;
      op.s1 = K_NONE;
    end
    if (name == "vext8") begin
      op.s2 = K_EXT8;
      op.s1 = K_NONE;
    end
    if (name inside {"vmv.x.s", "vfmv.f.s"}) begin
      op.d = K_NONE;
      op.s2 = K_ELEM0;
      op.s1 = K_NONE;
      op.scalar_ret = 1;
    end
    if (name inside {"vcpop", "vfirst"}) begin
      op.d = K_NONE;
      op.s2 = K_MASK;
      op.s1 = K_NONE;
      op.scalar_ret = 1;
      op.vstart0 = 1;
    end
    if (name inside {"vmv.s.x", "vfmv.s.f"}) begin
      op.d  = K_ELEM0;
      op.s2 = K_NONE;
    end
    if (name inside {"vmsbf", "vmsif", "vmsof"}) begin
      op.d = K_MASK;
      op.s2 = K_MASK;
      op.s1 = K_NONE;
      op.no_ovl_s2 = 1;
      op.vstart0 = 1;
    end
    if (name == "viota") begin
      op.s2 = K_MASK;
      op.s1 = K_NONE;
      op.no_ovl_s2 = 1;
      op.vstart0 = 1;
    end
    if (name == "vid") op.s1 = K_NONE;
    if (name == "vcompress") begin
      op.s1 = K_MASK;
      op.no_ovl_s2 = 1;
      op.no_ovl_s1 = 1;
      op.vstart0 = 1;
    end
    if (name inside {"vrgather", "vrgatherei16"}) begin
      op.no_ovl_s2 = 1;
      op.no_ovl_s1 = 1;
    end
    if (name == "vrgatherei16") op.s1 = K_EI16;
    if (name inside {"vslideup", "vslide1up", "vfslide1up"}) op.no_ovl_s2 = 1;
    if (name inside {"vfunary1", "vfcvt.int.f", "vfcvt.f.int"}) op.s1 = K_NONE;
    if (starts_with(name, "vfwcvt")) begin
      op.d  = K_WIDE;
      op.s1 = K_NONE;
      op.fp = (name == "vfwcvt.f.f") ? 3 : (name == "vfwcvt.f.int") ? 2 : 1;
    end
    if (starts_with(name, "vfncvt")) begin
      op.s2 = K_WIDE;
      op.s1 = K_NONE;
      op.fp = (name == "vfncvt.f.f") ? 3 : (name == "vfncvt.f.int") ? 1 : 2;
    end
    if (name == "vmvnr") begin
      op.whole = rs1 + 1;
      if (!(op.whole inside {1, 2, 4, 8})) return 0;
      op.d = K_WHOLE;
      op.s2 = K_WHOLE;
      op.s1 = K_NONE;
    end
    if (form != "V") op.s1 = K_NONE;
    // mask destinations and reduction results may be v0 under a mask, except vmsbf/sif/of
    op.v0_write_ok = (op.d == K_MASK || op.reduction) && !(name inside {"vmsbf", "vmsif", "vmsof"});
    return 1;
  endfunction

  // GROUP ARITHMETIC IN EIGHTHS OF A REGISTER
  function automatic int lmul_eighths(input vtype_t vt);
    case (vt.vlmul)
      3'b000:  return 8;
      3'b001:  return 16;
      3'b010:  return 32;
      3'b011:  return 64;
      3'b101:  return 1;
      3'b110:  return 2;
      3'b111:  return 4;
      default: return 0;
    endcase
  endfunction

  function automatic int regs_of(input int eighths);
    return (eighths < 8) ? 1 : eighths / 8;
  endfunction

  function automatic bit aligned(input int reg_index, input int eighths);
    return (eighths <= 8) || (reg_index % (eighths / 8) == 0);
  endfunction

  function automatic bit overlapped(input int a, input int a_regs, input int b, input int b_regs);
    return (a < b + b_regs) && (b < a + a_regs);
  endfunction

  // RVV 1.0 section 5.2 for a destination group and one source group
  function automatic bit overlap_legal(input int d, input int d_eew, input int d_eighths,
                                       input int s, input int s_eew, input int s_eighths);
    int d_regs = regs_of(d_eighths);
    int s_regs = regs_of(s_eighths);
    if (!overlapped(d, d_regs, s, s_regs)) return 1;
    if (d_eew == s_eew) return 1;
    if (d_eew < s_eew) return d == s;
    return s_eighths >= 8 && (s + s_regs == d + d_regs);
  endfunction

  // EEW in bits and EMUL in eighths of an operand kind
  function automatic void kind_shape(input kind_t k, input int sew, input int lmul8,
                                     input int whole, output int eew, output int eighths);
    case (k)
      K_SEW: begin
        eew = sew;
        eighths = lmul8;
      end
      K_WIDE: begin
        eew = 2 * sew;
        eighths = 2 * lmul8;
      end
      K_MASK: begin
        eew = 1;
        eighths = 8;
      end
      K_ELEM0: begin
        eew = sew;
        eighths = 8;
      end
      K_EXT2: begin
        eew = sew / 2;
        eighths = lmul8 / 2;
      end
      K_EXT4: begin
        eew = sew / 4;
        eighths = lmul8 / 4;
      end
      K_EXT8: begin
        eew = sew / 8;
        eighths = lmul8 / 8;
      end
      K_EI16: begin
        eew = 16;
        eighths = 16 * lmul8 / sew;
      end
      K_WHOLE: begin
        eew = sew;
        eighths = 8 * whole;
      end
      default: begin
        eew = 0;
        eighths = 0;
      end
    endcase
  endfunction

  function automatic bit fp_width(input int bits);
    return bits == 32 || (bits == 64 && HAS_FP64);
  endfunction

  function automatic vreg_range_t range_of(input bit en, input int base, input int regs);
    vreg_range_t r;
    r = '0;
    if (en) begin
      r.en    = 1'b1;
      r.base  = 5'(base);
      r.nregs = 4'(regs);
    end
    return r;
  endfunction

  // OP-V ARITHMETIC
  function automatic void decode_arith(input logic [31:0] insn, input ref_state_t st,
                                       input logic [NUM_FU-1:0] fu_en, inout uop_t u);
    op_t op;
    int sew, lmul8, vd, vs1, vs2;
    bit vm;
    int d_eew, d_e8, s2_eew, s2_e8, s1_eew, s1_e8;
    bit ok;
    bit widens;
    vd  = int'(insn[11:7]);
    vs1 = int'(insn[19:15]);
    vs2 = int'(insn[24:20]);
    vm  = insn[25];
    if (!opv_op(insn, op)) begin
      u.illegal = 1;
      return;
    end
    sew   = 8 << st.vtype.vsew;
    lmul8 = lmul_eighths(st.vtype);
    ok    = 1;

    if (op.depends_vtype && st.vtype.vill) ok = 0;
    if (!fu_en[op.fu]) ok = 0;
    if (op.vstart0 && st.vstart != 0) ok = 0;
    widens = (op.d == K_WIDE) || (op.s2 == K_WIDE) || op.wide_red;
    if (ok && widens && 2 * sew > ELEN) ok = 0;
    if (ok && op.fp == 1 && !fp_width(sew)) ok = 0;
    if (ok && op.fp == 2 && !fp_width(2 * sew)) ok = 0;
    if (ok && op.fp == 3 && !(fp_width(sew) && fp_width(2 * sew))) ok = 0;

    kind_shape(op.d, sew, lmul8, op.whole, d_eew, d_e8);
    kind_shape(op.s2, sew, lmul8, op.whole, s2_eew, s2_e8);
    kind_shape(op.s1, sew, lmul8, op.whole, s1_eew, s1_e8);
    if (ok && op.d != K_NONE && (d_e8 < 1 || d_e8 > 64 || !aligned(vd, d_e8))) ok = 0;
    if (ok && op.s2 != K_NONE && (s2_eew < 8 && op.s2 != K_MASK)) ok = 0;
    if (ok && op.s2 != K_NONE && (s2_e8 < 1 || s2_e8 > 64 || !aligned(vs2, s2_e8))) ok = 0;
    if (ok && op.s1 != K_NONE && (s1_e8 < 1 || s1_e8 > 64 || !aligned(vs1, s1_e8))) ok = 0;

    // overlap
    if (ok && op.d != K_NONE && !op.reduction) begin
      if (op.s2 != K_NONE) begin
        if (op.no_ovl_s2) begin
          if (overlapped(vd, regs_of(d_e8), vs2, regs_of(s2_e8))) ok = 0;
        end else if (!overlap_legal(vd, d_eew, d_e8, vs2, s2_eew, s2_e8)) ok = 0;
      end
      if (op.s1 != K_NONE) begin
        if (op.no_ovl_s1) begin
          if (overlapped(vd, regs_of(d_e8), vs1, regs_of(s1_e8))) ok = 0;
        end else if (!overlap_legal(vd, d_eew, d_e8, vs1, s1_eew, s1_e8)) ok = 0;
      end
    end
    if (ok && op.d != K_NONE && !vm && vd == 0 && !op.v0_write_ok) ok = 0;

    if (!ok) begin
      u.illegal = 1;
      return;
    end
    u.fu         = op.fu;
    u.rd_vd      = range_of(op.d != K_NONE, vd, regs_of(d_e8));
    // A mask destination keeps its tail bits, so its old value is always read.
    u.rs_vd      = range_of(op.d_read || op.d == K_MASK, vd, regs_of(d_e8));
    u.rs_vs2     = range_of(op.s2 != K_NONE, vs2, regs_of(s2_e8));
    u.rs_vs1     = range_of(op.s1 != K_NONE, vs1, regs_of(s1_e8));
    u.rs_v0      = !vm;
    u.wide_vd    = (op.d == K_WIDE) || op.wide_red;
    u.wide_vs2   = (op.s2 == K_WIDE);
    u.mask_vd    = (op.d == K_MASK);
    u.scalar_ret = op.scalar_ret;
    u.is_fp      = op.fp_flags && (op.fu == FU_FPU || op.reduction);
  endfunction

  // VECTOR LOADS AND STORES
  function automatic void decode_mem(input logic [31:0] insn, input ref_state_t st,
                                     input logic [NUM_FU-1:0] fu_en,
                                     input logic [3:0] forms_en, inout uop_t u,
                                     output bit is_ff);
    bit load = (insn[6:0] == 7'b0000111);
    int nf = int'(insn[31:29]) + 1;
    bit mew = insn[28];
    int mop = int'(insn[27:26]);
    bit vm = insn[25];
    int umop = int'(insn[24:20]);
    int width = int'(insn[14:12]);
    int vd = int'(insn[11:7]);
    int vs2 = int'(insn[24:20]);
    int eew, sew, lmul8, data_e8, data_regs, index_e8, eew_code;
    bit ok, indexed, whole, mask_form;
    is_ff = 0;
    case (width)
      0: begin
        eew = 8;
        eew_code = 0;
      end
      5: begin
        eew = 16;
        eew_code = 1;
      end
      6: begin
        eew = 32;
        eew_code = 2;
      end
      7: begin
        eew = 64;
        eew_code = 3;
      end
      default: begin
        u.illegal = 1;
        return;
      end
    endcase
    ok = !mew && eew <= ELEN;
    indexed = (mop == 1 || mop == 3);
    whole = (mop == 0 && umop == 8);
    mask_form = (mop == 0 && umop == 11);
    if (mop == 0 && !(umop inside {0, 8, 11, 16})) ok = 0;
    if (mop == 0 && umop == 16) begin
      if (!load) ok = 0;
      is_ff = 1;
    end
    if (whole && (!vm || !(nf inside {1, 2, 4, 8}) || (!load && eew != 8))) ok = 0;
    if (mask_form && (!vm || nf != 1 || eew != 8)) ok = 0;
    if (!fu_en[load?FU_LD : FU_ST]) ok = 0;
    if (indexed && !forms_en[MEM_FORM_INDEXED]) ok = 0;
    if (mop == 0 && umop == 16 && !forms_en[MEM_FORM_FF]) ok = 0;
    if (mask_form && !forms_en[MEM_FORM_MASK]) ok = 0;
    if (nf > 1 && !whole && !forms_en[MEM_FORM_SEGMENT]) ok = 0;

    sew   = 8 << st.vtype.vsew;
    lmul8 = lmul_eighths(st.vtype);
    if (ok && !whole && st.vtype.vill) ok = 0;
    data_e8  = 0;
    index_e8 = 0;
    if (ok) begin
      if (whole) data_e8 = 8 * nf;
      else if (mask_form) data_e8 = 8;
      else if (indexed) begin
        data_e8  = lmul8;
        index_e8 = eew * lmul8 / sew;
      end else data_e8 = eew * lmul8 / sew;
      if (data_e8 < 1 || data_e8 > 64 || !aligned(vd, data_e8)) ok = 0;
      if (indexed && (index_e8 < 1 || index_e8 > 64 || !aligned(vs2, index_e8))) ok = 0;
    end
    data_regs = regs_of(data_e8);
    if (ok && !whole) begin
      if (nf * data_regs > 8 || vd + nf * data_regs > 32) ok = 0;
      // One register read at two EEWs is reserved, and a mask counts as EEW 1
      if (!vm && vd == 0) ok = 0;
      if (indexed && !vm && vs2 == 0) ok = 0;
      if (indexed && !load && eew != sew && overlapped(vd, nf * data_regs, vs2, regs_of(index_e8)))
        ok = 0;
      if (load && indexed) begin
        if (nf > 1) begin
          if (overlapped(vd, nf * data_regs, vs2, regs_of(index_e8))) ok = 0;
        end else if (!overlap_legal(vd, sew, data_e8, vs2, eew, index_e8)) ok = 0;
      end
    end
    if (!ok) begin
      is_ff = 0;
      u.illegal = 1;
      return;
    end
    u.fu       = load ? FU_LD : FU_ST;
    u.is_load  = load;
    u.is_store = !load;
    u.mop      = mop_e'(mop);
    u.umop     = 5'(umop);
    u.nf       = 3'(nf - 1);
    u.eew      = 3'(eew_code);
    if (whole) begin
      u.rd_vd = range_of(load, vd, nf);
      u.rs_vd = range_of(!load, vd, nf);
    end else begin
      u.rd_vd = range_of(load, vd, nf * data_regs);
      u.rs_vd = range_of(!load, vd, nf * data_regs);
    end
    u.rs_vs2 = range_of(indexed, vs2, regs_of(index_e8));
    u.rs_v0  = !vm;
  endfunction

  // VSETVL FAMILY
  function automatic void decode_cfg(input logic [31:0] insn, input logic [63:0] rs1,
                                     input logic [63:0] rs2, input ref_state_t st, inout uop_t u);
    logic [63:0] raw;
    longint unsigned avl;
    int sew, lmul8, vlmax, new_vl;
    bit vill;
    vtype_t vt;
    int rd = int'(insn[11:7]);
    int rs1_index = int'(insn[19:15]);
    bit imm_form = insn[31:30] == 2'b11;
    if (insn[31:25] != 7'b1000000 && insn[31] == 1'b1 && !imm_form) begin
      u.illegal = 1;
      return;
    end
    if (insn[31] == 1'b0) raw = 64'(insn[30:20]);
    else if (imm_form) raw = 64'(insn[29:20]);
    else raw = rs2;

    vt = '0;
    vt.vma = raw[7];
    vt.vta = raw[6];
    vt.vsew = raw[5:3];
    vt.vlmul = raw[2:0];
    sew = 8 << raw[5:3];
    lmul8 = lmul_eighths(vt);
    vill = (raw[63:8] != 0) || lmul8 == 0 || raw[5:3] > 3 || sew > ELEN ||
        (lmul8 < 8 && sew * 8 > ELEN * lmul8);
    vlmax = vill ? 0 : (VLEN / sew) * lmul8 / 8;
    if (imm_form) avl = longint'(rs1_index);
    else avl = rs1;

    if (vill) new_vl = 0;
    else if (!imm_form && rs1_index == 0 && rd != 0) new_vl = vlmax;
    else if (!imm_form && rs1_index == 0) new_vl = (st.vl < vlmax) ? st.vl : vlmax;
    else new_vl = (avl > longint'(vlmax)) ? vlmax : int'(avl);
    if (vill) begin
      vt = '0;
      vt.vill = 1;
    end
    u.no_slot = 1;
    u.vtype   = vt;
    u.vl      = VL_W'(new_vl);
    u.result  = 64'(new_vl);
  endfunction

  // CSR ACCESS
  function automatic void decode_csr(input logic [31:0] insn, input logic [63:0] rs1, inout uop_t u,
                                     output ref_csr_t c);
    bit [11:0] addr = insn[31:20];
    int f3 = int'(insn[14:12]);
    bit write;
    c = '{default: 0};
    if (f3 == 0 || f3 == 4) begin
      u.illegal = 1;
      return;
    end
    write = (f3 == 1 || f3 == 5) || insn[19:15] != 0;
    case (addr)
      12'h008, 12'h009, 12'h00f: c.port = 1;
      12'h00a, 12'hc20, 12'hc21, 12'hc22: c.port = 0;
      12'h8c4: c.port = 2;
      12'h8c0, 12'h8c1, 12'h8c2, 12'h8c3: c.port = 3;
      default: begin
        u.illegal = 1;
        return;
      end
    endcase
    if (addr inside {12'hc20, 12'hc21, 12'hc22} && write) begin
      u.illegal = 1;
      return;
    end
    u.no_slot = 1;
    c.active  = 1;
    c.addr    = addr;
    c.wen     = write;
    c.op      = f3 % 4;
    c.source  = (f3 >= 4) ? 64'(insn[19:15]) : rs1;
  endfunction

  // WHOLE INSTRUCTION
  // The result of a CSR access is filled in by the caller, which models the CSRs.
  function automatic ref_out_t ref_decode(
      input logic [31:0] insn, input logic [63:0] rs1, input logic [63:0] rs2,
      input logic [2:0] frm, input logic [TAG_W-1:0] tag, input logic [SLOT_W-1:0] slot,
      input ref_state_t st, input logic [NUM_FU-1:0] fu_en, input logic [3:0] forms_en,
      input bit stop);
    ref_out_t o;
    uop_t u;
    u = '0;
    o.csr = '{default: 0};
    o.changes_vtype = 0;
    o.is_ff = 0;
    u.tag = tag;
    u.slot = slot;
    u.insn = insn;
    u.funct6 = insn[31:26];
    u.funct3 = opcat_e'(insn[14:12]);
    u.vm = insn[25];
    u.vd = insn[11:7];
    u.vs1 = insn[19:15];
    u.vs2 = insn[24:20];
    u.rs1_val = rs1;
    u.rs2_val = rs2;
    u.frm = frm;
    u.vtype = st.vtype;
    u.vl = VL_W'(st.vl);
    u.vstart = ELEM_W'(st.vstart);
    u.vxrm = 2'(st.vxrm);
    u.fu = FU_NONE;
    if (stop) begin
      u.no_slot = 1;
      u.irq_stop = 1;
      o.uop = u;
      return o;
    end
    case (insn[6:0])
      7'b1010111: begin
        if (insn[14:12] == 3'b111) begin
          decode_cfg(insn, rs1, rs2, st, u);
          o.changes_vtype = !u.illegal;
        end else begin
          decode_arith(insn, st, fu_en, u);
          // RISC-V V specification, section 13: a vector FP encoding under a
          // reserved rounding mode is reserved, and this unit raises illegal
          if ((insn[14:12] == 3'b001 || insn[14:12] == 3'b101) && frm > 3'd4) u.illegal = 1;
        end
      end
      7'b0000111, 7'b0100111: decode_mem(insn, st, fu_en, forms_en, u, o.is_ff);
      7'b1110011: decode_csr(insn, rs1, u, o.csr);
      default: u.illegal = 1;
    endcase
    if (u.illegal) begin
      // an illegal instruction keeps only its raw fields and bound state
      u.no_slot = 0;
      u.fu = FU_NONE;
      u.rd_vd = '0;
      u.rs_vd = '0;
      u.rs_vs1 = '0;
      u.rs_vs2 = '0;
      u.rs_v0 = 0;
      u.wide_vd = 0;
      u.wide_vs2 = 0;
      u.mask_vd = 0;
      u.scalar_ret = 0;
      u.is_fp = 0;
      u.is_load = 0;
      u.is_store = 0;
      u.mop = MOP_UNIT;
      u.umop = 0;
      u.nf = 0;
      u.eew = 0;
      u.result = 0;
      u.vtype = st.vtype;
      u.vl = VL_W'(st.vl);
      o.csr = '{default: 0};
      o.changes_vtype = 0;
      o.is_ff = 0;
    end
    o.uop = u;
    return o;
  endfunction

endpackage
