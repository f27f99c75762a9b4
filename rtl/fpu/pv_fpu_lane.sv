// One lane of the floating-point datapath: FMA cores and the simple operations.
module pv_fpu_lane
  import pv_pkg::*;
  import pv_fpu_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_i,
    input  logic                   valid_i,
    input  fp_class_e              cls_i,
    input  misc_op_e               fop_i,
    input  logic                   fp64_i,
    input  logic      [       2:0] rm_i,
    input  logic                   neg_prod_i,
    input  logic                   neg_add_i,
    input  logic                   no_add_i,
    input  logic      [LANE_W-1:0] a_i,
    input  logic      [LANE_W-1:0] b_i,
    input  logic      [LANE_W-1:0] c_i,
    input  logic      [       2:0] narrow_i,    // a, b, c hold FP32 values to widen
    input  logic      [LANE_W-1:0] x_i,
    input  logic      [LANE_W-1:0] y_i,
    input  logic      [       1:0] mask_i,
    input  logic      [       1:0] en_i,
    input  logic      [       4:0] cvt_op_i,
    input  logic      [       1:0] sew_i,
    input  logic      [       7:0] byte_en_i,
    input  logic                   rsqrt_i,
    output logic      [LANE_W-1:0] result_o,
    output logic      [       1:0] cmp_o,
    output logic      [       4:0] flags_o
);

  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] c;
  logic [63:0] x;
  logic [63:0] y;
  logic        fma_valid;
  logic [63:0] single_result;
  logic [ 4:0] single_flags  [2];
  logic [63:0] double_result;
  logic [ 4:0] double_flags;
  logic [63:0] misc_result;
  logic [ 4:0] misc_flags;

  assign a         = 64'(a_i);
  assign b         = 64'(b_i);
  assign c         = 64'(c_i);
  assign x         = 64'(x_i);
  assign y         = 64'(y_i);
  assign fma_valid = valid_i && (cls_i == CLS_FMA);

  // PV-E lanes carry FP32 only, so the upper operand halves are unused there
  logic unused_upper;
  assign unused_upper = ^{a[63:32], b[63:32], c[63:32]};

  // SINGLE PRECISION
  for (genvar h = 0; h < HALVES; h++) begin : g_single
    logic unused_valid;

    pv_fpu_fma_core #(
        .EXP_W(8),
        .MAN_W(23)
    ) u_core (
        .clk_i     (clk_i),
        .rst_i     (rst_i),
        .valid_i   (fma_valid && !fp64_i && en_i[h]),
        .rm_i      (rm_i),
        .neg_prod_i(neg_prod_i),
        .neg_add_i (neg_add_i),
        .no_add_i  (no_add_i),
        .a_i       (unpack_s(a[32*h+:32])),
        .b_i       (unpack_s(b[32*h+:32])),
        .c_i       (unpack_s(c[32*h+:32])),
        .valid_o   (unused_valid),
        .result_o  (single_result[32*h+:32]),
        .flags_o   (single_flags[h])
    );
  end

  if (HALVES == 1) begin : g_one_half
    assign single_result[63:32] = '0;
    assign single_flags[1]      = '0;
  end

  // DOUBLE PRECISION
  if (HAS_FP64) begin : g_double
    fpd_t a_double;
    fpd_t b_double;
    fpd_t c_double;
    logic unused_valid;

    assign a_double = narrow_i[0] ? widen_s(a[31:0]) : unpack_d(a);
    assign b_double = narrow_i[1] ? widen_s(b[31:0]) : unpack_d(b);
    assign c_double = narrow_i[2] ? widen_s(c[31:0]) : unpack_d(c);

    pv_fpu_fma_core #(
        .EXP_W(11),
        .MAN_W(52)
    ) u_core (
        .clk_i     (clk_i),
        .rst_i     (rst_i),
        .valid_i   (fma_valid && fp64_i && en_i[0]),
        .rm_i      (rm_i),
        .neg_prod_i(neg_prod_i),
        .neg_add_i (neg_add_i),
        .no_add_i  (no_add_i),
        .a_i       (a_double),
        .b_i       (b_double),
        .c_i       (c_double),
        .valid_o   (unused_valid),
        .result_o  (double_result),
        .flags_o   (double_flags)
    );
  end else begin : g_no_double
    logic unused_narrow;
    assign unused_narrow = ^narrow_i;
    assign double_result = '0;
    assign double_flags  = '0;
  end

  // SIMPLE OPERATIONS
  pv_fpu_misc u_misc (
      .clk_i   (clk_i),
      .fop_i   (fop_i),
      .fp64_i  (fp64_i),
      .x_i     (x),
      .y_i     (y),
      .mask_i  (mask_i),
      .en_i    (en_i & {2{valid_i && (cls_i == CLS_MISC)}}),
      .result_o(misc_result),
      .cmp_o   (cmp_o),
      .flags_o (misc_flags)
  );

  // CONVERSIONS
  // The block takes three cycles, one register brings it to the FMA latency.
  logic [63:0] cvt_result;
  logic [ 4:0] cvt_flags;
  logic [63:0] cvt_result_q;
  logic [ 4:0] cvt_flags_q;
  logic        unused_cvt_valid;

  if (FP_BLOCKS_PRESENT[FP_BLOCK_CVT]) begin : g_cvt
    pv_fpu_cvt u_cvt (
        .clk_i   (clk_i),
        .rst_i   (rst_i),
        .valid_i (valid_i && (cls_i == CLS_CVT)),
        .op_i    (cvt_op_i),
        .sew_i   (sew_i),
        .rm_i    (rm_i),
        .a_i     (x),
        .en_i    (byte_en_i),
        .valid_o (unused_cvt_valid),
        .result_o(cvt_result),
        .flags_o (cvt_flags)
    );
  end else begin : g_no_cvt
    logic unused_cvt;
    assign unused_cvt       = ^{cvt_op_i, sew_i, byte_en_i};
    assign unused_cvt_valid = 1'b0;
    assign cvt_result       = '0;
    assign cvt_flags        = '0;
  end

  always_ff @(posedge clk_i) begin
    cvt_result_q <= cvt_result;
    cvt_flags_q  <= cvt_flags;
  end

  // ESTIMATES
  // The block takes two cycles, two registers bring it to the FMA latency.
  logic [63:0]       rec7_result;
  logic [ 4:0]       rec7_flags;
  logic [ 1:0][63:0] rec7_result_q;
  logic [ 1:0][ 4:0] rec7_flags_q;
  logic              unused_rec7_valid;

  if (FP_BLOCKS_PRESENT[FP_BLOCK_REC7]) begin : g_rec7
    pv_fpu_rec7 u_rec7 (
        .clk_i   (clk_i),
        .rst_i   (rst_i),
        .valid_i (valid_i && (cls_i == CLS_REC7)),
        .rsqrt_i (rsqrt_i),
        .fp64_i  (fp64_i),
        .rm_i    (rm_i),
        .a_i     (x),
        .en_i    (en_i),
        .valid_o (unused_rec7_valid),
        .result_o(rec7_result),
        .flags_o (rec7_flags)
    );
  end else begin : g_no_rec7
    logic unused_rec7;
    assign unused_rec7       = rsqrt_i;
    assign unused_rec7_valid = 1'b0;
    assign rec7_result       = '0;
    assign rec7_flags        = '0;
  end

  always_ff @(posedge clk_i) begin
    rec7_result_q <= {rec7_result_q[0], rec7_result};
    rec7_flags_q  <= {rec7_flags_q[0], rec7_flags};
  end

  // RESULT SELECT
  fp_class_e [FMA_LATENCY-1:0] cls_pipe;
  logic      [FMA_LATENCY-1:0] fp64_pipe;
  logic      [           63:0] result;

  always_ff @(posedge clk_i) begin
    cls_pipe  <= {cls_pipe[FMA_LATENCY-2:0], cls_i};
    fp64_pipe <= {fp64_pipe[FMA_LATENCY-2:0], fp64_i};
  end

  always_comb begin
    if (cls_pipe[FMA_LATENCY-1] == CLS_MISC) result = misc_result;
    else if (cls_pipe[FMA_LATENCY-1] == CLS_CVT) result = cvt_result_q;
    else if (cls_pipe[FMA_LATENCY-1] == CLS_REC7) result = rec7_result_q[1];
    else if (fp64_pipe[FMA_LATENCY-1]) result = double_result;
    else result = single_result;
  end

  assign result_o = result[LANE_W-1:0];
  assign flags_o = misc_flags | cvt_flags_q | rec7_flags_q[1] | double_flags | single_flags[0] |
      single_flags[1];

  if (LANE_W < 64) begin : g_narrow_lane
    logic unused_high;
    assign unused_high = ^result[63:LANE_W];
  end

endmodule
