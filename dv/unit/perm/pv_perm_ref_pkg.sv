// Reference behaviour of the permute instructions, written from the RISC-V V specification.
package pv_perm_ref_pkg;
  import pv_pkg::*;

  localparam int VLENB = VLEN / 8;
  localparam int VRF_BYTES = 32 * VLENB;

  typedef enum int {
    R_SLIDEUP,
    R_SLIDEDN,
    R_SLIDE1UP,
    R_SLIDE1DN,
    R_FSLIDE1UP,
    R_FSLIDE1DN,
    R_GATHER_VV,
    R_GATHER_VX,
    R_GATHER_EI16,
    R_COMPRESS,
    R_RED,
    R_WRED,
    R_CPOP,
    R_FIRST,
    R_MSBF,
    R_MSIF,
    R_MSOF,
    R_IOTA,
    R_ID,
    R_MV_XS,
    R_MV_SX,
    R_FMV_FS,
    R_FMV_SF,
    R_COUNT
  } ref_op_e;

  typedef struct {
    ref_op_e     op;
    int          sew;     // bits
    int          lmul;    // log2
    int          vl;
    int          vstart;
    bit          vm;
    int          vd;
    int          vs1;
    int          vs2;
    int          fn;      // reduction function, funct6 low bits
    bit          imm;     // .vi form
    logic [63:0] scalar;  // rs1 or immediate
  } insn_t;

  typedef logic [7:0] vrf_t[VRF_BYTES];

  function automatic int vlmax_of(insn_t t);
    return (t.lmul >= 0) ? (VLEN / t.sew) << t.lmul : (VLEN / t.sew) >> -t.lmul;
  endfunction

  function automatic logic [63:0] get(const ref vrf_t v, input int reg_num, int i, int width);
    logic [63:0] value = '0;
    for (int b = 0; b < width / 8; b++) value[8*b+:8] = v[reg_num*VLENB+i*width/8+b];
    return value;
  endfunction

  function automatic void put(ref vrf_t v, input int reg_num, int i, int width, logic [63:0] value);
    for (int b = 0; b < width / 8; b++) v[reg_num*VLENB+i*width/8+b] = value[8*b+:8];
  endfunction

  function automatic bit bit_of(const ref vrf_t v, input int reg_num, int i);
    return v[reg_num*VLENB+i/8][i%8];
  endfunction

  function automatic void put_bit(ref vrf_t v, input int reg_num, int i, bit value);
    v[reg_num*VLENB+i/8][i%8] = value;
  endfunction

  function automatic logic [63:0] trunc(logic [63:0] value, int width);
    return (width == 64) ? value : value & ((64'(1) << width) - 1);
  endfunction

  function automatic logic [63:0] sext(logic [63:0] value, int width);
    return (width == 64) ? value : 64'($signed(value << (64 - width)) >>> (64 - width));
  endfunction

  // FP32 scalars that are not NaN-boxed read as the canonical NaN
  function automatic logic [63:0] fp_scalar(logic [63:0] value, int width);
    if (width == 32 && value[63:32] != '1) return 64'h7fc0_0000;
    return value;
  endfunction

  // Executes one instruction on v and returns the scalar result, if any
  function automatic logic [63:0] execute(ref vrf_t v, input insn_t t);
    vrf_t src;
    int w;
    int vlmax;
    logic [63:0] result;
    src    = v;
    w      = t.sew;
    vlmax  = vlmax_of(t);
    result = '0;
    case (t.op)
      R_SLIDEUP, R_SLIDEDN, R_SLIDE1UP, R_SLIDE1DN, R_FSLIDE1UP, R_FSLIDE1DN: begin
        bit up = t.op inside {R_SLIDEUP, R_SLIDE1UP, R_FSLIDE1UP};
        bit one = !(t.op inside {R_SLIDEUP, R_SLIDEDN});
        logic [63:0] offset = one ? 64'd1 : t.scalar;
        logic [63:0] value = t.op inside {R_FSLIDE1UP, R_FSLIDE1DN} ? fp_scalar(
            t.scalar, w
        ) : t.scalar;
        for (int i = t.vstart; i < t.vl; i++) begin
          if (!t.vm && !bit_of(src, 0, i)) continue;
          if (up) begin
            if (one && i == 0) put(v, t.vd, 0, w, trunc(value, w));
            else if (64'(i) >= offset) put(v, t.vd, i, w, get(src, t.vs2, i - int'(offset), w));
          end else begin
            if (one && i == t.vl - 1) put(v, t.vd, i, w, trunc(value, w));
            else if (offset < 64'(vlmax) && 64'(i) + offset < 64'(vlmax))
              put(v, t.vd, i, w, get(src, t.vs2, i + int'(offset), w));
            else put(v, t.vd, i, w, '0);
          end
        end
      end
      R_GATHER_VV, R_GATHER_VX, R_GATHER_EI16: begin
        for (int i = t.vstart; i < t.vl; i++) begin
          logic [63:0] index;
          if (!t.vm && !bit_of(src, 0, i)) continue;
          if (t.op == R_GATHER_VV) index = get(src, t.vs1, i, w);
          else if (t.op == R_GATHER_EI16) index = get(src, t.vs1, i, 16);
          else index = t.scalar;
          put(v, t.vd, i, w, (index < 64'(vlmax)) ? get(src, t.vs2, int'(index), w) : '0);
        end
      end
      R_COMPRESS: begin
        int next = 0;
        for (int i = 0; i < t.vl; i++) begin
          if (bit_of(src, t.vs1, i)) put(v, t.vd, next++, w, get(src, t.vs2, i, w));
        end
      end
      R_RED, R_WRED: begin
        int aw = (t.op == R_WRED) ? 2 * w : w;
        logic [63:0] acc;
        if (t.vl == 0) return '0;
        acc = get(src, t.vs1, 0, aw);
        for (int i = 0; i < t.vl; i++) begin
          logic [63:0] e;
          if (!t.vm && !bit_of(src, 0, i)) continue;
          e = get(src, t.vs2, i, w);
          if (t.op == R_WRED) begin
            acc = trunc(acc + (t.fn[0] ? sext(e, w) : e), aw);
          end else begin
            case (t.fn)
              0: acc = acc + e;
              1: acc = acc & e;
              2: acc = acc | e;
              3: acc = acc ^ e;
              4: acc = (e < acc) ? e : acc;
              5: acc = ($signed(sext(e, w)) < $signed(sext(acc, w))) ? e : acc;
              6: acc = (e > acc) ? e : acc;
              default: acc = ($signed(sext(e, w)) > $signed(sext(acc, w))) ? e : acc;
            endcase
            acc = trunc(acc, w);
          end
        end
        put(v, t.vd, 0, aw, acc);
      end
      R_CPOP, R_FIRST: begin
        int count = 0;
        int first = -1;
        for (int i = 0; i < t.vl; i++) begin
          if (!t.vm && !bit_of(src, 0, i)) continue;
          if (bit_of(src, t.vs2, i)) begin
            if (first < 0) first = i;
            count++;
          end
        end
        result = (t.op == R_CPOP) ? 64'(count) : 64'(longint'(first));
      end
      R_MSBF, R_MSIF, R_MSOF: begin
        bit found = 0;
        for (int i = 0; i < t.vl; i++) begin
          bit b;
          if (!t.vm && !bit_of(src, 0, i)) continue;
          b = bit_of(src, t.vs2, i);
          case (t.op)
            R_MSBF:  put_bit(v, t.vd, i, !found && !b);
            R_MSIF:  put_bit(v, t.vd, i, !found);
            default: put_bit(v, t.vd, i, !found && b);
          endcase
          found |= b;
        end
      end
      R_IOTA: begin
        int count = 0;
        for (int i = 0; i < t.vl; i++) begin
          if (!t.vm && !bit_of(src, 0, i)) continue;
          put(v, t.vd, i, w, trunc(64'(count), w));
          count += bit_of(src, t.vs2, i);
        end
      end
      R_ID: begin
        for (int i = t.vstart; i < t.vl; i++) begin
          if (t.vm || bit_of(src, 0, i)) put(v, t.vd, i, w, trunc(64'(i), w));
        end
      end
      R_MV_XS: result = sext(get(src, t.vs2, 0, w), w);
      R_FMV_FS:
      result = (w == 32) ? {32'hffff_ffff, get(src, t.vs2, 0, 32) [31:0]} : get(src, t.vs2, 0, w);
      R_MV_SX: if (t.vstart < t.vl) put(v, t.vd, 0, w, trunc(t.scalar, w));
      R_FMV_SF: if (t.vstart < t.vl) put(v, t.vd, 0, w, trunc(fp_scalar(t.scalar, w), w));
      default: ;
    endcase
    return result;
  endfunction

endpackage
