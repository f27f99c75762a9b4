// One conversion position: integer and floating-point formats in three stages.
module pv_fpu_cvt_unit #(
    parameter bit WIDE = 1'b1  // 64-bit formats present
) (
    input  logic        clk_i,
    input  logic [63:0] src_i,
    input  logic        src_float_i,
    input  logic        src_signed_i,
    input  logic [ 1:0] src_sew_i,
    input  logic        dst_float_i,
    input  logic        dst_signed_i,
    input  logic [ 1:0] dst_sew_i,
    input  logic [ 2:0] rm_i,          // resolved, RTZ already applied
    input  logic        odd_i,         // round to odd
    output logic [63:0] result_o,
    output logic [ 4:0] flags_o
);

  localparam logic [1:0] SEW16 = 2'd1;
  localparam logic [1:0] SEW32 = 2'd2;
  localparam logic [1:0] SEW64 = 2'd3;

  localparam logic [2:0] RNE = 3'd0;
  localparam logic [2:0] RTZ = 3'd1;
  localparam logic [2:0] RDN = 3'd2;
  localparam logic [2:0] RUP = 3'd3;
  localparam logic [2:0] RMM = 3'd4;

  localparam int EXP_W = 13;  // signed exponents of every path

  function automatic logic round_up(input logic [2:0] rm, input logic sign, input logic lsb,
                                    input logic guard, input logic sticky);
    case (rm)
      RNE: return guard && (sticky || lsb);
      RTZ: return 1'b0;
      RDN: return sign && (guard || sticky);
      RUP: return !sign && (guard || sticky);
      RMM: return guard;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [6:0] leading_zeros(input logic [63:0] value);
    logic [6:0] count;
    count = 7'd64;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) count = 7'(63 - i);
    end
    return count;
  endfunction

  // STAGE 1: UNPACK
  logic src_fp64, dst_fp64;
  logic float_sign;
  logic [10:0] exp_field;
  logic [51:0] frac_field;
  logic hidden;
  logic [10:0] eff_exp;  // exponent field, one for subnormals
  logic [10:0] src_bias;
  logic [63:0] float_sig;
  logic exp_max, frac_zero, quiet_bit;

  assign src_fp64 = WIDE && (src_sew_i == SEW64);
  assign dst_fp64 = WIDE && (dst_sew_i == SEW64);

  always_comb begin
    if (src_fp64) begin
      float_sign = src_i[63];
      exp_field  = src_i[62:52];
      frac_field = src_i[51:0];
      exp_max    = &src_i[62:52];
    end else begin
      float_sign = src_i[31];
      exp_field  = {3'b000, src_i[30:23]};
      frac_field = {src_i[22:0], 29'd0};
      exp_max    = &src_i[30:23];
    end
    hidden = (exp_field != '0);
    frac_zero = (frac_field == '0);
    quiet_bit = frac_field[51];
    float_sig = {hidden, frac_field, 11'd0};
    eff_exp = hidden ? exp_field : 11'd1;
    src_bias = src_fp64 ? 11'd1023 : 11'd127;
  end

  // Integer source, sign-extended to 64 bits
  logic [63:0] int_value, int_mag;
  logic int_neg;

  always_comb begin
    case (src_sew_i)
      SEW16:   int_value = {{48{src_signed_i && src_i[15]}}, src_i[15:0]};
      SEW32:   int_value = {{32{src_signed_i && src_i[31]}}, src_i[31:0]};
      default: int_value = WIDE ? src_i : {{32{src_signed_i && src_i[31]}}, src_i[31:0]};
    endcase
    int_neg = src_signed_i && int_value[63];
    int_mag = int_neg ? -int_value : int_value;
  end

  // Paths and shift amounts
  // Every exponent below is one subtraction from the field, and every clamp a compare on the
  // field, to keep the integer negation the only long carry chain of the stage.
  logic normalize;  // left-normalize, else shift right
  logic signed [EXP_W-1:0] biased_exp;
  logic [6:0] int_shift;
  logic [6:0] narrow_shift;
  logic [6:0] shift_amount;
  logic below_half, huge;

  always_comb begin
    normalize = dst_float_i && (!src_float_i || dst_fp64);
    if (!src_float_i) biased_exp = dst_fp64 ? EXP_W'(63 + 1023) : EXP_W'(63 + 127);
    else if (dst_fp64) biased_exp = EXP_W'(eff_exp) + EXP_W'(1023 - 127);
    else biased_exp = EXP_W'(eff_exp) - EXP_W'(1023 - 127);
    int_shift = 7'((src_fp64 ? 11'(1023 + 63) : 11'(127 + 63)) - eff_exp);
    narrow_shift = 7'(11'(1 + 1023 - 127) - eff_exp);
    below_half = (eff_exp < src_bias - 11'd1);
    huge = (eff_exp > src_bias + 11'd63);
    if (dst_float_i) begin
      if (eff_exp >= 11'(1 + 1023 - 127)) shift_amount = 7'd0;
      else if (eff_exp <= 11'(1 + 1023 - 127 - 64)) shift_amount = 7'd64;
      else shift_amount = narrow_shift;
    end else begin
      if (huge) shift_amount = 7'd0;
      else if (eff_exp <= src_bias - 11'd1) shift_amount = 7'd64;
      else shift_amount = int_shift;
    end
  end

  // STAGE 1 REGISTERS
  logic s1_sign, s1_zero, s1_inf, s1_nan, s1_snan;
  logic [63:0] s1_sig;
  logic signed [EXP_W-1:0] s1_exp;  // biased in the destination format
  logic [6:0] s1_shift;
  logic s1_normalize, s1_below_half, s1_huge;
  logic s1_dst_float, s1_dst_signed, s1_dst_fp64, s1_odd;
  logic [1:0] s1_dst_sew;
  logic [2:0] s1_rm;

  always_ff @(posedge clk_i) begin
    s1_sign <= src_float_i ? float_sign : int_neg;
    s1_zero <= src_float_i ? (!hidden && frac_zero) : (int_value == '0);
    s1_inf <= src_float_i && exp_max && frac_zero;
    s1_nan <= src_float_i && exp_max && !frac_zero;
    s1_snan <= src_float_i && exp_max && !frac_zero && !quiet_bit;
    s1_sig <= src_float_i ? float_sig : int_mag;
    s1_exp <= biased_exp;
    s1_shift <= shift_amount;
    s1_normalize <= normalize;
    s1_below_half <= below_half;
    s1_huge <= huge;
    s1_dst_float <= dst_float_i;
    s1_dst_signed <= dst_signed_i;
    s1_dst_fp64 <= dst_fp64;
    s1_dst_sew <= dst_sew_i;
    s1_rm <= rm_i;
    s1_odd <= odd_i;
  end

  // STAGE 2: NORMALIZE OR ALIGN
  logic [6:0] zeros;
  logic [63:0] norm_sig;
  logic [127:0] aligned;
  logic [63:0] stage2_sig;
  logic signed [EXP_W-1:0] stage2_exp;
  logic stage2_guard, stage2_sticky;

  always_comb begin
    zeros = leading_zeros(s1_sig);
    norm_sig = s1_sig << zeros[5:0];
    aligned = {s1_sig, 64'd0} >> s1_shift;
    if (s1_normalize) begin
      stage2_sig = norm_sig;
      stage2_exp = s1_exp - EXP_W'(zeros);
      stage2_guard = 1'b0;
      stage2_sticky = 1'b0;
    end else begin
      stage2_sig = aligned[127:64];
      stage2_exp = s1_exp;
      stage2_guard = aligned[63];
      stage2_sticky = |aligned[62:0];
    end

    // An integer result below one half has no guard bit within reach of the shifter
    if (!s1_dst_float && s1_below_half) begin
      stage2_guard  = 1'b0;
      stage2_sticky = 1'b1;
    end
  end

  // STAGE 2 REGISTERS
  logic s2_sign, s2_zero, s2_inf, s2_nan, s2_snan;
  logic [63:0] s2_sig;
  logic signed [EXP_W-1:0] s2_exp;
  logic s2_guard, s2_sticky, s2_huge;
  logic s2_dst_float, s2_dst_signed, s2_dst_fp64, s2_odd;
  logic [1:0] s2_dst_sew;
  logic [2:0] s2_rm;

  always_ff @(posedge clk_i) begin
    s2_sign <= s1_sign;
    s2_zero <= s1_zero;
    s2_inf <= s1_inf;
    s2_nan <= s1_nan;
    s2_snan <= s1_snan;
    s2_sig <= stage2_sig;
    s2_exp <= stage2_exp;
    s2_guard <= stage2_guard;
    s2_sticky <= stage2_sticky;
    s2_huge <= s1_huge;
    s2_dst_float <= s1_dst_float;
    s2_dst_signed <= s1_dst_signed;
    s2_dst_fp64 <= s1_dst_fp64;
    s2_dst_sew <= s1_dst_sew;
    s2_rm <= s1_rm;
    s2_odd <= s1_odd;
  end

  // STAGE 3: FLOAT RESULT
  logic float_guard, float_sticky, float_lsb, float_inc, float_inexact;
  logic [10:0] exp_out;
  logic [62:0] packed_in, packed_sum;
  logic pre_overflow, overflow, tiny, unbounded_carry;
  logic to_infinity;
  logic [63:0] float_result;
  logic [4:0] float_flags;

  always_comb begin
    exp_out = s2_sig[63] ? s2_exp[10:0] : 11'd0;
    if (s2_dst_fp64) begin
      packed_in = {exp_out, s2_sig[62:11]};
      float_lsb = s2_sig[11];
      float_guard = s2_sig[10];
      float_sticky = (|s2_sig[9:0]) || s2_guard || s2_sticky;
    end else begin
      packed_in = {32'd0, exp_out[7:0], s2_sig[62:40]};
      float_lsb = s2_sig[40];
      float_guard = s2_sig[39];
      float_sticky = (|s2_sig[38:0]) || s2_guard || s2_sticky;
    end
    float_inexact = float_guard || float_sticky;
    float_inc = !s2_odd && round_up(s2_rm, s2_sign, float_lsb, float_guard, float_sticky);
    packed_sum = packed_in + 63'(float_inc);

    // Only a narrowing to FP32 can leave the exponent range
    pre_overflow = !s2_dst_fp64 && (s2_exp >= EXP_W'(255));
    overflow = !s2_dst_fp64 && (pre_overflow || (&packed_sum[30:23]));
    unbounded_carry = (&s2_sig[62:39]) && !s2_odd &&
        round_up(s2_rm, s2_sign, s2_sig[39], s2_sig[38], (|s2_sig[37:0]) || s2_guard || s2_sticky);
    tiny = !s2_dst_fp64 && (s2_exp < EXP_W'(1)) && !((s2_exp == '0) && unbounded_carry);
    to_infinity = (s2_rm == RNE) || (s2_rm == RMM) || ((s2_rm == RUP) && !s2_sign) ||
        ((s2_rm == RDN) && s2_sign);
    if (s2_odd) to_infinity = 1'b0;

    float_flags = '0;
    if (s2_nan) begin
      float_result   = s2_dst_fp64 ? 64'h7ff8_0000_0000_0000 : 64'h7fc0_0000;
      float_flags[4] = s2_snan;
    end else if (s2_inf) begin
      float_result = s2_dst_fp64 ? {s2_sign, 11'h7ff, 52'd0} : {32'd0, s2_sign, 8'hff, 23'd0};
    end else if (s2_zero) begin
      float_result = s2_dst_fp64 ? {s2_sign, 63'd0} : {32'd0, s2_sign, 31'd0};
    end else if (overflow) begin
      if (to_infinity) float_result = {32'd0, s2_sign, 8'hff, 23'd0};
      else float_result = {32'd0, s2_sign, 8'hfe, {23{1'b1}}};
      float_flags[2] = 1'b1;
      float_flags[0] = 1'b1;
    end else begin
      if (s2_dst_fp64) float_result = {s2_sign, packed_sum};
      else
        float_result = {
          32'd0, s2_sign, packed_sum[30:1], packed_sum[0] || (s2_odd && float_inexact)
        };
      float_flags[1] = tiny && float_inexact;
      float_flags[0] = float_inexact;
    end
  end

  // STAGE 3: INTEGER RESULT
  logic int_inc, int_inexact;
  logic [63:0] int_sum;
  logic [63:0] low_mask, half_mask;  // bits below the width and below its top bit
  logic [63:0] int_max, int_min;
  logic beyond_width, beyond_half, fits_all_ones, fits_half_ones, at_half;
  logic int_overflow;
  logic [63:0] int_result;
  logic [4:0] int_flags;

  always_comb begin
    case (s2_dst_sew)
      SEW16:   low_mask = 64'h0000_0000_0000_ffff;
      SEW32:   low_mask = 64'h0000_0000_ffff_ffff;
      default: low_mask = WIDE ? 64'hffff_ffff_ffff_ffff : 64'h0000_0000_ffff_ffff;
    endcase
    half_mask = low_mask >> 1;
    int_max = s2_dst_signed ? half_mask : low_mask;
    int_min = s2_dst_signed ? (~half_mask & low_mask) : 64'd0;

    int_inexact = s2_guard || s2_sticky;
    int_inc = round_up(s2_rm, s2_sign, s2_sig[0], s2_guard, s2_sticky);
    int_sum = s2_sign ? (~s2_sig + 64'(!int_inc)) : (s2_sig + 64'(int_inc));

    // Range checks beside the adder
    beyond_width = |(s2_sig & ~low_mask);
    beyond_half = |(s2_sig & ~half_mask);
    fits_all_ones = ((s2_sig & low_mask) == low_mask);
    fits_half_ones = ((s2_sig & ~half_mask) == '0) && ((s2_sig & half_mask) == half_mask);
    at_half = (s2_sig == (~half_mask & low_mask));
    if (s2_huge) int_overflow = 1'b1;
    else if (!s2_dst_signed && !s2_sign) int_overflow = beyond_width || (fits_all_ones && int_inc);
    else if (!s2_dst_signed) int_overflow = (s2_sig != '0) || int_inc;
    else if (!s2_sign) int_overflow = beyond_half || (fits_half_ones && int_inc);
    else int_overflow = (beyond_half && !at_half) || (at_half && int_inc);

    int_flags = '0;
    if (s2_zero) begin
      int_result = '0;
    end else if (s2_nan || s2_inf || int_overflow) begin
      int_result   = (s2_sign && !s2_nan) ? int_min : int_max;
      int_flags[4] = 1'b1;
    end else begin
      int_result   = int_sum & low_mask;
      int_flags[0] = int_inexact;
    end
  end

  // STAGE 3 REGISTERS
  always_ff @(posedge clk_i) begin
    result_o <= s2_dst_float ? float_result : int_result;
    flags_o  <= s2_dst_float ? float_flags : int_flags;
  end

endmodule
