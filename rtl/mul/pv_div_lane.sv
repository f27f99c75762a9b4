// One lane of the iterative divider, two quotient bits per cycle, one element at a time.
module pv_div_lane
  import pv_pkg::*;
  import pv_mul_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_i,
    input  logic              start_i,
    input  logic              kill_i,
    input  logic [       1:0] sew_i,
    input  logic              signed_i,
    input  logic              rem_i,
    input  logic [LANE_W-1:0] dividend_i,
    input  logic [LANE_W-1:0] divisor_i,
    input  logic [LANE_B-1:0] active_i,    // per byte, read at the element's low byte
    output logic              busy_o,
    output logic [LANE_W-1:0] result_o
);

  localparam int REM_W = LANE_W + 3;  // signed trial remainder
  localparam int POS_W = $clog2(LANE_W);
  localparam int ITER_W = $clog2(LANE_W / 2 + 1);
  localparam int COUNT_W = $clog2(LANE_B + 1);
  localparam int LZ_W = $clog2(LANE_W + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_ITER,
    ST_FINISH
  } state_e;

  function automatic logic [LANE_W-1:0] element(input logic [LANE_W-1:0] word,
                                                input logic [1:0] sew, input logic sign);
    logic [LANE_W-1:0] value;
    value = word;
    unique case (sew)
      2'd0: value = {{(LANE_W - 8) {sign && word[7]}}, word[7:0]};
      2'd1: value = {{(LANE_W - 16) {sign && word[15]}}, word[15:0]};
      2'd2: if (LANE_W > 32) value = LANE_W'({{(LANE_W - 32) {sign && word[31]}}, word[31:0]});
      default: ;
    endcase
    return value;
  endfunction

  function automatic logic [LZ_W-1:0] leading_zeros(input logic [LANE_W-1:0] value);
    logic [LZ_W-1:0] count;
    count = LZ_W'(LANE_W);
    for (int i = 0; i < LANE_W; i++) if (value[i]) count = LZ_W'(LANE_W - 1 - i);
    return count;
  endfunction

  function automatic logic [LANE_W-1:0] drop_element(input logic [LANE_W-1:0] word,
                                                     input logic [1:0] sew);
    return word >> (8 << sew);
  endfunction

  // STATE
  state_e               state;
  logic   [        1:0] sew;
  logic                 sign_mode;
  logic                 rem_mode;
  logic   [ LANE_W-1:0] dividend_word;
  logic   [ LANE_W-1:0] divisor_word;
  logic   [ LANE_B-1:0] active_word;
  logic   [ LANE_W-1:0] result_word;
  logic   [COUNT_W-1:0] left;
  logic   [ LANE_W-1:0] magnitude;  // dividend magnitude
  logic   [  REM_W-1:0] divisor_one;
  logic   [  REM_W-1:0] divisor_three;
  logic                 divisor_neg;
  logic                 quotient_neg;
  logic                 remainder_neg;
  logic                 by_zero;
  logic   [ LANE_W-1:0] partial;  // remainder magnitude
  logic   [ LANE_W-1:0] quotient;
  logic   [  POS_W-1:0] pos;
  logic   [ ITER_W-1:0] iters;

  // SETUP
  logic   [ LANE_W-1:0] x;
  logic   [ LANE_W-1:0] d;
  logic                 x_neg;
  logic                 d_neg;
  logic   [   LZ_W-1:0] lz;
  logic   [   LZ_W-1:0] bits;
  logic   [ ITER_W-1:0] need;
  logic   [  REM_W-1:0] d_wide;

  always_comb begin
    x      = element(dividend_word, sew, sign_mode);
    d      = element(divisor_word, sew, sign_mode);
    x_neg  = sign_mode && x[LANE_W-1];
    d_neg  = sign_mode && d[LANE_W-1];
    // A negative dividend counts its leading ones, which can be one more than
    // the leading zeros of its magnitude, so one bit is added back.
    lz     = leading_zeros(x_neg ? ~x : x);
    bits   = LZ_W'(LANE_W) - lz + LZ_W'(x_neg);
    need   = ITER_W'((bits + 1'b1) >> 1);
    d_wide = {{3{d_neg}}, d};
  end

  // ITERATION
  logic [REM_W-1:0] trial_in;
  logic [REM_W-1:0] trial_one;
  logic [REM_W-1:0] trial_two;
  logic [REM_W-1:0] trial_three;
  logic [      1:0] digit;
  /* verilator lint_off UNUSEDSIGNAL */  // guard bits of the kept remainder
  logic [REM_W-1:0] trial_keep;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    trial_in = REM_W'({partial, magnitude[pos+:2]});
    trial_one = trial_in + (divisor_neg ? divisor_one : ~divisor_one) + REM_W'(!divisor_neg);
    trial_two = trial_in + (divisor_neg ? divisor_one << 1 : ~(divisor_one << 1)) +
        REM_W'(!divisor_neg);
    trial_three = trial_in + (divisor_neg ? divisor_three : ~divisor_three) + REM_W'(!divisor_neg);
    if (!trial_three[REM_W-1]) begin
      digit      = 2'd3;
      trial_keep = trial_three;
    end else if (!trial_two[REM_W-1]) begin
      digit      = 2'd2;
      trial_keep = trial_two;
    end else if (!trial_one[REM_W-1]) begin
      digit      = 2'd1;
      trial_keep = trial_one;
    end else begin
      digit      = 2'd0;
      trial_keep = trial_in;
    end
  end

  // FINISH
  logic [LANE_W-1:0] quotient_out;
  logic [LANE_W-1:0] remainder_out;
  logic [LANE_W-1:0] value;
  logic [LANE_W-1:0] placed;

  always_comb begin
    quotient_out  = quotient_neg ? -quotient : quotient;
    remainder_out = remainder_neg ? -partial : partial;
    if (by_zero) begin
      quotient_out  = '1;
      remainder_out = x;
    end
    value = rem_mode ? remainder_out : quotient_out;
    unique case (sew)
      2'd0: placed = {value[7:0], result_word[LANE_W-1:8]};
      2'd1: placed = {value[15:0], result_word[LANE_W-1:16]};
      2'd2: placed = LANE_W'({value[31:0], result_word} >> 32);
      default: placed = value;
    endcase
  end

  // SEQUENCE
  logic advance;

  assign advance = (state == ST_FINISH) || (state == ST_SETUP && !active_word[0]);

  always_ff @(posedge clk_i) begin
    if (rst_i || kill_i) begin
      state <= ST_IDLE;
    end else if (start_i) begin
      state <= ST_SETUP;
    end else if (advance) begin
      state <= (left == COUNT_W'(1)) ? ST_IDLE : ST_SETUP;
    end else if (state == ST_SETUP) begin
      state <= (d == '0 || need == '0) ? ST_FINISH : ST_ITER;
    end else if (state == ST_ITER && iters == ITER_W'(1)) begin
      state <= ST_FINISH;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      sew           <= sew_i;
      sign_mode     <= signed_i;
      rem_mode      <= rem_i;
      dividend_word <= dividend_i;
      divisor_word  <= divisor_i;
      active_word   <= active_i;
      left          <= COUNT_W'(LANE_B >> sew_i);
    end else if (advance) begin
      dividend_word <= drop_element(dividend_word, sew);
      divisor_word  <= drop_element(divisor_word, sew);
      active_word   <= active_word >> (1 << sew);
      result_word   <= placed;
      left          <= left - 1'b1;
    end

    if (state == ST_SETUP) begin
      magnitude     <= x_neg ? -x : x;
      divisor_one   <= d_wide;
      divisor_three <= d_wide + (d_wide << 1);
      divisor_neg   <= d_neg;
      quotient_neg  <= x_neg ^ d_neg;
      remainder_neg <= x_neg;
      by_zero       <= (d == '0);
      partial       <= '0;
      quotient      <= '0;
      pos           <= POS_W'({need, 1'b0} - 2'd2);
      iters         <= need;
    end else if (state == ST_ITER) begin
      partial  <= trial_keep[LANE_W-1:0];
      quotient <= {quotient[LANE_W-3:0], digit};
      pos      <= pos - POS_W'(2);
      iters    <= iters - 1'b1;
    end
  end

  assign busy_o   = (state != ST_IDLE);
  assign result_o = result_word;

endmodule
