// Fused multiply-add lane of one 64-bit word: one FP64 or two FP32 operations.
module pv_fpu_fma
  import pv_pkg::*;
  import pv_fpu_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_i,
    input  logic        valid_i,
    input  logic        fp64_i,
    input  logic [ 2:0] rm_i,
    input  logic        neg_prod_i,
    input  logic        neg_add_i,
    input  logic [63:0] a_i,
    input  logic [63:0] b_i,
    input  logic [63:0] c_i,
    input  logic        no_add_i,
    input  logic [ 1:0] en_i,
    output logic        valid_o,
    output logic [63:0] result_o,
    output logic [ 4:0] flags_o
);

  logic [63:0] result_single;
  logic [63:0] result_double;
  logic [ 4:0] single_flags  [2];
  logic [ 1:0] single_valid;
  logic [ 4:0] double_flags;
  logic        double_valid;

  // SINGLE PRECISION HALVES
  for (genvar h = 0; h < 2; h++) begin : g_single
    if (h == 0 || HAS_FP64) begin : g_on
      pv_fpu_fma_core #(
          .EXP_W(8),
          .MAN_W(23)
      ) u_core (
          .clk_i     (clk_i),
          .rst_i     (rst_i),
          .valid_i   (valid_i && !fp64_i && en_i[h]),
          .rm_i      (rm_i),
          .neg_prod_i(neg_prod_i),
          .neg_add_i (neg_add_i),
          .no_add_i  (no_add_i),
          .a_i       (unpack_s(a_i[32*h+:32])),
          .b_i       (unpack_s(b_i[32*h+:32])),
          .c_i       (unpack_s(c_i[32*h+:32])),
          .valid_o   (single_valid[h]),
          .result_o  (result_single[32*h+:32]),
          .flags_o   (single_flags[h])
      );
    end else begin : g_off
      assign single_valid[h] = 1'b0;
      assign result_single[32*h+:32] = '0;
      assign single_flags[h] = '0;
    end
  end

  // DOUBLE PRECISION

  if (HAS_FP64) begin : g_double
    pv_fpu_fma_core #(
        .EXP_W(11),
        .MAN_W(52)
    ) u_core (
        .clk_i     (clk_i),
        .rst_i     (rst_i),
        .valid_i   (valid_i && fp64_i && en_i[0]),
        .rm_i      (rm_i),
        .neg_prod_i(neg_prod_i),
        .neg_add_i (neg_add_i),
        .no_add_i  (no_add_i),
        .a_i       (unpack_d(a_i)),
        .b_i       (unpack_d(b_i)),
        .c_i       (unpack_d(c_i)),
        .valid_o   (double_valid),
        .result_o  (result_double),
        .flags_o   (double_flags)
    );
  end else begin : g_no_double
    assign double_valid  = 1'b0;
    assign result_double = '0;
    assign double_flags  = '0;

    logic unused_high;
    assign unused_high = ^{a_i[63:32], b_i[63:32], c_i[63:32], en_i[1]};
  end

  // OUTPUT
  logic [FMA_LATENCY-1:0] valid_pipe;
  logic [FMA_LATENCY-1:0] fp64_pipe;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[FMA_LATENCY-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) fp64_pipe <= {fp64_pipe[FMA_LATENCY-2:0], fp64_i};

  assign valid_o  = valid_pipe[FMA_LATENCY-1];
  assign result_o = fp64_pipe[FMA_LATENCY-1] ? result_double : result_single;
  assign flags_o  = double_flags | single_flags[0] | single_flags[1];

  // Core valids only gate their own flags
  logic unused_valid;
  assign unused_valid = ^{single_valid, double_valid};

endmodule
