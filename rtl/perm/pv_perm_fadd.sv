// Lane adder of the FP reductions, one FP64 or two FP32 operations per cycle.
module pv_perm_fadd
  import pv_pkg::*;
  import pv_perm_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_i,
    input  logic                  valid_i,
    input  logic                  fp64_i,
    input  fadd_op_e              op_i,
    input  logic     [       2:0] rm_i,
    input  logic     [LANE_W-1:0] a_i,
    input  logic     [HALVES-1:0] a_present_i,
    input  logic     [LANE_W-1:0] b_i,
    input  logic     [HALVES-1:0] b_present_i,
    output logic                  valid_o,
    output logic     [LANE_W-1:0] result_o,
    output logic     [HALVES-1:0] present_o,
    output logic     [       4:0] flags_o
);

  // FP32 HALVES
  logic [HALVES-1:0]       single_valid;
  logic [HALVES-1:0][31:0] single_result;
  logic [HALVES-1:0]       single_present;
  logic [HALVES-1:0][ 4:0] single_flags;

  for (genvar h = 0; h < HALVES; h++) begin : g_single
    pv_perm_fadd_core #(
        .EXP_W(8),
        .MAN_W(23)
    ) u_core (
        .clk_i      (clk_i),
        .rst_i      (rst_i),
        .valid_i    (valid_i && !fp64_i),
        .op_i       (op_i),
        .rm_i       (rm_i),
        .a_i        (a_i[32*h+:32]),
        .a_present_i(a_present_i[h]),
        .b_i        (b_i[32*h+:32]),
        .b_present_i(b_present_i[h]),
        .valid_o    (single_valid[h]),
        .result_o   (single_result[h]),
        .present_o  (single_present[h]),
        .flags_o    (single_flags[h])
    );
  end

  // FP64
  if (HAS_FP64) begin : g_double
    logic        double_valid;
    logic [63:0] double_result;
    logic        double_present;
    logic [ 4:0] double_flags;

    pv_perm_fadd_core #(
        .EXP_W(11),
        .MAN_W(52)
    ) u_core (
        .clk_i      (clk_i),
        .rst_i      (rst_i),
        .valid_i    (valid_i && fp64_i),
        .op_i       (op_i),
        .rm_i       (rm_i),
        .a_i        (a_i[63:0]),
        .a_present_i(a_present_i[0]),
        .b_i        (b_i[63:0]),
        .b_present_i(b_present_i[0]),
        .valid_o    (double_valid),
        .result_o   (double_result),
        .present_o  (double_present),
        .flags_o    (double_flags)
    );

    always_comb begin
      valid_o   = double_valid || (|single_valid);
      result_o  = double_valid ? LANE_W'(double_result) : single_result;
      present_o = double_valid ? HALVES'(double_present) : single_present;
      flags_o   = double_valid ? double_flags : single_flags[0] | single_flags[HALVES-1];
    end
  end else begin : g_single_only
    logic unused_fp64;
    assign unused_fp64 = fp64_i;

    always_comb begin
      valid_o   = single_valid[0];
      result_o  = single_result;
      present_o = single_present;
      flags_o   = single_flags[0];
    end
  end

endmodule
