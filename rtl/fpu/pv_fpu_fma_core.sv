// Fused multiply-add of one format in four stages, on unpacked operands.
module pv_fpu_fma_core
  import pv_fpu_pkg::*;
#(
    parameter int EXP_W = 11,
    parameter int MAN_W = 52,
    localparam int P = MAN_W + 1,
    localparam int OP_W = 1 + EXP_W + P + 4,
    localparam int FP_W = 1 + EXP_W + MAN_W
) (
    input  logic            clk_i,
    input  logic            rst_i,
    input  logic            valid_i,
    input  logic [     2:0] rm_i,
    input  logic            neg_prod_i,
    input  logic            neg_add_i,
    input  logic            no_add_i,
    input  logic [OP_W-1:0] a_i,         // {sign, exp, sig, zero, inf, nan, snan}
    input  logic [OP_W-1:0] b_i,
    input  logic [OP_W-1:0] c_i,
    output logic            valid_o,
    output logic [FP_W-1:0] result_o,
    output logic [     4:0] flags_o
);

  localparam int W = 3 * P + 5;  // sum window, addend anchored above the product
  localparam int XW = EXP_W + 4;  // signed exponent arithmetic
  localparam int SH_W = $clog2(W + 1) + 1;
  localparam int LZ_W = $clog2(W + 1);
  localparam int PLZ_W = $clog2(P + 1);
  localparam int BIAS = (1 << (EXP_W - 1)) - 1;
  localparam int EXP_ALL = (1 << EXP_W) - 1;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  typedef struct packed {
    logic             sign;
    logic [EXP_W-1:0] exp;
    logic [P-1:0]     sig;
    logic             zero;
    logic infinite;
    logic             nan;
    logic             snan;
  } operand_t;

  // Leading zeros by a tree of pairs, so the depth grows with the log of the
  // width. Ones pad the value up to a power of two, which makes a zero value
  // count exactly its own width.
  localparam int PLZ_N = 1 << $clog2(P);
  localparam int PLZ_CW = $clog2(PLZ_N) + 1;
  localparam int LZ_N = 1 << $clog2(W);
  localparam int LZ_CW = $clog2(LZ_N) + 1;

  function automatic logic [PLZ_W-1:0] lead_zeros_sig(input logic [P-1:0] value);
    logic [PLZ_N-1:0]             node_any;
    logic [PLZ_N-1:0][PLZ_CW-1:0] node_count;
    for (int i = 0; i < PLZ_N; i++) begin
      node_any[i]   = (i < P) ? value[(P-1-i)%P] : 1'b1;
      node_count[i] = node_any[i] ? '0 : PLZ_CW'(1);
    end
    for (int level = 0; level < $clog2(PLZ_N); level++) begin
      for (int j = 0; j < (PLZ_N >> (level + 1)); j++) begin
        logic [PLZ_CW-1:0] low;
        low = node_count[2*j+1];
        if (node_any[2*j]) node_count[j] = node_count[2*j];
        else if (!node_any[2*j+1]) node_count[j] = PLZ_CW'(1) << (level + 1);
        else node_count[j] = low | (PLZ_CW'(1) << level);
        node_any[j] = node_any[2*j] || node_any[2*j+1];
      end
    end
    return PLZ_W'(node_count[0]);
  endfunction

  function automatic logic [LZ_W-1:0] lead_zeros_sum(input logic [W-1:0] value);
    logic [LZ_N-1:0]            node_any;
    logic [LZ_N-1:0][LZ_CW-1:0] node_count;
    for (int i = 0; i < LZ_N; i++) begin
      node_any[i]   = (i < W) ? value[(W-1-i)%W] : 1'b1;
      node_count[i] = node_any[i] ? '0 : LZ_CW'(1);
    end
    for (int level = 0; level < $clog2(LZ_N); level++) begin
      for (int j = 0; j < (LZ_N >> (level + 1)); j++) begin
        logic [LZ_CW-1:0] low;
        low = node_count[2*j+1];
        if (node_any[2*j]) node_count[j] = node_count[2*j];
        else if (!node_any[2*j+1]) node_count[j] = LZ_CW'(1) << (level + 1);
        else node_count[j] = low | (LZ_CW'(1) << level);
        node_any[j] = node_any[2*j] || node_any[2*j+1];
      end
    end
    return LZ_W'(node_count[0]);
  endfunction

  function automatic logic round_up(input logic [2:0] rm, input logic sign, input logic lsb,
                                    input logic guard, input logic sticky);
    unique case (rm)
      RM_RNE:  return guard && (sticky || lsb);
      RM_RDN:  return sign && (guard || sticky);
      RM_RUP:  return !sign && (guard || sticky);
      RM_RMM:  return guard;
      default: return 1'b0;
    endcase
  endfunction

  // STAGE 1 SPECIAL CASES AND EXPONENTS
  operand_t a;
  operand_t b;
  operand_t c;
  logic sign_prod;
  logic sign_add;
  logic nan_any;
  logic invalid;
  logic prod_zero;
  logic add_zero;
  logic special;
  logic [FP_W-1:0] special_result;
  logic [PLZ_W-1:0] a_shift;
  logic [PLZ_W-1:0] b_shift;
  logic signed [XW-1:0] prod_exp;
  logic signed [XW-1:0] add_exp;
  logic signed [XW-1:0] align;
  logic clamp;

  assign a = operand_t'(a_i);
  assign b = operand_t'(b_i);
  assign c = operand_t'(c_i);

  always_comb begin
    sign_prod = a.sign ^ b.sign ^ neg_prod_i;
    sign_add = no_add_i ? sign_prod : (c.sign ^ neg_add_i);
    add_zero = no_add_i || c.zero;
    prod_zero = a.zero || b.zero;
    nan_any = a.nan || b.nan || (!no_add_i && c.nan);
    invalid = a.snan || b.snan || (!no_add_i && c.snan) ||
        (a.infinite && b.zero) || (a.zero && b.infinite) ||
        (!nan_any && (a.infinite || b.infinite) && !no_add_i && c.infinite && (sign_prod != sign_add));

    special = 1'b1;
    if (nan_any || invalid) special_result = {1'b0, EXP_MAX, 1'b1, {(MAN_W - 1) {1'b0}}};
    else if (a.infinite || b.infinite) special_result = {sign_prod, EXP_MAX, {MAN_W{1'b0}}};
    else if (!no_add_i && c.infinite) special_result = {sign_add, EXP_MAX, {MAN_W{1'b0}}};
    else if (prod_zero && add_zero) begin
      // Opposite zeros sum to +0, or to -0 when rounding down
      special_result = '0;
      special_result[FP_W-1] = (sign_prod == sign_add) ? sign_prod : (rm_i == RM_RDN);
    end else begin
      special = 1'b0;
      special_result = '0;
    end

    a_shift = lead_zeros_sig(a.sig);
    b_shift = lead_zeros_sig(b.sig);
    prod_exp = XW'(signed'({1'b0, a.exp})) - XW'(a_shift) + XW'(signed'({1'b0, b.exp})) -
        XW'(b_shift) - XW'(BIAS);
    add_exp = XW'(signed'({1'b0, c.exp}));
    align = XW'(P + 3) + prod_exp - add_exp;

    // A product far below the addend only counts as a sticky bit. A zero
    // product leaves the addend alone at the top of the window.
    clamp = prod_zero || (!add_zero && align < 0);
  end

  // STAGE 1 REGISTERS
  logic                   s1_valid;
  logic        [     2:0] s1_rm;
  logic                   s1_special;
  logic        [FP_W-1:0] s1_special_result;
  logic                   s1_invalid;
  logic        [   P-1:0] s1_a_sig;
  logic        [   P-1:0] s1_b_sig;
  logic        [   P-1:0] s1_c_sig;
  logic                   s1_sign_prod;
  logic                   s1_sign_add;
  logic signed [  XW-1:0] s1_prod_exp;
  logic signed [  XW-1:0] s1_add_exp;
  logic signed [  XW-1:0] s1_align;
  logic                   s1_clamp;
  logic                   s1_prod_zero;

  always_ff @(posedge clk_i) begin
    if (rst_i) s1_valid <= 1'b0;
    else s1_valid <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    s1_rm             <= rm_i;
    s1_special        <= special;
    s1_special_result <= special_result;
    s1_invalid        <= invalid;
    s1_a_sig          <= a.sig << a_shift;
    s1_b_sig          <= b.sig << b_shift;
    s1_c_sig          <= add_zero ? '0 : c.sig;
    s1_sign_prod      <= sign_prod;
    s1_sign_add       <= sign_add;
    s1_prod_exp       <= prod_exp;
    s1_add_exp        <= add_exp;
    s1_align          <= align;
    s1_clamp          <= clamp;
    s1_prod_zero      <= prod_zero;
  end

  // STAGE 2 MULTIPLY AND ALIGN
  logic        [  2*P-1:0] product;
  logic        [    W-1:0] prod_window;
  logic        [W+P+2-1:0] add_wide;
  logic        [    W-1:0] add_window;
  logic                    add_sticky;
  logic        [ SH_W-1:0] align_amount;
  logic signed [   XW-1:0] exp_base;

  always_comb begin
    product = s1_a_sig * s1_b_sig;
    if (s1_prod_zero) prod_window = '0;
    else if (s1_clamp) prod_window = W'(1);
    else prod_window = W'(product) << 2;

    if (s1_clamp || s1_align < 0) align_amount = '0;
    else if (s1_align > XW'(W)) align_amount = SH_W'(W);
    else align_amount = SH_W'(s1_align);

    // The addend starts with its top bit at W-2 and shifts right. Bits that
    // fall below the window are kept as one sticky bit.
    add_wide   = {1'b0, s1_c_sig, {(W + 1) {1'b0}}} >> align_amount;
    add_window = add_wide[W+P+1:P+2];
    add_sticky = |add_wide[P+1:0];

    exp_base   = s1_clamp ? s1_add_exp - XW'(3 * P + 3) : s1_prod_exp - XW'(2 * P);
  end

  // STAGE 2 REGISTERS
  logic                   s2_valid;
  logic        [     2:0] s2_rm;
  logic                   s2_special;
  logic        [FP_W-1:0] s2_special_result;
  logic                   s2_invalid;
  logic        [   W-1:0] s2_prod;
  logic        [   W-1:0] s2_add;
  logic                   s2_sign_prod;
  logic                   s2_sign_add;
  logic signed [  XW-1:0] s2_exp_base;

  always_ff @(posedge clk_i) begin
    if (rst_i) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk_i) begin
    s2_rm             <= s1_rm;
    s2_special        <= s1_special;
    s2_special_result <= s1_special_result;
    s2_invalid        <= s1_invalid;
    s2_prod           <= prod_window;
    s2_add            <= add_window | W'(add_sticky);
    s2_sign_prod      <= s1_sign_prod;
    s2_sign_add       <= s1_sign_add;
    s2_exp_base       <= exp_base;
  end

  // STAGE 3 ADD
  // Both differences are formed at once so that no negation follows the add.
  logic            eff_sub;
  logic [   W-1:0] sum;
  logic [     W:0] diff_pc;
  logic [   W-1:0] diff_cp;
  logic            sum_sign;
  logic            sum_zero;
  logic [LZ_W-1:0] sum_lz;

  always_comb begin
    eff_sub = s2_sign_prod != s2_sign_add;
    diff_pc = {1'b0, s2_prod} - {1'b0, s2_add};
    diff_cp = s2_add - s2_prod;
    if (!eff_sub) begin
      sum      = s2_prod + s2_add;
      sum_sign = s2_sign_prod;
    end else if (diff_pc[W]) begin
      sum      = diff_cp;
      sum_sign = s2_sign_add;
    end else begin
      sum      = diff_pc[W-1:0];
      sum_sign = s2_sign_prod;
    end
    sum_zero = (sum == '0);
    sum_lz   = lead_zeros_sum(sum);
  end

  // STAGE 3 REGISTERS
  logic                   s3_valid;
  logic        [     2:0] s3_rm;
  logic                   s3_special;
  logic        [FP_W-1:0] s3_special_result;
  logic                   s3_invalid;
  logic        [   W-1:0] s3_sum;
  logic                   s3_sign;
  logic                   s3_zero;
  logic        [LZ_W-1:0] s3_lz;
  logic signed [  XW-1:0] s3_exp_base;
  logic signed [  XW-1:0] s3_limit;
  logic                   s3_right;
  logic        [SH_W-1:0] s3_right_amount;

  // The normalizing shift stops at the minimum exponent. The largest left
  // shift that keeps the result normal and the right shift of a result below
  // it depend on the exponent alone, so they are formed here beside the add.
  logic signed [  XW-1:0] limit;

  assign limit = s2_exp_base + XW'(W - 2);

  always_ff @(posedge clk_i) begin
    if (rst_i) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk_i) begin
    s3_rm             <= s2_rm;
    s3_special        <= s2_special;
    s3_special_result <= s2_special_result;
    s3_invalid        <= s2_invalid;
    s3_sum            <= sum;
    s3_sign           <= sum_sign;
    s3_zero           <= sum_zero;
    s3_lz             <= sum_lz;
    s3_exp_base       <= s2_exp_base;
    s3_limit          <= limit;
    s3_right          <= limit < 0;
    s3_right_amount   <= (-limit > XW'(W)) ? SH_W'(W) : SH_W'(-limit);
  end

  // STAGE 4 NORMALIZE AND ROUND
  // The top bit of the window is placed at the exponent of the result, or at
  // the minimum exponent for a subnormal result.
  logic normal;
  logic signed [XW-1:0] exp_unbounded;
  logic [SH_W-1:0] left_amount;
  logic [W-1:0] norm;
  logic [2*W-1:0] right_wide;
  logic right_sticky;
  logic [P-1:0] mant;
  logic guard;
  logic sticky;
  logic inexact;
  logic increment;
  logic [EXP_W+MAN_W-1:0] rounded;
  logic [EXP_W-1:0] exp_field;
  logic overflow;
  logic tiny;
  logic tiny_increment;
  logic [FP_W-1:0] result;
  logic [4:0] flags;

  always_comb begin
    normal = signed'(XW'(s3_lz)) <= s3_limit;
    exp_unbounded = s3_exp_base + XW'(W - 1) - XW'(s3_lz);
    left_amount = normal ? SH_W'(s3_lz) : SH_W'(s3_limit);

    right_wide = {s3_sum, {W{1'b0}}} >> s3_right_amount;
    right_sticky = 1'b0;
    if (!s3_right) begin
      norm = s3_sum << left_amount;
    end else begin
      norm = right_wide[2*W-1:W];
      right_sticky = |right_wide[W-1:0];
    end

    mant = norm[W-1:W-P];
    guard = norm[W-P-1];
    sticky = |norm[W-P-2:0] || right_sticky;
    inexact = guard || sticky;
    increment = round_up(s3_rm, s3_sign, mant[0], guard, sticky);

    exp_field = mant[P-1] ? (normal ? EXP_W'(exp_unbounded) : EXP_W'(1)) : '0;
    rounded = {exp_field, mant[MAN_W-1:0]} + (EXP_W + MAN_W)'(increment);
    overflow = (exp_unbounded >= XW'(EXP_ALL)) || (rounded[EXP_W+MAN_W-1:MAN_W] == EXP_MAX);

    // Tininess after rounding: a result one binade below the minimum that
    // rounds up into it at full precision is not tiny.
    tiny_increment =
        round_up(s3_rm, s3_sign, norm[W-P-1], norm[W-P-2], |norm[W-P-3:0] || right_sticky);
    tiny = (exp_unbounded < 0) ||
        ((exp_unbounded == 0) && !((norm[W-2:W-P-1] == '1) && tiny_increment));

    flags = '0;
    if (s3_special) begin
      result = s3_special_result;
      flags[FLAG_NV] = s3_invalid;
    end else if (s3_zero) begin
      result = '0;
      result[FP_W-1] = (s3_rm == RM_RDN);
    end else if (overflow) begin
      flags[FLAG_OF] = 1'b1;
      flags[FLAG_NX] = 1'b1;
      if (s3_rm == RM_RTZ || (s3_rm == RM_RDN && !s3_sign) || (s3_rm == RM_RUP && s3_sign))
        result = {s3_sign, EXP_MAX - 1'b1, {MAN_W{1'b1}}};
      else result = {s3_sign, EXP_MAX, {MAN_W{1'b0}}};
    end else begin
      result = {s3_sign, rounded[EXP_W+MAN_W-1:0]};
      flags[FLAG_NX] = inexact;
      flags[FLAG_UF] = inexact && tiny;
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    if (rst_i) valid_o <= 1'b0;
    else valid_o <= s3_valid;
  end

  always_ff @(posedge clk_i) begin
    result_o <= result;
    flags_o  <= s3_valid ? flags : '0;
  end

endmodule
