// Classify one divide or square-root operand and normalize its significand.
module pv_fpu_div_unpack #(
    parameter bit WIDE = 1'b1
) (
    input  logic        [63:0] value_i,
    input  logic               fp64_i,
    output logic               sign_o,
    output logic               zero_o,
    output logic               inf_o,
    output logic               nan_o,
    output logic               snan_o,
    output logic        [52:0] sig_o,    // leading one at bit 52 unless zero
    output logic signed [12:0] exp_o     // biased, below one for subnormals
);

  logic        fp64;
  logic [10:0] exp_field;
  logic [51:0] frac_field;
  logic        exp_max;
  logic        hidden;
  logic [52:0] raw_sig;
  logic [ 5:0] zeros;

  assign fp64 = WIDE && fp64_i;

  always_comb begin
    if (fp64) begin
      sign_o     = value_i[63];
      exp_field  = value_i[62:52];
      frac_field = value_i[51:0];
      exp_max    = &value_i[62:52];
    end else begin
      sign_o     = value_i[31];
      exp_field  = {3'b000, value_i[30:23]};
      frac_field = {value_i[22:0], 29'd0};
      exp_max    = &value_i[30:23];
    end
    hidden  = (exp_field != '0);
    raw_sig = {hidden, frac_field};

    zero_o  = !hidden && (frac_field == '0);
    inf_o   = exp_max && (frac_field == '0);
    nan_o   = exp_max && (frac_field != '0);
    snan_o  = nan_o && !frac_field[51];

    zeros   = '0;
    for (int i = 0; i < 53; i++) begin
      if (raw_sig[i]) zeros = 6'(52 - i);
    end
    sig_o = raw_sig << zeros;
    exp_o = 13'(hidden ? exp_field : 11'd1) - 13'(zeros);
  end

endmodule
