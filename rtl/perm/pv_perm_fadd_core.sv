// Four-stage IEEE 754 adder with minimum and maximum for one format.
module pv_perm_fadd_core
  import pv_perm_pkg::*;
#(
    parameter int EXP_W = 8,
    parameter int MAN_W = 23,
    localparam int W = 1 + EXP_W + MAN_W
) (
    input  logic             clk_i,
    input  logic             rst_i,
    input  logic             valid_i,
    input  fadd_op_e         op_i,
    input  logic     [  2:0] rm_i,
    input  logic     [W-1:0] a_i,
    input  logic             a_present_i,
    input  logic     [W-1:0] b_i,
    input  logic             b_present_i,
    output logic             valid_o,
    output logic     [W-1:0] result_o,
    output logic             present_o,
    output logic     [  4:0] flags_o
);

  localparam int SIG_W = MAN_W + 1;  // significand with the hidden bit
  localparam int EXT_W = SIG_W + 3;  // guard, round and sticky below it
  localparam int SUM_W = EXT_W + 1;  // carry above it
  localparam int SHIFT_W = $clog2(EXT_W + 1);
  localparam int LZ_W = $clog2(SUM_W + 1);
  localparam int EXP_X = EXP_W + 1;  // exponent with room for the carry
  localparam logic [EXP_W-1:0] EXP_ONES = '1;
  localparam logic [W-1:0] QNAN = {1'b0, EXP_ONES, 1'b1, {(MAN_W - 1) {1'b0}}};
  localparam logic [2:0] RM_RTZ = 3'd1;
  localparam logic [2:0] RM_RDN = 3'd2;
  localparam logic [2:0] RM_RUP = 3'd3;
  localparam logic [2:0] RM_RMM = 3'd4;
  localparam int NV = 4;
  localparam int OF = 2;
  localparam int NX = 0;

  // STAGE 1: CLASSIFY, ORDER, SPECIAL CASES
  logic               a_nan;
  logic               b_nan;
  logic               a_inf;
  logic               b_inf;
  logic               any_snan;
  logic               a_bigger;
  logic               a_less;
  logic               eff_sub;
  logic [      W-1:0] larger;
  logic [      W-2:0] smaller;  // magnitude only
  logic [  EXP_W-1:0] big_exp;
  logic [  EXP_W-1:0] small_exp;

  logic               s1_valid;
  logic               s1_special;
  logic [      W-1:0] s1_value;
  logic               s1_present;
  logic [        4:0] s1_flags;
  logic               s1_sign;
  logic               s1_sub;
  logic [        2:0] s1_rm;
  logic [  EXP_W-1:0] s1_exp;
  logic [  SIG_W-1:0] s1_big_sig;
  logic [  SIG_W-1:0] s1_small_sig;
  logic [SHIFT_W-1:0] s1_shift;

  always_comb begin
    a_nan     = (a_i[W-2-:EXP_W] == EXP_ONES) && (a_i[MAN_W-1:0] != '0);
    b_nan     = (b_i[W-2-:EXP_W] == EXP_ONES) && (b_i[MAN_W-1:0] != '0);
    a_inf     = (a_i[W-2-:EXP_W] == EXP_ONES) && (a_i[MAN_W-1:0] == '0);
    b_inf     = (b_i[W-2-:EXP_W] == EXP_ONES) && (b_i[MAN_W-1:0] == '0);
    any_snan  = (a_nan && !a_i[MAN_W-1]) || (b_nan && !b_i[MAN_W-1]);
    a_bigger  = a_i[W-2:0] >= b_i[W-2:0];
    larger    = a_bigger ? a_i : b_i;
    smaller   = a_bigger ? b_i[W-2:0] : a_i[W-2:0];
    eff_sub   = a_i[W-1] ^ b_i[W-1];
    big_exp   = larger[W-2-:EXP_W];
    small_exp = smaller[W-2-:EXP_W];
    if (a_i[W-1] != b_i[W-1]) a_less = a_i[W-1];
    else a_less = a_i[W-1] ? (a_i[W-2:0] > b_i[W-2:0]) : (a_i[W-2:0] < b_i[W-2:0]);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) s1_valid <= 1'b0;
    else s1_valid <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    logic [EXP_W-1:0] big_e;
    logic [EXP_W-1:0] small_e;
    logic [EXP_W-1:0] distance;
    big_e = (big_exp == '0) ? EXP_W'(1) : big_exp;
    small_e = (small_exp == '0) ? EXP_W'(1) : small_exp;
    distance = big_e - small_e;

    s1_special   <= 1'b1;
    s1_value     <= a_i;
    s1_present   <= a_present_i || b_present_i;
    s1_flags     <= '0;
    s1_sign      <= larger[W-1];
    s1_sub       <= eff_sub;
    s1_rm        <= rm_i;
    s1_exp       <= big_e;
    s1_big_sig   <= {big_exp != '0, larger[MAN_W-1:0]};
    s1_small_sig <= {small_exp != '0, smaller[MAN_W-1:0]};
    s1_shift     <= (distance > EXP_W'(EXT_W)) ? SHIFT_W'(EXT_W) : SHIFT_W'(distance);

    // One present operand passes unchanged and raises nothing.
    if (!a_present_i) s1_value <= b_i;
    if (a_present_i && b_present_i) begin
      s1_flags[NV] <= any_snan;
      if (op_i != FADD_ADD) begin
        if (a_nan && b_nan) s1_value <= QNAN;
        else if (a_nan) s1_value <= b_i;
        else if (b_nan) s1_value <= a_i;
        else s1_value <= (a_less == (op_i == FADD_MIN)) ? a_i : b_i;
      end else if (a_nan || b_nan || (a_inf && b_inf && eff_sub)) begin
        s1_value     <= QNAN;
        s1_flags[NV] <= any_snan || !(a_nan || b_nan);
      end else if (a_inf || b_inf) begin
        s1_value <= larger;
      end else begin
        s1_special <= 1'b0;
      end
    end
  end

  // STAGE 2: ALIGN
  logic             s2_valid;
  logic             s2_special;
  logic [    W-1:0] s2_value;
  logic             s2_present;
  logic [      4:0] s2_flags;
  logic             s2_sign;
  logic             s2_sub;
  logic [      2:0] s2_rm;
  logic [EXP_W-1:0] s2_exp;
  logic [EXT_W-1:0] s2_big;
  logic [EXT_W-1:0] s2_small;

  always_ff @(posedge clk_i) begin
    if (rst_i) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk_i) begin
    logic [2*EXT_W-1:0] shifted;
    shifted = {s1_small_sig, 3'b000, {EXT_W{1'b0}}} >> s1_shift;
    s2_special <= s1_special;
    s2_value   <= s1_value;
    s2_present <= s1_present;
    s2_flags   <= s1_flags;
    s2_sign    <= s1_sign;
    s2_sub     <= s1_sub;
    s2_rm      <= s1_rm;
    s2_exp     <= s1_exp;
    s2_big     <= {s1_big_sig, 3'b000};
    s2_small   <= shifted[2*EXT_W-1-:EXT_W] | EXT_W'(shifted[EXT_W-1:0] != '0);
  end

  // STAGE 3: ADD AND COUNT LEADING ZEROS
  logic             s3_valid;
  logic             s3_special;
  logic [    W-1:0] s3_value;
  logic             s3_present;
  logic [      4:0] s3_flags;
  logic             s3_sign;
  logic             s3_sub;
  logic [      2:0] s3_rm;
  logic [EXP_W-1:0] s3_exp;
  logic [SUM_W-1:0] s3_sum;
  logic [ LZ_W-1:0] s3_zeros;

  always_ff @(posedge clk_i) begin
    if (rst_i) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk_i) begin
    logic [SUM_W-1:0] sum;
    logic [ LZ_W-1:0] zeros;
    sum   = s2_sub ? {1'b0, s2_big} - {1'b0, s2_small} : {1'b0, s2_big} + {1'b0, s2_small};
    zeros = LZ_W'(SUM_W);
    for (int b = 0; b < SUM_W; b++) if (sum[b]) zeros = LZ_W'(SUM_W - 1 - b);
    s3_special <= s2_special;
    s3_value   <= s2_value;
    s3_present <= s2_present;
    s3_flags   <= s2_flags;
    s3_sign    <= s2_sign;
    s3_sub     <= s2_sub;
    s3_rm      <= s2_rm;
    s3_exp     <= s2_exp;
    s3_sum     <= sum;
    s3_zeros   <= zeros;
  end

  // STAGE 4: NORMALIZE AND ROUND
  // A sum that lands in the subnormal range is exact, so underflow is never raised.
  always_ff @(posedge clk_i) begin
    if (rst_i) valid_o <= 1'b0;
    else valid_o <= s3_valid;
  end

  always_ff @(posedge clk_i) begin
    logic [      EXT_W-1:0] norm;
    logic [      EXP_X-1:0] exponent;
    logic [      EXP_X-1:0] left;
    logic [      EXP_X-1:0] room;
    logic [EXP_X+MAN_W-1:0] packed_value;
    logic [EXP_X+MAN_W-1:0] rounded;
    logic                   guard;
    logic                   sticky;
    logic                   increment;
    logic                   overflow;
    logic                   to_inf;

    room = EXP_X'(s3_exp) - 1'b1;
    left = (EXP_X'(s3_zeros) - 1'b1 > room) ? room : EXP_X'(s3_zeros) - 1'b1;
    if (s3_sum[SUM_W-1]) begin
      norm     = s3_sum[SUM_W-1:1] | EXT_W'(s3_sum[0]);
      exponent = EXP_X'(s3_exp) + 1'b1;
    end else begin
      norm     = s3_sum[EXT_W-1:0] << left;
      exponent = EXP_X'(s3_exp) - left;
    end
    if (!norm[EXT_W-1]) exponent = '0;

    guard  = norm[2];
    sticky = norm[1] || norm[0];
    unique case (s3_rm)
      RM_RTZ:  increment = 1'b0;
      RM_RDN:  increment = s3_sign && (guard || sticky);
      RM_RUP:  increment = !s3_sign && (guard || sticky);
      RM_RMM:  increment = guard;
      default: increment = guard && (sticky || norm[3]);
    endcase
    packed_value = {exponent, norm[EXT_W-2:3]};
    rounded      = packed_value + (EXP_X + MAN_W)'(increment);
    overflow     = rounded[MAN_W+:EXP_X] >= EXP_X'(EXP_ONES);
    to_inf       = (s3_rm == RM_RDN) ? s3_sign : (s3_rm == RM_RUP) ? !s3_sign : (s3_rm != RM_RTZ);

    result_o  <= {s3_sign, rounded[W-2:0]};
    present_o <= s3_present;
    flags_o   <= '0;
    if (s3_special) begin
      result_o <= s3_value;
      flags_o  <= s3_flags;
    end else if (s3_sum == '0) begin
      result_o <= {s3_sub ? (s3_rm == RM_RDN) : s3_sign, {(W - 1) {1'b0}}};
    end else if (overflow) begin
      result_o    <= to_inf ? {s3_sign, EXP_ONES, {MAN_W{1'b0}}} :
          {s3_sign, EXP_ONES - 1'b1, {MAN_W{1'b1}}};
      flags_o[OF] <= 1'b1;
      flags_o[NX] <= 1'b1;
    end else begin
      flags_o[NX] <= guard || sticky;
    end
  end

endmodule
