// Seven-bit reciprocal and reciprocal square-root estimates of one lane word.
module pv_fpu_rec7
  import pv_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_i,
    input  logic        valid_i,
    input  logic        rsqrt_i,
    input  logic        fp64_i,
    input  logic [ 2:0] rm_i,
    input  logic [63:0] a_i,
    input  logic [ 1:0] en_i,
    output logic        valid_o,
    output logic [63:0] result_o,
    output logic [ 4:0] flags_o
);

  localparam int LATENCY = 2;

  // ELEMENTS
  logic [63:0] low_result, high_result;
  logic [4:0] low_flags, high_flags;

  pv_fpu_rec7_unit #(
      .WIDE(HAS_FP64)
  ) u_low (
      .clk_i   (clk_i),
      .value_i (a_i),
      .fp64_i  (fp64_i),
      .rsqrt_i (rsqrt_i),
      .rm_i    (rm_i),
      .result_o(low_result),
      .flags_o (low_flags)
  );

  if (HAS_FP64) begin : g_high
    pv_fpu_rec7_unit #(
        .WIDE(1'b0)
    ) u_high (
        .clk_i   (clk_i),
        .value_i ({32'd0, a_i[63:32]}),
        .fp64_i  (1'b0),
        .rsqrt_i (rsqrt_i),
        .rm_i    (rm_i),
        .result_o(high_result),
        .flags_o (high_flags)
    );
  end else begin : g_no_high
    assign high_result = '0;
    assign high_flags  = '0;
  end

  // CONTROL PIPELINE
  logic [LATENCY-1:0] valid_q;
  logic [LATENCY-1:0] fp64_q;
  logic [1:0] enable_q[LATENCY];

  always_ff @(posedge clk_i) begin
    if (rst_i) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], valid_i};
  end

  always_ff @(posedge clk_i) begin
    fp64_q <= {fp64_q[LATENCY-2:0], HAS_FP64 && fp64_i};
    enable_q[0] <= {en_i[1] && !(HAS_FP64 && fp64_i), en_i[0]};
    for (int i = 1; i < LATENCY; i++) enable_q[i] <= enable_q[i-1];
  end

  logic unused_bits;
  assign unused_bits = ^high_result[63:32];

  // RESULT
  assign valid_o = valid_q[LATENCY-1];
  assign result_o = fp64_q[LATENCY-1] ? low_result : {high_result[31:0], low_result[31:0]};
  assign flags_o = (valid_o && enable_q[LATENCY-1][0] ? low_flags : 5'd0) |
      (valid_o && enable_q[LATENCY-1][1] ? high_flags : 5'd0);

endmodule
