// Integer and floating-point conversions of one lane word.
module pv_fpu_cvt
  import pv_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_i,
    input  logic        valid_i,
    input  logic [ 4:0] op_i,
    input  logic [ 1:0] sew_i,
    input  logic [ 2:0] rm_i,
    input  logic [63:0] a_i,
    input  logic [ 7:0] en_i,
    output logic        valid_o,
    output logic [63:0] result_o,
    output logic [ 4:0] flags_o
);

  localparam int LATENCY = 3;

  // DECODE
  localparam logic [1:0] SHAPE_WIDEN = 2'b01;
  localparam logic [1:0] SHAPE_NARROW = 2'b10;

  localparam logic [2:0] KIND_F_XU = 3'b010;
  localparam logic [2:0] KIND_F_X = 3'b011;
  localparam logic [2:0] KIND_F_F = 3'b100;
  localparam logic [2:0] KIND_ROD = 3'b101;

  logic [1:0] shape;
  logic [2:0] kind;
  logic src_float, dst_float, int_signed;
  logic [1:0] src_sew, dst_sew;
  logic wide_position;
  logic [2:0] rm;
  logic odd;

  always_comb begin
    shape = op_i[4:3];
    kind = op_i[2:0];
    src_float = !(kind == KIND_F_XU || kind == KIND_F_X);
    dst_float = (kind == KIND_F_XU) || (kind == KIND_F_X) || (kind == KIND_F_F) ||
        (kind == KIND_ROD);
    int_signed = op_i[0];
    src_sew = sew_i;
    dst_sew = sew_i;
    if (shape == SHAPE_WIDEN) dst_sew = sew_i + 2'd1;
    if (shape == SHAPE_NARROW) src_sew = sew_i + 2'd1;
    wide_position = HAS_FP64 && ((src_sew == 2'd3) || (dst_sew == 2'd3));
    rm = (kind[2:1] == 2'b11) ? 3'd1 : rm_i;
    odd = (shape == SHAPE_NARROW) && (kind == KIND_ROD);
  end

  // POSITIONS
  logic [63:0] low_result, high_result;
  logic [4:0] low_flags, high_flags;

  pv_fpu_cvt_unit #(
      .WIDE(HAS_FP64)
  ) u_low (
      .clk_i       (clk_i),
      .src_i       (a_i),
      .src_float_i (src_float),
      .src_signed_i(int_signed),
      .src_sew_i   (src_sew),
      .dst_float_i (dst_float),
      .dst_signed_i(int_signed),
      .dst_sew_i   (dst_sew),
      .rm_i        (rm),
      .odd_i       (odd),
      .result_o    (low_result),
      .flags_o     (low_flags)
  );

  if (HAS_FP64) begin : g_high
    pv_fpu_cvt_unit #(
        .WIDE(1'b0)
    ) u_high (
        .clk_i       (clk_i),
        .src_i       ({32'd0, a_i[63:32]}),
        .src_float_i (src_float),
        .src_signed_i(int_signed),
        .src_sew_i   (src_sew),
        .dst_float_i (dst_float),
        .dst_signed_i(int_signed),
        .dst_sew_i   (dst_sew),
        .rm_i        (rm),
        .odd_i       (odd),
        .result_o    (high_result),
        .flags_o     (high_flags)
    );
  end else begin : g_no_high
    assign high_result = '0;
    assign high_flags  = '0;
  end

  // CONTROL PIPELINE
  logic [LATENCY-1:0] valid_q;
  logic [LATENCY-1:0] wide_q;
  logic [1:0] enable_q[LATENCY];

  always_ff @(posedge clk_i) begin
    if (rst_i) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], valid_i};
  end

  always_ff @(posedge clk_i) begin
    wide_q <= {wide_q[LATENCY-2:0], wide_position};
    enable_q[0] <= {en_i[4] && !wide_position, en_i[0]};
    for (int i = 1; i < LATENCY; i++) enable_q[i] <= enable_q[i-1];
  end

  // Only the lowest byte of a position carries its enable
  logic unused_bits;
  assign unused_bits = ^{en_i[7:5], en_i[3:1], high_result[63:32]};

  // RESULT
  assign valid_o = valid_q[LATENCY-1];
  assign result_o = wide_q[LATENCY-1] ? low_result : {high_result[31:0], low_result[31:0]};
  assign flags_o = (valid_o && enable_q[LATENCY-1][0] ? low_flags : 5'd0) |
      (valid_o && enable_q[LATENCY-1][1] ? high_flags : 5'd0);

endmodule
