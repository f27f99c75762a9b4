// Reference model of the multiply and divide instructions, element by element.
package pv_mul_ref_pkg;
  import pv_pkg::*;

  localparam int VLENB = VLEN / 8;
  localparam int VRF_BYTES = 32 * VLENB;
  localparam int LANE_BYTES = LANE_W / 8;
  localparam int VRF_WORDS = VRF_BYTES / LANE_BYTES;

  // OPERATIONS
  typedef enum int {
    M_MUL,
    M_MULH,
    M_MULHU,
    M_MULHSU,
    M_MACC,
    M_NMSAC,
    M_MADD,
    M_NMSUB,
    M_WMUL,
    M_WMULU,
    M_WMULSU,
    M_WMACC,
    M_WMACCU,
    M_WMACCSU,
    M_WMACCUS,
    M_SMUL,
    M_DIVU,
    M_DIV,
    M_REMU,
    M_REM,
    M_COUNT
  } ref_op_e;

  typedef enum int {
    FORM_V,
    FORM_X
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
  } insn_t;

  // ENCODING TABLE
  function automatic logic [5:0] funct6_of(ref_op_e op);
    case (op)
      M_MUL:     return 6'b100101;
      M_MULH:    return 6'b100111;
      M_MULHU:   return 6'b100100;
      M_MULHSU:  return 6'b100110;
      M_MACC:    return 6'b101101;
      M_NMSAC:   return 6'b101111;
      M_MADD:    return 6'b101001;
      M_NMSUB:   return 6'b101011;
      M_WMUL:    return 6'b111011;
      M_WMULU:   return 6'b111000;
      M_WMULSU:  return 6'b111010;
      M_WMACC:   return 6'b111101;
      M_WMACCU:  return 6'b111100;
      M_WMACCSU: return 6'b111111;
      M_WMACCUS: return 6'b111110;
      M_SMUL:    return 6'b100111;
      M_DIVU:    return 6'b100000;
      M_DIV:     return 6'b100001;
      M_REMU:    return 6'b100010;
      default:   return 6'b100011;
    endcase
  endfunction

  // vsmul is the only OPI instruction here
  function automatic bit is_opi(ref_op_e op);
    return op == M_SMUL;
  endfunction

  function automatic bit form_ok(ref_op_e op, form_e form);
    return !(op == M_WMACCUS && form == FORM_V);
  endfunction

  function automatic bit is_widen(ref_op_e op);
    return op inside {[M_WMUL : M_WMACCUS]};
  endfunction

  function automatic bit reads_vd(ref_op_e op);
    return op inside {M_MACC, M_NMSAC, M_MADD, M_NMSUB, [M_WMACC : M_WMACCUS]};
  endfunction

  function automatic bit is_divide(ref_op_e op);
    return op inside {[M_DIVU : M_REM]};
  endfunction

  function automatic int dst_eew(insn_t t);
    return is_widen(t.kind) ? 2 * t.sew : t.sew;
  endfunction

  // ARITHMETIC HELPERS
  typedef logic signed [131:0] wide_t;

  function automatic logic [63:0] mask_of(int bits);
    return (bits >= 64) ? '1 : ((64'd1 << bits) - 1);
  endfunction

  function automatic wide_t as_signed(logic [63:0] value, int bits);
    wide_t result;
    result = wide_t'(value & mask_of(bits));
    if (value[bits-1]) result = result - (wide_t'(1) <<< bits);
    return result;
  endfunction

  function automatic wide_t as_unsigned(logic [63:0] value, int bits);
    return wide_t'(value & mask_of(bits));
  endfunction

  // Fixed-point rounding of the low d bits of v under vxrm (V specification,
  // section on the fixed-point rounding mode)
  function automatic wide_t round_shift(wide_t v, int d, int vxrm);
    bit inc;
    bit half;
    bit below;
    bit lsb;
    half  = v[d-1];
    below = (d > 1) && ((v & ((wide_t'(1) <<< (d - 1)) - 1)) != 0);
    lsb   = v[d];
    case (vxrm)
      0: inc = half;
      1: inc = half && (below || lsb);
      2: inc = 0;
      default: inc = !lsb && (half || below);
    endcase
    return (v >>> d) + wide_t'(inc);
  endfunction

  // MODEL STATE
  class mul_ref;
    logic [7:0] mem   [VRF_BYTES];
    bit         poison[VRF_WORDS];
    bit         vxsat;

    function logic [63:0] get(ref logic [7:0] from[VRF_BYTES], input int base, int idx, int eew);
      logic [63:0] value = '0;
      int at = base * VLENB + idx * eew / 8;
      for (int b = 0; b < eew / 8; b++) value[8*b+:8] = from[at+b];
      return value;
    endfunction

    function void put(int base, int idx, int eew, logic [63:0] value);
      int at = base * VLENB + idx * eew / 8;
      for (int b = 0; b < eew / 8; b++) mem[at+b] = value[8*b+:8];
    endfunction

    function int word_of_elem(int base, int idx, int eew);
      return (base * VLENB + idx * eew / 8) / LANE_BYTES;
    endfunction

    function bit mask_poison(ref bit from[VRF_WORDS], input int first_elem);
      bit p = 0;
      for (int w = first_elem / LANE_W; w <= (first_elem + MASK_W - 1) / LANE_W; w++) begin
        if (w < VLEN / LANE_W) p |= from[w];
      end
      return p;
    endfunction

    // Result of one element
    function logic [63:0] element(insn_t t, logic [63:0] x2, logic [63:0] x1, logic [63:0] xd,
                                  ref bit sat);
      int    s = t.sew;
      wide_t r;
      wide_t p;
      sat = 0;
      case (t.kind)
        M_MUL: r = as_unsigned(x2, s) * as_unsigned(x1, s);
        M_MULH: r = (as_signed(x2, s) * as_signed(x1, s)) >>> s;
        M_MULHU: r = (as_unsigned(x2, s) * as_unsigned(x1, s)) >>> s;
        M_MULHSU: r = (as_signed(x2, s) * as_unsigned(x1, s)) >>> s;
        M_MACC: r = as_unsigned(x1, s) * as_unsigned(x2, s) + as_unsigned(xd, s);
        M_NMSAC: r = as_unsigned(xd, s) - as_unsigned(x1, s) * as_unsigned(x2, s);
        M_MADD: r = as_unsigned(x1, s) * as_unsigned(xd, s) + as_unsigned(x2, s);
        M_NMSUB: r = as_unsigned(x2, s) - as_unsigned(x1, s) * as_unsigned(xd, s);
        M_WMUL: r = as_signed(x2, s) * as_signed(x1, s);
        M_WMULU: r = as_unsigned(x2, s) * as_unsigned(x1, s);
        M_WMULSU: r = as_signed(x2, s) * as_unsigned(x1, s);
        M_WMACC: r = as_signed(x1, s) * as_signed(x2, s) + as_unsigned(xd, 2 * s);
        M_WMACCU: r = as_unsigned(x1, s) * as_unsigned(x2, s) + as_unsigned(xd, 2 * s);
        M_WMACCSU: r = as_signed(x1, s) * as_unsigned(x2, s) + as_unsigned(xd, 2 * s);
        M_WMACCUS: r = as_unsigned(x1, s) * as_signed(x2, s) + as_unsigned(xd, 2 * s);
        M_SMUL: begin
          p = as_signed(x2, s) * as_signed(x1, s);
          r = round_shift(p, s - 1, t.vxrm);
          if (r > (wide_t'(1) <<< (s - 1)) - 1) begin
            r   = (wide_t'(1) <<< (s - 1)) - 1;
            sat = 1;
          end else if (r < -(wide_t'(1) <<< (s - 1))) begin
            r   = -(wide_t'(1) <<< (s - 1));
            sat = 1;
          end
        end
        M_DIVU:
        r = (as_unsigned(x1, s) == 0) ? wide_t'(-1) : as_unsigned(x2, s) / as_unsigned(x1, s);
        M_REMU:
        r = (as_unsigned(x1, s) == 0) ? as_unsigned(x2, s) :
            as_unsigned(x2, s) % as_unsigned(x1, s);
        M_DIV: r = (as_signed(x1, s) == 0) ? wide_t'(-1) : as_signed(x2, s) / as_signed(x1, s);
        default:
        r = (as_signed(x1, s) == 0) ? as_signed(x2, s) : as_signed(x2, s) % as_signed(x1, s);
      endcase
      return r[63:0];
    endfunction

    // Run one instruction; a copy of the old state supplies the operands.
    function void run(insn_t t);
      logic [7:0] src[VRF_BYTES];
      bit src_poison[VRF_WORDS];
      int deew;
      int step_elems;
      logic [63:0] x1;
      logic [63:0] x2;
      logic [63:0] xd;
      bit sat;

      src        = mem;
      src_poison = poison;
      vxsat      = 0;
      deew       = dst_eew(t);
      step_elems = DLEN / deew;

      for (int e = t.vstart; e < t.vl; e++) begin
        bit active = !(!t.vm && !src[e/8][e%8]);
        bit written = active || (!t.vm && mask_poison(src_poison, (e / step_elems) * step_elems));
        x2 = get(src, t.vs2, e, t.sew);
        x1 = (t.form == FORM_V) ? get(src, t.vs1, e, t.sew) : t.rs1;
        xd = get(src, t.vd, e, deew);
        if (written) begin
          put(t.vd, e, deew, element(t, x2, x1, xd, sat));
          if (sat && active) vxsat = 1;
        end
      end

      // POISON
      // A written word takes the poison of every source word at its element
      // positions and of the mask response of its step. A word written only
      // in part keeps its own poison as well.
      for (int w = t.vd * VLENB / LANE_BYTES; w < VRF_WORDS; w++) begin
        bit p = 0;
        bit any = 0;
        bit all = 1;
        int first_pos = (w * LANE_BYTES - t.vd * VLENB) * 8 / deew;
        if (first_pos >= t.vl) break;
        for (int pos = first_pos; pos < first_pos + LANE_W / deew; pos++) begin
          bit act = (pos >= t.vstart) && (pos < t.vl);
          if (act && !t.vm)
            act = src[pos/8][pos%8] || mask_poison(src_poison, (pos / step_elems) * step_elems);
          any |= act;
          all &= act;
          p |= src_poison[word_of_elem(t.vs2, pos, t.sew)];
          if (t.form == FORM_V) p |= src_poison[word_of_elem(t.vs1, pos, t.sew)];
          if (reads_vd(t.kind)) p |= src_poison[w];
          if (!t.vm) p |= mask_poison(src_poison, (pos / step_elems) * step_elems);
        end
        if (any) poison[w] = p | (src_poison[w] & !all);
      end
    endfunction
  endclass

endpackage
