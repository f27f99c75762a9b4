// Reference model of the ALU instructions, element by element.
package pv_alu_ref_pkg;
  import pv_pkg::*;

  localparam int VLENB = VLEN / 8;
  localparam int VRF_BYTES = 32 * VLENB;
  localparam int LANE_BYTES = LANE_W / 8;
  localparam int VRF_WORDS = VRF_BYTES / LANE_BYTES;

  // OPERATIONS
  typedef enum int {
    M_ADD,
    M_SUB,
    M_RSUB,
    M_WADDU,
    M_WADD,
    M_WSUBU,
    M_WSUB,
    M_WADDU_W,
    M_WADD_W,
    M_WSUBU_W,
    M_WSUB_W,
    M_ZEXT2,
    M_SEXT2,
    M_ZEXT4,
    M_SEXT4,
    M_ZEXT8,
    M_SEXT8,
    M_ADC,
    M_SBC,
    M_MADC,
    M_MSBC,
    M_AND,
    M_OR,
    M_XOR,
    M_SLL,
    M_SRL,
    M_SRA,
    M_NSRL,
    M_NSRA,
    M_SEQ,
    M_SNE,
    M_SLTU,
    M_SLT,
    M_SLEU,
    M_SLE,
    M_SGTU,
    M_SGT,
    M_MINU,
    M_MIN,
    M_MAXU,
    M_MAX,
    M_MERGE,
    M_MV,
    M_MVNR,
    M_MANDN,
    M_MAND,
    M_MOR,
    M_MXOR,
    M_MORN,
    M_MNAND,
    M_MNOR,
    M_MXNOR,
    M_SADDU,
    M_SADD,
    M_SSUBU,
    M_SSUB,
    M_AADDU,
    M_AADD,
    M_ASUBU,
    M_ASUB,
    M_SSRL,
    M_SSRA,
    M_NCLIPU,
    M_NCLIP,
    M_COUNT
  } ref_op_e;

  typedef enum int {
    FORM_V,
    FORM_X,
    FORM_I
  } form_e;

  typedef struct {
    ref_op_e         kind;
    form_e           form;
    int              sew;     // bits
    int              lmul8;   // LMUL times 8
    int              vl;
    int              vstart;
    bit              vm;
    int              vxrm;
    int              vd;
    int              vs1;
    int              vs2;
    longint unsigned rs1;
    int              imm;     // five-bit immediate field
    int              nr;      // registers of a whole-register move
  } insn_t;

  // ENCODING TABLE
  function automatic bit is_opm(ref_op_e op);
    return op inside {[M_WADDU : M_SEXT8], [M_MANDN : M_MXNOR], [M_AADDU : M_ASUB]};
  endfunction

  function automatic logic [5:0] funct6_of(ref_op_e op);
    case (op)
      M_ADD:                                                return 6'b000000;
      M_SUB:                                                return 6'b000010;
      M_RSUB:                                               return 6'b000011;
      M_MINU:                                               return 6'b000100;
      M_MIN:                                                return 6'b000101;
      M_MAXU:                                               return 6'b000110;
      M_MAX:                                                return 6'b000111;
      M_AND:                                                return 6'b001001;
      M_OR:                                                 return 6'b001010;
      M_XOR:                                                return 6'b001011;
      M_ADC:                                                return 6'b010000;
      M_MADC:                                               return 6'b010001;
      M_SBC:                                                return 6'b010010;
      M_MSBC:                                               return 6'b010011;
      M_MERGE, M_MV:                                        return 6'b010111;
      M_SEQ:                                                return 6'b011000;
      M_SNE:                                                return 6'b011001;
      M_SLTU:                                               return 6'b011010;
      M_SLT:                                                return 6'b011011;
      M_SLEU:                                               return 6'b011100;
      M_SLE:                                                return 6'b011101;
      M_SGTU:                                               return 6'b011110;
      M_SGT:                                                return 6'b011111;
      M_SADDU:                                              return 6'b100000;
      M_SADD:                                               return 6'b100001;
      M_SSUBU:                                              return 6'b100010;
      M_SSUB:                                               return 6'b100011;
      M_SLL:                                                return 6'b100101;
      M_MVNR:                                               return 6'b100111;
      M_SRL:                                                return 6'b101000;
      M_SRA:                                                return 6'b101001;
      M_SSRL:                                               return 6'b101010;
      M_SSRA:                                               return 6'b101011;
      M_NSRL:                                               return 6'b101100;
      M_NSRA:                                               return 6'b101101;
      M_NCLIPU:                                             return 6'b101110;
      M_NCLIP:                                              return 6'b101111;
      M_AADDU:                                              return 6'b001000;
      M_AADD:                                               return 6'b001001;
      M_ASUBU:                                              return 6'b001010;
      M_ASUB:                                               return 6'b001011;
      M_ZEXT2, M_SEXT2, M_ZEXT4, M_SEXT4, M_ZEXT8, M_SEXT8: return 6'b010010;
      M_MANDN:                                              return 6'b011000;
      M_MAND:                                               return 6'b011001;
      M_MOR:                                                return 6'b011010;
      M_MXOR:                                               return 6'b011011;
      M_MORN:                                               return 6'b011100;
      M_MNAND:                                              return 6'b011101;
      M_MNOR:                                               return 6'b011110;
      M_MXNOR:                                              return 6'b011111;
      M_WADDU:                                              return 6'b110000;
      M_WADD:                                               return 6'b110001;
      M_WSUBU:                                              return 6'b110010;
      M_WSUB:                                               return 6'b110011;
      M_WADDU_W:                                            return 6'b110100;
      M_WADD_W:                                             return 6'b110101;
      M_WSUBU_W:                                            return 6'b110110;
      M_WSUB_W:                                             return 6'b110111;
      default:                                              return 6'b111111;
    endcase
  endfunction

  // vs1 field of vzext and vsext
  function automatic int ext_code(ref_op_e op);
    case (op)
      M_ZEXT8: return 2;
      M_SEXT8: return 3;
      M_ZEXT4: return 4;
      M_SEXT4: return 5;
      M_ZEXT2: return 6;
      default: return 7;
    endcase
  endfunction

  function automatic bit form_ok(ref_op_e op, form_e form);
    case (op)
      M_ADD, M_AND, M_OR, M_XOR, M_ADC, M_MADC, M_MERGE, M_MV, M_SEQ, M_SNE, M_SLEU, M_SLE,
      M_SADDU, M_SADD, M_SLL, M_SRL, M_SRA, M_SSRL, M_SSRA, M_NSRL, M_NSRA, M_NCLIPU, M_NCLIP:
      return 1'b1;
      M_RSUB, M_SGTU, M_SGT: return form != FORM_V;
      M_MVNR: return form == FORM_I;
      M_ZEXT2, M_SEXT2, M_ZEXT4, M_SEXT4, M_ZEXT8, M_SEXT8, M_MANDN, M_MAND, M_MOR, M_MXOR,
      M_MORN, M_MNAND, M_MNOR, M_MXNOR:
      return form == FORM_V;
      default: return form != FORM_I;
    endcase
  endfunction

  // OPERAND WIDTHS
  function automatic bit is_widen(ref_op_e op);
    return op inside {[M_WADDU : M_WSUB_W]};
  endfunction

  function automatic bit is_wide_vs2(ref_op_e op);
    return op inside {[M_WADDU_W : M_WSUB_W], M_NSRL, M_NSRA, M_NCLIPU, M_NCLIP};
  endfunction

  function automatic bit is_narrow(ref_op_e op);
    return op inside {M_NSRL, M_NSRA, M_NCLIPU, M_NCLIP};
  endfunction

  function automatic int ext_factor(ref_op_e op);
    case (op)
      M_ZEXT2, M_SEXT2: return 2;
      M_ZEXT4, M_SEXT4: return 4;
      M_ZEXT8, M_SEXT8: return 8;
      default: return 1;
    endcase
  endfunction

  function automatic bit is_mask_dst(ref_op_e op);
    return op inside {M_MADC, M_MSBC, [M_SEQ : M_SGT]};
  endfunction

  function automatic bit is_mask_logic(ref_op_e op);
    return op inside {[M_MANDN : M_MXNOR]};
  endfunction

  function automatic int dst_eew(insn_t t);
    return is_widen(t.kind) ? 2 * t.sew : t.sew;
  endfunction

  function automatic int vs2_eew(insn_t t);
    if (is_wide_vs2(t.kind)) return 2 * t.sew;
    return t.sew / ext_factor(t.kind);
  endfunction

  // v0 is used as mask, carry or select
  function automatic bit reads_v0(insn_t t);
    if (is_mask_logic(t.kind) || t.kind == M_MVNR || t.kind == M_MV) return 1'b0;
    return !t.vm;
  endfunction

  // Masked-off elements are left alone
  function automatic bit mask_enables(insn_t t);
    if (t.kind inside {M_ADC, M_SBC, M_MADC, M_MSBC, M_MERGE}) return 1'b0;
    return reads_v0(t);
  endfunction

  function automatic bit vs1_is_vector(insn_t t);
    if (t.kind inside {M_MVNR, [M_ZEXT2 : M_SEXT8]}) return 1'b0;
    return t.form == FORM_V;
  endfunction

  function automatic bit vs2_is_read(insn_t t);
    return t.kind != M_MV;
  endfunction

  function automatic int evl_of(insn_t t);
    return (t.kind == M_MVNR) ? t.nr * VLEN / t.sew : t.vl;
  endfunction

  // ARITHMETIC HELPERS
  typedef logic signed [129:0] wide_t;

  function automatic logic [63:0] mask_of(int bits);
    return (bits >= 64) ? '1 : ((64'd1 << bits) - 1);
  endfunction

  function automatic wide_t to_signed(logic [63:0] value, int bits);
    wide_t result;
    result = wide_t'(value & mask_of(bits));
    if (value[bits-1]) result = result - (wide_t'(1) <<< bits);
    return result;
  endfunction

  function automatic wide_t to_unsigned(logic [63:0] value, int bits);
    return wide_t'(value & mask_of(bits));
  endfunction

  // Round off the low d bits of v under vxrm (v may be negative)
  function automatic wide_t roundoff(wide_t v, int d, int vxrm);
    logic  r;
    wide_t low;
    logic  bit_d;
    logic  bit_d1;
    logic  rest;
    if (d == 0) return v;
    low    = v & ((wide_t'(1) <<< d) - 1);
    bit_d  = v[d];
    bit_d1 = v[d-1];
    rest   = (d > 1) ? ((v & ((wide_t'(1) <<< (d - 1)) - 1)) != 0) : 1'b0;
    case (vxrm)
      0: r = bit_d1;
      1: r = bit_d1 && (rest || bit_d);
      2: r = 1'b0;
      default: r = !bit_d && (low != 0);
    endcase
    return (v >>> d) + wide_t'(r);
  endfunction

  // MODEL STATE
  class alu_ref;
    logic [7:0] mem   [VRF_BYTES];
    bit         poison[VRF_WORDS];
    bit         vxsat;

    function logic [63:0] get(int base, int idx, int eew);
      logic [63:0] value = '0;
      int at = base * VLENB + idx * eew / 8;
      for (int b = 0; b < eew / 8; b++) value[8*b+:8] = mem[at+b];
      return value;
    endfunction

    function void put(int base, int idx, int eew, logic [63:0] value);
      int at = base * VLENB + idx * eew / 8;
      for (int b = 0; b < eew / 8; b++) mem[at+b] = value[8*b+:8];
    endfunction

    function bit get_bit(int base, int idx);
      return mem[base*VLENB+idx/8][idx%8];
    endfunction

    function void put_bit(int base, int idx, bit value);
      mem[base*VLENB+idx/8][idx%8] = value;
    endfunction

    function int word_of_elem(int base, int idx, int eew);
      return (base * VLENB + idx * eew / 8) / LANE_BYTES;
    endfunction

    // Poison of the v0 words that feed one mask response
    function bit mask_poison(int first_elem);
      bit p = 0;
      for (int w = first_elem / LANE_W; w <= (first_elem + MASK_W - 1) / LANE_W; w++) begin
        if (w < VLEN / LANE_W) p |= poison[w];
      end
      return p;
    endfunction

    // Run one instruction on the state. A copy of the old state supplies the
    // operands, so destination overlap needs no care here.
    function void run(insn_t t);
      logic [7:0] src[VRF_BYTES];
      bit src_poison[VRF_WORDS];
      int evl;
      int deew;
      int s2eew;
      int lane_eew;
      int step_elems;
      wide_t a;
      wide_t b;
      wide_t r;
      logic [63:0] op1;
      logic [63:0] x;
      bit m;
      bit result_bit;

      src        = mem;
      src_poison = poison;
      vxsat      = 0;
      evl        = evl_of(t);
      deew       = dst_eew(t);
      s2eew      = vs2_eew(t);
      lane_eew   = (s2eew > deew) ? s2eew : deew;
      step_elems = DLEN / lane_eew;

      // Scalar operand truncated to SEW, immediates sign-extended except
      // for shift amounts
      if (t.form == FORM_X) x = t.rs1;
      else if (t.kind inside {M_SLL, M_SRL, M_SRA, M_SSRL, M_SSRA, M_NSRL, M_NSRA, M_NCLIPU,
                            M_NCLIP})
        x = 64'(t.imm);
      else x = {{59{t.imm[4]}}, t.imm[4:0]};

      // MASK-REGISTER LOGICAL
      if (is_mask_logic(t.kind)) begin
        for (int e = t.vstart; e < t.vl; e++) begin
          bit p = src[t.vs2*VLENB+e/8][e%8];
          bit q = src[t.vs1*VLENB+e/8][e%8];
          case (t.kind)
            M_MANDN: result_bit = p & !q;
            M_MAND:  result_bit = p & q;
            M_MOR:   result_bit = p | q;
            M_MXOR:  result_bit = p ^ q;
            M_MORN:  result_bit = p | !q;
            M_MNAND: result_bit = !(p & q);
            M_MNOR:  result_bit = !(p | q);
            default: result_bit = !(p ^ q);
          endcase
          put_bit(t.vd, e, result_bit);
        end
        if (t.vstart < t.vl) begin
          for (int g = t.vstart / DLEN; g <= (t.vl - 1) / DLEN; g++) begin
            for (int l = 0; l < LANES; l++) begin
              int w = (t.vd * VLENB + g * DLEN_B) / LANE_BYTES + l;
              poison[w] = src_poison[w] |
                          src_poison[(t.vs1*VLENB+g*DLEN_B)/LANE_BYTES+l] |
                          src_poison[(t.vs2*VLENB+g*DLEN_B)/LANE_BYTES+l];
            end
          end
        end
        return;
      end

      // ELEMENTS
      for (int e = 0; e < evl; e++) begin
        bit body = (e >= t.vstart);
        bit active;
        bit written;
        m = src[e/8][e%8];
        active = body && (!mask_enables(t) || m);
        written = active || (body && mask_enables(t) && mask_poison((e / step_elems) * step_elems));

        op1 = vs1_is_vector(t) ? '0 : x;
        if (vs1_is_vector(t)) begin
          for (int bt = 0; bt < t.sew / 8; bt++) op1[8*bt+:8] = src[t.vs1*VLENB+e*t.sew/8+bt];
        end
        a = '0;
        for (int bt = 0; bt < s2eew / 8; bt++) a[8*bt+:8] = src[t.vs2*VLENB+e*s2eew/8+bt];

        if (is_mask_dst(t.kind)) begin
          wide_t ua = to_unsigned(a[63:0], t.sew);
          wide_t ub = to_unsigned(op1, t.sew);
          wide_t sa = to_signed(a[63:0], t.sew);
          wide_t sb = to_signed(op1, t.sew);
          wide_t cin = (!t.vm) ? wide_t'(m) : '0;
          case (t.kind)
            M_SEQ:   result_bit = (ua == ub);
            M_SNE:   result_bit = (ua != ub);
            M_SLTU:  result_bit = (ua < ub);
            M_SLT:   result_bit = (sa < sb);
            M_SLEU:  result_bit = (ua <= ub);
            M_SLE:   result_bit = (sa <= sb);
            M_SGTU:  result_bit = (ua > ub);
            M_SGT:   result_bit = (sa > sb);
            M_MADC:  result_bit = (ua + ub + cin) >= (wide_t'(1) <<< t.sew);
            default: result_bit = (ua - ub - cin) < 0;
          endcase
          if (active) put_bit(t.vd, e, result_bit);
          continue;
        end

        case (t.kind)
          M_ADD: r = to_unsigned(a[63:0], t.sew) + to_unsigned(op1, t.sew);
          M_SUB: r = to_unsigned(a[63:0], t.sew) - to_unsigned(op1, t.sew);
          M_RSUB: r = to_unsigned(op1, t.sew) - to_unsigned(a[63:0], t.sew);
          M_WADDU, M_WADDU_W, M_WSUBU, M_WSUBU_W: begin
            b = to_unsigned(op1, t.sew);
            a = to_unsigned(a[63:0], s2eew);
            r = (t.kind inside {M_WADDU, M_WADDU_W}) ? a + b : a - b;
          end
          M_WADD, M_WADD_W, M_WSUB, M_WSUB_W: begin
            b = to_signed(op1, t.sew);
            a = to_signed(a[63:0], s2eew);
            r = (t.kind inside {M_WADD, M_WADD_W}) ? a + b : a - b;
          end
          M_ZEXT2, M_ZEXT4, M_ZEXT8: r = to_unsigned(a[63:0], s2eew);
          M_SEXT2, M_SEXT4, M_SEXT8: r = to_signed(a[63:0], s2eew);
          M_ADC: r = to_unsigned(a[63:0], t.sew) + to_unsigned(op1, t.sew) + wide_t'(m);
          M_SBC: r = to_unsigned(a[63:0], t.sew) - to_unsigned(op1, t.sew) - wide_t'(m);
          M_AND: r = wide_t'(a[63:0] & op1);
          M_OR: r = wide_t'(a[63:0] | op1);
          M_XOR: r = wide_t'(a[63:0] ^ op1);
          M_SLL: r = to_unsigned(a[63:0], t.sew) <<< (op1 & 64'(t.sew - 1));
          M_SRL: r = to_unsigned(a[63:0], t.sew) >>> (op1 & 64'(t.sew - 1));
          M_SRA: r = to_signed(a[63:0], t.sew) >>> (op1 & 64'(t.sew - 1));
          M_NSRL: r = to_unsigned(a[63:0], 2 * t.sew) >>> (op1 & 64'(2 * t.sew - 1));
          M_NSRA: r = to_signed(a[63:0], 2 * t.sew) >>> (op1 & 64'(2 * t.sew - 1));
          M_MINU:
          r = (to_unsigned(a[63:0], t.sew) < to_unsigned(op1, t.sew)) ?
              to_unsigned(a[63:0], t.sew) : to_unsigned(op1, t.sew);
          M_MAXU:
          r = (to_unsigned(a[63:0], t.sew) > to_unsigned(op1, t.sew)) ?
              to_unsigned(a[63:0], t.sew) : to_unsigned(op1, t.sew);
          M_MIN:
          r = (to_signed(a[63:0], t.sew) < to_signed(op1, t.sew)) ? to_signed(a[63:0], t.sew) :
              to_signed(op1, t.sew);
          M_MAX:
          r = (to_signed(a[63:0], t.sew) > to_signed(op1, t.sew)) ? to_signed(a[63:0], t.sew) :
              to_signed(op1, t.sew);
          M_MERGE: r = m ? wide_t'(op1) : a;
          M_MV: r = wide_t'(op1);
          M_MVNR: r = a;
          M_SADDU: begin
            r = to_unsigned(a[63:0], t.sew) + to_unsigned(op1, t.sew);
            if (r > wide_t'(mask_of(t.sew))) begin
              r = wide_t'(mask_of(t.sew));
              if (active) vxsat = 1;
            end
          end
          M_SSUBU: begin
            r = to_unsigned(a[63:0], t.sew) - to_unsigned(op1, t.sew);
            if (r < 0) begin
              r = 0;
              if (active) vxsat = 1;
            end
          end
          M_SADD, M_SSUB: begin
            r = (t.kind == M_SADD) ? to_signed(a[63:0], t.sew) + to_signed(op1, t.sew) :
                to_signed(a[63:0], t.sew) - to_signed(op1, t.sew);
            if (r > (wide_t'(1) <<< (t.sew - 1)) - 1) begin
              r = (wide_t'(1) <<< (t.sew - 1)) - 1;
              if (active) vxsat = 1;
            end else if (r < -(wide_t'(1) <<< (t.sew - 1))) begin
              r = -(wide_t'(1) <<< (t.sew - 1));
              if (active) vxsat = 1;
            end
          end
          M_AADDU: r = roundoff(to_unsigned(a[63:0], t.sew) + to_unsigned(op1, t.sew), 1, t.vxrm);
          M_AADD: r = roundoff(to_signed(a[63:0], t.sew) + to_signed(op1, t.sew), 1, t.vxrm);
          M_ASUBU: r = roundoff(to_unsigned(a[63:0], t.sew) - to_unsigned(op1, t.sew), 1, t.vxrm);
          M_ASUB: r = roundoff(to_signed(a[63:0], t.sew) - to_signed(op1, t.sew), 1, t.vxrm);
          M_SSRL: r = roundoff(to_unsigned(a[63:0], t.sew), int'(op1 & 64'(t.sew - 1)), t.vxrm);
          M_SSRA: r = roundoff(to_signed(a[63:0], t.sew), int'(op1 & 64'(t.sew - 1)), t.vxrm);
          M_NCLIPU: begin
            r = roundoff(to_unsigned(a[63:0], 2 * t.sew), int'(op1 & 64'(2 * t.sew - 1)), t.vxrm);
            if (r > wide_t'(mask_of(t.sew))) begin
              r = wide_t'(mask_of(t.sew));
              if (active) vxsat = 1;
            end
          end
          default: begin
            r = roundoff(to_signed(a[63:0], 2 * t.sew), int'(op1 & 64'(2 * t.sew - 1)), t.vxrm);
            if (r > (wide_t'(1) <<< (t.sew - 1)) - 1) begin
              r = (wide_t'(1) <<< (t.sew - 1)) - 1;
              if (active) vxsat = 1;
            end else if (r < -(wide_t'(1) <<< (t.sew - 1))) begin
              r = -(wide_t'(1) <<< (t.sew - 1));
              if (active) vxsat = 1;
            end
          end
        endcase

        if (written) put(t.vd, e, deew, r[63:0]);
      end

      // POISON
      // A written word takes the poison of every source word at its element
      // positions and of the mask response of its step. A word written only
      // in part keeps its own poison as well.
      if (!is_mask_dst(t.kind)) begin
        for (int w = t.vd * VLENB / LANE_BYTES; w < VRF_WORDS; w++) begin
          bit p = 0;
          bit any = 0;
          bit all = 1;
          int first_pos = (w * LANE_BYTES - t.vd * VLENB) * 8 / deew;
          if (first_pos >= evl) break;
          for (int pos = first_pos; pos < first_pos + LANE_W / deew; pos++) begin
            bit act = (pos >= t.vstart) && (pos < evl);
            if (act && mask_enables(t))
              act = src[pos/8][pos%8] || mask_poison((pos / step_elems) * step_elems);
            any |= act;
            all &= act;
            if (vs2_is_read(t)) p |= src_poison[word_of_elem(t.vs2, pos, s2eew)];
            if (vs1_is_vector(t)) p |= src_poison[word_of_elem(t.vs1, pos, t.sew)];
            if (reads_v0(t)) p |= mask_poison((pos / step_elems) * step_elems);
          end
          if (any) poison[w] = p | (src_poison[w] & !all);
        end
      end

      if (is_mask_dst(t.kind) && t.vstart < t.vl) begin
        for (int k = t.vstart / step_elems; k <= (t.vl - 1) / step_elems; k++) begin
          bit p = 0;
          int w = (t.vd * VLEN + k * step_elems) / LANE_W;
          for (int l = 0; l < LANES; l++) begin
            p |= src_poison[(t.vs2*VLENB+k*DLEN_B)/LANE_BYTES+l];
            if (vs1_is_vector(t)) p |= src_poison[(t.vs1*VLENB+k*DLEN_B)/LANE_BYTES+l];
          end
          if (reads_v0(t)) p |= mask_poison(k * step_elems);
          poison[w] |= p;
        end
      end
    endfunction
  endclass

endpackage
