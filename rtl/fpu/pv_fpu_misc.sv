// Sign injection, min and max, classify, merge and compares of one 64-bit lane word.
module pv_fpu_misc
  import pv_pkg::*;
  import pv_fpu_pkg::*;
(
    input  logic            clk_i,
    input  misc_op_e        fop_i,
    input  logic            fp64_i,
    input  logic     [63:0] x_i,       // vs2
    input  logic     [63:0] y_i,       // vs1 or the scalar
    input  logic     [ 1:0] mask_i,    // v0 bit per element, selects for a merge
    input  logic     [ 1:0] en_i,
    output logic     [63:0] result_o,
    output logic     [ 1:0] cmp_o,
    output logic     [ 4:0] flags_o
);

  typedef struct packed {
    logic [63:0] result;
    logic        cmp;
    logic        invalid;
  } element_t;

  // One element, FP64 in the whole word or FP32 in the low half
  function automatic element_t element(input misc_op_e fop, input logic dbl,
                                       input logic [63:0] first, input logic [63:0] second,
                                       input logic mask);
    /* verilator lint_off UNUSEDSIGNAL */  // class bits only
    fpd_t            ad;
    fpd_t            bd;
    fps_t            as;
    fps_t            bs;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            a_nan;
    logic            b_nan;
    logic            a_snan;
    logic            b_snan;
    logic            a_zero;
    logic            b_zero;
    logic            a_inf;
    logic            a_normal;
    logic     [63:0] a_key;
    logic     [63:0] b_key;
    logic            less;
    logic            equal;
    logic            sign;
    logic            want_negative;
    logic     [63:0] canonical;
    logic     [ 9:0] cls;
    element_t        out;

    ad = unpack_d(first);
    bd = unpack_d(second);
    as = unpack_s(first[31:0]);
    bs = unpack_s(second[31:0]);
    a_nan = dbl ? ad.nan : as.nan;
    b_nan = dbl ? bd.nan : bs.nan;
    a_snan = dbl ? ad.snan : as.snan;
    b_snan = dbl ? bd.snan : bs.snan;
    a_zero = dbl ? ad.zero : as.zero;
    b_zero = dbl ? bd.zero : bs.zero;
    a_inf = dbl ? ad.infinite : as.infinite;
    a_normal = dbl ? ad.sig[52] : as.sig[23];
    canonical = dbl ? QNAN_D : {32'd0, QNAN_S};

    // Sign and magnitude keys order both formats alike
    a_key = dbl ? first : {first[31:0], 32'd0};
    b_key = dbl ? second : {second[31:0], 32'd0};
    equal = (a_key == b_key) || (a_zero && b_zero);
    if (a_zero && b_zero) less = 1'b0;
    else if (a_key[63] != b_key[63]) less = a_key[63];
    else if (a_key[63]) less = a_key[62:0] > b_key[62:0];
    else less = a_key[62:0] < b_key[62:0];

    cls = '0;
    cls[0] = a_key[63] && a_inf;
    cls[1] = a_key[63] && a_normal && !a_inf && !a_nan;
    cls[2] = a_key[63] && !a_normal && !a_zero;
    cls[3] = a_key[63] && a_zero;
    cls[4] = !a_key[63] && a_zero;
    cls[5] = !a_key[63] && !a_normal && !a_zero;
    cls[6] = !a_key[63] && a_normal && !a_inf && !a_nan;
    cls[7] = !a_key[63] && a_inf;
    cls[8] = a_snan;
    cls[9] = a_nan && !a_snan;

    // Zeros of opposite sign: -0 is the smaller
    want_negative = (fop == FOP_MAX) ? (a_key[63] && b_key[63]) : (a_key[63] || b_key[63]);

    out = '0;
    sign = 1'b0;
    unique case (fop)
      FOP_MIN, FOP_MAX: begin
        out.invalid = a_snan || b_snan;
        if (a_nan && b_nan) out.result = canonical;
        else if (a_nan) out.result = second;
        else if (b_nan) out.result = first;
        else if (a_zero && b_zero) out.result = (a_key[63] == want_negative) ? first : second;
        else out.result = ((fop == FOP_MAX) ? less : !less) ? second : first;
      end
      FOP_SGNJ, FOP_SGNJN, FOP_SGNJX: begin
        sign = b_key[63];
        if (fop == FOP_SGNJN) sign = !b_key[63];
        if (fop == FOP_SGNJX) sign = a_key[63] ^ b_key[63];
        out.result = dbl ? {sign, first[62:0]} : {32'd0, sign, first[30:0]};
      end
      FOP_CLASS: out.result = 64'(cls);
      FOP_MERGE: out.result = mask ? second : first;
      FOP_MOVB:  out.result = second;
      FOP_FEQ: begin
        out.cmp = !a_nan && !b_nan && equal;
        out.invalid = a_snan || b_snan;
      end
      FOP_FNE: begin
        out.cmp = a_nan || b_nan || !equal;
        out.invalid = a_snan || b_snan;
      end
      FOP_FLT: begin
        out.cmp = !a_nan && !b_nan && less;
        out.invalid = a_nan || b_nan;
      end
      FOP_FLE: begin
        out.cmp = !a_nan && !b_nan && (less || equal);
        out.invalid = a_nan || b_nan;
      end
      FOP_FGT: begin
        out.cmp = !a_nan && !b_nan && !less && !equal;
        out.invalid = a_nan || b_nan;
      end
      default: begin
        out.cmp = !a_nan && !b_nan && !less;
        out.invalid = a_nan || b_nan;
      end
    endcase
    return out;
  endfunction

  element_t low;
  element_t high;
  logic [63:0] result;
  logic [1:0] cmp;
  logic [4:0] flags;

  always_comb begin
    low   = element(fop_i, fp64_i, x_i, y_i, mask_i[0]);
    high  = element(fop_i, 1'b0, {32'd0, x_i[63:32]}, {32'd0, y_i[63:32]}, mask_i[1]);
    flags = '0;
    if (fp64_i) begin
      result = low.result;
      cmp = {1'b0, low.cmp};
      flags[FLAG_NV] = en_i[0] && low.invalid;
    end else begin
      result = {high.result[31:0], low.result[31:0]};
      cmp = {high.cmp, low.cmp};
      flags[FLAG_NV] = (en_i[0] && low.invalid) || (en_i[1] && high.invalid);
    end
  end

  // OUTPUT ALIGNED WITH THE FMA
  logic [FMA_LATENCY-1:0][63:0] result_pipe;
  logic [FMA_LATENCY-1:0][ 1:0] cmp_pipe;
  logic [FMA_LATENCY-1:0][ 4:0] flags_pipe;

  always_ff @(posedge clk_i) begin
    result_pipe <= {result_pipe[FMA_LATENCY-2:0], result};
    cmp_pipe    <= {cmp_pipe[FMA_LATENCY-2:0], cmp};
    flags_pipe  <= {flags_pipe[FMA_LATENCY-2:0], flags};
  end

  assign result_o = result_pipe[FMA_LATENCY-1];
  assign cmp_o    = cmp_pipe[FMA_LATENCY-1];
  assign flags_o  = flags_pipe[FMA_LATENCY-1];

endmodule
