// Round an aligned quotient or root to FP32 or FP64 and raise its flags.
module pv_fpu_div_round #(
    parameter bit WIDE = 1'b1
) (
    input  logic        [63:0] sig_i,     // leading one at bit 63, or below once denormalized
    input  logic signed [12:0] exp_i,     // biased exponent before denormalization
    input  logic               sticky_i,
    input  logic               sign_i,
    input  logic               fp64_i,
    input  logic        [ 2:0] rm_i,
    output logic        [63:0] result_o,
    output logic        [ 4:0] flags_o
);

  localparam logic [2:0] RNE = 3'd0;
  localparam logic [2:0] RTZ = 3'd1;
  localparam logic [2:0] RDN = 3'd2;
  localparam logic [2:0] RUP = 3'd3;
  localparam logic [2:0] RMM = 3'd4;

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

  logic fp64;
  logic [10:0] exp_out;
  logic [62:0] packed_in, packed_sum;
  logic lsb, guard, sticky, inc, inexact;
  logic overflow, tiny, to_infinity;

  assign fp64 = WIDE && fp64_i;

  always_comb begin
    exp_out = sig_i[63] ? exp_i[10:0] : 11'd0;
    if (fp64) begin
      packed_in = {exp_out, sig_i[62:11]};
      lsb = sig_i[11];
      guard = sig_i[10];
      sticky = (|sig_i[9:0]) || sticky_i;
    end else begin
      packed_in = {32'd0, exp_out[7:0], sig_i[62:40]};
      lsb = sig_i[40];
      guard = sig_i[39];
      sticky = (|sig_i[38:0]) || sticky_i;
    end
    inexact = guard || sticky;
    inc = round_up(rm_i, sign_i, lsb, guard, sticky);
    packed_sum = packed_in + 63'(inc);

    // Tininess and overflow are decided on the exponent before rounding, which gives the
    // after-rounding answers here. A quotient of two significands never falls less than one unit
    // in the last place below a power of two unless it is exact, so its rounding never carries
    // into the next binade, and a root is never tiny and never overflows.
    tiny = (exp_i < 13'sd1);
    if (fp64) overflow = (exp_i >= 13'sd2047);
    else overflow = (exp_i >= 13'sd255);
    to_infinity = (rm_i == RNE) || (rm_i == RMM) || ((rm_i == RUP) && !sign_i) ||
        ((rm_i == RDN) && sign_i);

    flags_o = '0;
    if (overflow) begin
      if (fp64) result_o = to_infinity ? {sign_i, 11'h7ff, 52'd0} : {sign_i, 11'h7fe, {52{1'b1}}};
      else
        result_o = to_infinity ? {32'd0, sign_i, 8'hff, 23'd0} : {32'd0, sign_i, 8'hfe, {23{1'b1}}};
      flags_o[2] = 1'b1;
      flags_o[0] = 1'b1;
    end else begin
      if (fp64) result_o = {sign_i, packed_sum};
      else result_o = {32'd0, sign_i, packed_sum[30:0]};
      flags_o[1] = tiny && inexact;
      flags_o[0] = inexact;
    end
  end

endmodule
