// Radix-4 divide and square root of one element at a time.
module pv_fpu_divsqrt
  import pv_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_i,
    input  logic        kill_i,
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  logic        sqrt_i,
    input  logic        fp64_i,
    input  logic [ 2:0] rm_i,
    input  logic [63:0] a_i,
    input  logic [63:0] b_i,
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output logic [63:0] result_o,
    output logic [ 4:0] flags_o
);

  localparam int ITER_FP64 = 28;  // quotient and root digits of two bits
  localparam int ITER_FP32 = 13;
  localparam int COUNT_W = $clog2(ITER_FP64 + 1);

  typedef enum logic [2:0] {
    IDLE,
    UNPACK,
    SETUP,
    ITERATE,
    ALIGN,
    ROUND,
    DONE
  } state_e;

  state_e state, state_next;

  // OPERAND REGISTERS
  logic        accept;
  logic        sqrt_q;
  logic        fp64_q;
  logic [ 2:0] rm_q;
  logic [63:0] a_q;
  logic [63:0] b_q;

  assign in_ready_o = !kill_i && ((state == IDLE) || ((state == DONE) && out_ready_i));
  assign accept = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      sqrt_q <= sqrt_i;
      fp64_q <= HAS_FP64 && fp64_i;
      rm_q   <= rm_i;
      a_q    <= a_i;
      b_q    <= b_i;
    end
  end

  // UNPACK AND SPECIAL CASES
  logic a_sign, a_zero, a_inf, a_nan, a_snan;
  logic b_sign, b_zero, b_inf, b_nan, b_snan;
  logic [52:0] a_sig, b_sig;
  logic signed [12:0] a_exp, b_exp;

  pv_fpu_div_unpack #(
      .WIDE(HAS_FP64)
  ) u_unpack_a (
      .value_i(a_q),
      .fp64_i (fp64_q),
      .sign_o (a_sign),
      .zero_o (a_zero),
      .inf_o  (a_inf),
      .nan_o  (a_nan),
      .snan_o (a_snan),
      .sig_o  (a_sig),
      .exp_o  (a_exp)
  );

  pv_fpu_div_unpack #(
      .WIDE(HAS_FP64)
  ) u_unpack_b (
      .value_i(b_q),
      .fp64_i (fp64_q),
      .sign_o (b_sign),
      .zero_o (b_zero),
      .inf_o  (b_inf),
      .nan_o  (b_nan),
      .snan_o (b_snan),
      .sig_o  (b_sig),
      .exp_o  (b_exp)
  );

  logic        special;
  logic [63:0] special_result;
  logic [ 4:0] special_flags;
  logic        result_sign;
  logic [63:0] canonical_nan, infinity, zero;

  always_comb begin
    result_sign = sqrt_q ? a_sign : (a_sign ^ b_sign);
    canonical_nan = fp64_q ? 64'h7ff8_0000_0000_0000 : 64'h7fc0_0000;
    infinity = fp64_q ? {result_sign, 11'h7ff, 52'd0} : {32'd0, result_sign, 8'hff, 23'd0};
    zero = fp64_q ? {result_sign, 63'd0} : {32'd0, result_sign, 31'd0};
    special = 1'b1;
    special_result = canonical_nan;
    special_flags = '0;
    if (sqrt_q) begin
      if (a_nan) special_flags[4] = a_snan;
      else if (a_sign && !a_zero) special_flags[4] = 1'b1;
      else if (a_inf) special_result = infinity;
      else if (a_zero) special_result = zero;
      else special = 1'b0;
    end else begin
      if (a_nan || b_nan) special_flags[4] = a_snan || b_snan;
      else if ((a_inf && b_inf) || (a_zero && b_zero)) special_flags[4] = 1'b1;
      else if (a_inf) special_result = infinity;
      else if (b_zero) begin
        special_result   = infinity;
        special_flags[3] = 1'b1;
      end else if (a_zero || b_inf) special_result = zero;
      else special = 1'b0;
    end
  end

  // UNPACKED OPERANDS
  logic [52:0] a_sig_q, b_sig_q;
  logic signed [12:0] a_exp_q, b_exp_q;
  logic sign_q;

  always_ff @(posedge clk_i) begin
    if (state == UNPACK) begin
      a_sig_q <= a_sig;
      b_sig_q <= b_sig;
      a_exp_q <= a_exp;
      b_exp_q <= b_exp;
      sign_q  <= result_sign;
    end
  end

  // SETUP
  // Division starts with one radix-2 step so that the remainder is below the divisor. The root
  // keeps three times itself plus one so that every trial subtrahend is a concatenation.
  logic [53:0] first_diff;
  logic first_bit;
  logic [55:0] divisor_x3;
  logic odd_exp;
  logic [53:0] radicand_top;
  logic [63:0] start_remainder;
  logic signed [12:0] bias, div_exp, sqrt_exp;

  always_comb begin
    first_diff = {1'b0, a_sig_q} - {1'b0, b_sig_q};
    first_bit = !first_diff[53];
    divisor_x3 = {3'b000, b_sig_q} + {2'b00, b_sig_q, 1'b0};
    bias = fp64_q ? 13'sd1023 : 13'sd127;
    odd_exp = !a_exp_q[0];  // the bias is odd
    radicand_top = odd_exp ? {a_sig_q, 1'b0} : {1'b0, a_sig_q};
    start_remainder = sqrt_q ? 64'd0 : {10'd0, first_bit ? first_diff : {1'b0, a_sig_q}};
    div_exp = a_exp_q - b_exp_q + bias;
    sqrt_exp = (a_exp_q + (fp64_q ? 13'sd1024 : 13'sd128) + $signed({12'd0, !odd_exp})) >>> 1;
  end

  // ITERATION
  // The trial subtractions select the upper half by the borrow of the lower half, so that the
  // sign that picks the digit arrives after a half-width carry chain. Both upper halves carry
  // their carry-in as an extra low bit, which also keeps synthesis from merging them back into
  // one adder behind the lower half.
  function automatic logic [64:0] carry_select_sub(input logic [63:0] minuend_value,
                                                   input logic [63:0] trial_value);
    logic [32:0] low, high_no_borrow, high_borrow;
    low = {1'b0, minuend_value[31:0]} - {1'b0, trial_value[31:0]};
    high_no_borrow = 33'(({1'b0, minuend_value[63:32], 1'b1} +
                          {1'b1, ~trial_value[63:32], 1'b1}) >> 1);
    high_borrow = 33'(({1'b0, minuend_value[63:32], 1'b0} +
                       {1'b1, ~trial_value[63:32], 1'b0}) >> 1);
    return low[32] ? {high_borrow, low[31:0]} : {high_no_borrow, low[31:0]};
  endfunction

  // The operands of the next step are registered, so that the step starts at the subtractors
  // and the choice between divide and square root is made at its end.
  logic [63:0] remainder;
  logic [56:0] quotient;  // root when sqrt_q
  logic [55:0] root_x3;  // low bits of three times the root plus one
  logic [111:0] radicand;  // bits not yet brought down
  logic [63:0] minuend_q;
  logic [63:0] trial_q[1:3];
  logic [COUNT_W-1:0] count;
  logic signed [12:0] exp_q;

  logic [64:0] diff[1:3];
  logic [1:0] digit;
  logic [63:0] remainder_next;
  logic [56:0] quotient_next;
  logic [57:0] root_x3_next;
  logic [55:0] root_x3_up, root_x3_down;
  logic [63:0] minuend_next;
  logic [63:0] trial_next[1:3];

  always_comb begin
    for (int k = 1; k <= 3; k++) diff[k] = carry_select_sub(minuend_q, trial_q[k]);

    if (!diff[3][64]) digit = 2'd3;
    else if (!diff[2][64]) digit = 2'd2;
    else if (!diff[1][64]) digit = 2'd1;
    else digit = 2'd0;
    remainder_next = (digit == 2'd0) ? minuend_q : diff[digit][63:0];
    quotient_next = {quotient[54:0], digit};

    root_x3_up = root_x3 + 56'd1;
    root_x3_down = root_x3 - 56'd1;
    case (digit)
      2'd0: root_x3_next = {root_x3_down[55:0], 2'b01};
      2'd1: root_x3_next = {root_x3, 2'b00};
      2'd2: root_x3_next = {root_x3, 2'b11};
      default: root_x3_next = {root_x3_up[55:0], 2'b10};
    endcase

    if (sqrt_q) begin
      minuend_next  = {remainder_next[59:0], radicand[111:108]};
      trial_next[1] = {4'd0, quotient_next, 3'b001};
      trial_next[2] = {3'd0, quotient_next, 4'b0100};
      trial_next[3] = {3'd0, root_x3_next, 3'b001};
    end else begin
      minuend_next = {remainder_next[61:0], 2'b00};
      for (int k = 1; k <= 3; k++) trial_next[k] = trial_q[k];
    end
  end

  // ALIGN
  // Both shift amounts are formed from the unnormalized exponent so that no subtraction waits
  // for another.
  logic [63:0] aligned_in, norm_sig, align_sig;
  logic signed [12:0] norm_exp;
  logic [6:0] shift_top, shift_below;
  logic [6:0] shift_amount;
  logic [127:0] shifted;
  logic align_sticky;

  always_comb begin
    aligned_in  = fp64_q ? {quotient[56:0], 7'd0} : {quotient[26:0], 37'd0};
    shift_top   = 7'(13'sd1 - exp_q);
    shift_below = 7'(13'sd2 - exp_q);
    if (aligned_in[63]) begin
      norm_sig = aligned_in;
      norm_exp = exp_q;
      if (exp_q >= 13'sd1) shift_amount = 7'd0;
      else if (exp_q <= -13'sd63) shift_amount = 7'd64;
      else shift_amount = shift_top;
    end else begin
      norm_sig = {aligned_in[62:0], 1'b0};
      norm_exp = exp_q - 13'sd1;
      if (exp_q >= 13'sd2) shift_amount = 7'd0;
      else if (exp_q <= -13'sd62) shift_amount = 7'd64;
      else shift_amount = shift_below;
    end
    shifted = {norm_sig, 64'd0} >> shift_amount;
    align_sig = shifted[127:64];
    align_sticky = (|shifted[63:0]) || (remainder != '0);
  end

  // ROUND
  logic [63:0] round_sig;
  logic signed [12:0] round_exp;
  logic round_sticky;
  logic [63:0] rounded;
  logic [4:0] round_flags;

  pv_fpu_div_round #(
      .WIDE(HAS_FP64)
  ) u_round (
      .sig_i   (round_sig),
      .exp_i   (round_exp),
      .sticky_i(round_sticky),
      .sign_i  (sign_q),
      .fp64_i  (fp64_q),
      .rm_i    (rm_q),
      .result_o(rounded),
      .flags_o (round_flags)
  );

  // DATAPATH REGISTERS
  always_ff @(posedge clk_i) begin
    case (state)
      SETUP: begin
        quotient  <= {56'd0, !sqrt_q && first_bit};
        root_x3   <= 56'd1;
        radicand  <= {radicand_top[49:0], 62'd0};
        remainder <= start_remainder;
        if (sqrt_q) begin
          minuend_q <= {60'd0, radicand_top[53:50]};
          trial_q[1] <= 64'd1;
          trial_q[2] <= 64'd4;
          trial_q[3] <= 64'd9;
          exp_q <= sqrt_exp;
        end else begin
          minuend_q <= {start_remainder[61:0], 2'b00};
          trial_q[1] <= {11'd0, b_sig_q};
          trial_q[2] <= {10'd0, b_sig_q, 1'b0};
          trial_q[3] <= {8'd0, divisor_x3};
          exp_q <= div_exp;
        end
        count <= COUNT_W'(fp64_q ? ITER_FP64 : ITER_FP32);
      end
      ITERATE: begin
        remainder <= remainder_next;
        quotient <= quotient_next;
        root_x3 <= root_x3_next[55:0];
        radicand <= {radicand[107:0], 4'd0};
        minuend_q <= minuend_next;
        trial_q <= trial_next;
        count <= count - COUNT_W'(1);
      end
      ALIGN: begin
        round_sig <= align_sig;
        round_exp <= norm_exp;
        round_sticky <= align_sticky;
      end
      default: ;
    endcase
  end

  // RESULT REGISTERS
  always_ff @(posedge clk_i) begin
    if (state == UNPACK && special) begin
      result_o <= special_result;
      flags_o  <= special_flags;
    end else if (state == ROUND) begin
      result_o <= rounded;
      flags_o  <= round_flags;
    end
  end

  // CONTROL
  always_comb begin
    state_next = state;
    case (state)
      IDLE: if (accept) state_next = UNPACK;
      UNPACK: state_next = special ? DONE : SETUP;
      SETUP: state_next = ITERATE;
      ITERATE: if (count == COUNT_W'(1)) state_next = ALIGN;
      ALIGN: state_next = ROUND;
      ROUND: state_next = DONE;
      DONE: begin
        if (accept) state_next = UNPACK;
        else if (out_ready_i) state_next = IDLE;
      end
      default: state_next = IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || kill_i) state <= IDLE;
    else state <= state_next;
  end

  // A result is withheld in the cycle of a kill so that a squashed element is never delivered
  assign out_valid_o = (state == DONE) && !kill_i;

endmodule
