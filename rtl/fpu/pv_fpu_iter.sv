// Divide and square root of the enabled elements of one lane word, one element at a time.
module pv_fpu_iter
  import pv_pkg::*;
  import pv_fpu_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_i,
    input  logic              kill_i,
    input  logic              load_i,
    input  logic              sqrt_i,
    input  logic              fp64_i,
    input  logic [       2:0] rm_i,
    input  logic [LANE_W-1:0] a_i,
    input  logic [LANE_W-1:0] b_i,
    input  logic [       1:0] en_i,
    output logic              done_o,
    output logic [LANE_W-1:0] result_o,
    output logic [       4:0] flags_o
);

  // GROUP STATE
  logic [63:0] a;
  logic [63:0] b;
  logic        sqrt;
  logic        fp64;
  logic [ 2:0] rm;
  logic [ 1:0] pending;  // halves still to compute
  logic        issued;  // the element of the lowest pending half is in the block
  logic [63:0] result;
  logic [ 4:0] flags;
  logic        half;
  logic        in_ready;
  logic        out_valid;
  logic [63:0] block_result;
  logic [ 4:0] block_flags;

  assign half = !pending[0];

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pending <= '0;
      issued  <= 1'b0;
    end else if (kill_i) begin
      pending <= '0;
      issued  <= 1'b0;
    end else if (load_i) begin
      pending <= fp64_i ? {1'b0, en_i[0]} : en_i & 2'(HALVES == 2 ? 3 : 1);
      issued  <= 1'b0;
    end else begin
      if (pending != '0 && !issued && in_ready) issued <= 1'b1;
      if (out_valid) begin
        issued        <= 1'b0;
        pending[half] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      a      <= 64'(a_i);
      b      <= 64'(b_i);
      sqrt   <= sqrt_i;
      fp64   <= fp64_i;
      rm     <= rm_i;
      result <= '0;
      flags  <= '0;
    end else if (out_valid) begin
      if (fp64) result <= block_result;
      else result[32*half+:32] <= block_result[31:0];
      flags <= flags | block_flags;
    end
  end

  // ITERATIVE BLOCK
  pv_fpu_divsqrt u_divsqrt (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .kill_i     (kill_i),
      .in_valid_i (pending != '0 && !issued && !kill_i && !load_i),
      .in_ready_o (in_ready),
      .sqrt_i     (sqrt),
      .fp64_i     (fp64),
      .rm_i       (rm),
      .a_i        (fp64 ? a : {32'd0, a[32*half+:32]}),
      .b_i        (fp64 ? b : {32'd0, b[32*half+:32]}),
      .out_valid_o(out_valid),
      .out_ready_i(1'b1),
      .result_o   (block_result),
      .flags_o    (block_flags)
  );

  assign done_o   = (pending == '0) && !issued;
  assign result_o = result[LANE_W-1:0];
  assign flags_o  = flags;

  if (LANE_W < 64) begin : g_narrow_lane
    logic unused_high;
    assign unused_high = ^result[63:LANE_W];
  end

endmodule
