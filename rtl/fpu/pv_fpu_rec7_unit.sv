// Reciprocal and reciprocal square-root estimate of one element in two stages.
module pv_fpu_rec7_unit #(
    parameter bit WIDE = 1'b1
) (
    input  logic        clk_i,
    input  logic [63:0] value_i,
    input  logic        fp64_i,
    input  logic        rsqrt_i,
    input  logic [ 2:0] rm_i,
    output logic [63:0] result_o,
    output logic [ 4:0] flags_o
);

  localparam logic [2:0] RNE = 3'd0;
  localparam logic [2:0] RDN = 3'd2;
  localparam logic [2:0] RUP = 3'd3;
  localparam logic [2:0] RMM = 3'd4;

  // STAGE 1: CLASSIFY AND NORMALIZE
  logic fp64;
  logic sign;
  logic [10:0] exp_field;
  logic [51:0] frac_field, norm_frac;
  logic exp_max, zero, subnormal;
  logic [5:0] zeros;
  logic signed [12:0] norm_exp;

  always_comb begin
    fp64 = WIDE && fp64_i;
    if (fp64) begin
      sign       = value_i[63];
      exp_field  = value_i[62:52];
      frac_field = value_i[51:0];
      exp_max    = &value_i[62:52];
    end else begin
      sign       = value_i[31];
      exp_field  = {3'b000, value_i[30:23]};
      frac_field = {value_i[22:0], 29'd0};
      exp_max    = &value_i[30:23];
    end
    zero = (exp_field == '0) && (frac_field == '0);
    subnormal = (exp_field == '0) && (frac_field != '0);

    // A subnormal has exponent minus its leading zeros, and its fraction loses the leading one
    zeros = '0;
    for (int i = 0; i < 52; i++) begin
      if (frac_field[i]) zeros = 6'(51 - i);
    end
    norm_exp  = subnormal ? -$signed({7'd0, zeros}) : $signed({2'b00, exp_field});
    norm_frac = subnormal ? (frac_field << zeros) << 1 : frac_field;
  end

  // Only the top seven fraction bits address the tables
  logic unused_frac;
  assign unused_frac = ^norm_frac[44:0];

  // STAGE 1 REGISTERS
  logic s1_sign, s1_zero, s1_inf, s1_nan, s1_snan, s1_fp64, s1_rsqrt;
  logic [2:0] s1_rm;
  logic signed [12:0] s1_exp;
  logic [6:0] s1_rec_index, s1_rsqrt_index;

  always_ff @(posedge clk_i) begin
    s1_sign <= sign;
    s1_zero <= zero;
    s1_inf <= exp_max && (frac_field == '0);
    s1_nan <= exp_max && (frac_field != '0);
    s1_snan <= exp_max && (frac_field != '0) && !frac_field[51];
    s1_fp64 <= fp64;
    s1_rsqrt <= rsqrt_i;
    s1_rm <= rm_i;
    s1_exp <= norm_exp;
    s1_rec_index <= norm_frac[51:45];
    s1_rsqrt_index <= {norm_exp[0], norm_frac[51:46]};
  end

  // STAGE 2: LOOK UP AND PACK
  logic [6:0] rec_value, rsqrt_value;

  pv_fpu_rec7_table u_table (
      .rec_index_i  (s1_rec_index),
      .rsqrt_index_i(s1_rsqrt_index),
      .rec_value_o  (rec_value),
      .rsqrt_value_o(rsqrt_value)
  );

  logic signed [12:0] rec_exp, rsqrt_sum;
  logic [10:0] out_exp;
  logic [51:0] out_frac;
  logic overflow, to_infinity;
  logic [63:0] canonical_nan, infinity, max_finite, signed_zero, packed_value;
  logic [63:0] result;
  logic [ 4:0] flags;

  always_comb begin
    rec_exp   = (s1_fp64 ? 13'sd2045 : 13'sd253) - s1_exp;
    rsqrt_sum = (s1_fp64 ? 13'sd3068 : 13'sd380) - s1_exp;
    overflow  = (s1_exp < -13'sd1);

    if (s1_rsqrt) begin
      out_exp  = 11'(rsqrt_sum >>> 1);
      out_frac = {rsqrt_value, 45'd0};
    end else if (rec_exp == 13'sd0) begin
      out_exp  = '0;
      out_frac = {1'b1, rec_value, 44'd0};
    end else if (rec_exp == -13'sd1) begin
      out_exp  = '0;
      out_frac = {2'b01, rec_value, 43'd0};
    end else begin
      out_exp  = rec_exp[10:0];
      out_frac = {rec_value, 45'd0};
    end

    to_infinity = (s1_rm == RNE) || (s1_rm == RMM) || ((s1_rm == RUP) && !s1_sign) ||
        ((s1_rm == RDN) && s1_sign);
    if (s1_fp64) begin
      canonical_nan = 64'h7ff8_0000_0000_0000;
      infinity = {s1_sign, 11'h7ff, 52'd0};
      max_finite = {s1_sign, 11'h7fe, {52{1'b1}}};
      signed_zero = {s1_sign, 63'd0};
      packed_value = {s1_sign, out_exp, out_frac};
    end else begin
      canonical_nan = 64'h7fc0_0000;
      infinity = {32'd0, s1_sign, 8'hff, 23'd0};
      max_finite = {32'd0, s1_sign, 8'hfe, {23{1'b1}}};
      signed_zero = {32'd0, s1_sign, 31'd0};
      packed_value = {32'd0, s1_sign, out_exp[7:0], out_frac[51:29]};
    end

    flags  = '0;
    result = packed_value;
    if (s1_nan) begin
      result   = canonical_nan;
      flags[4] = s1_snan;
    end else if (s1_rsqrt && s1_sign && !s1_zero) begin
      result   = canonical_nan;
      flags[4] = 1'b1;
    end else if (s1_zero) begin
      result   = infinity;
      flags[3] = 1'b1;
    end else if (s1_inf) begin
      result = signed_zero;
    end else if (!s1_rsqrt && overflow) begin
      result   = to_infinity ? infinity : max_finite;
      flags[2] = 1'b1;
      flags[0] = 1'b1;
    end
  end

  // STAGE 2 REGISTERS
  always_ff @(posedge clk_i) begin
    result_o <= result;
    flags_o  <= flags;
  end

endmodule
