// Iterative divider for one element group, one divider lane per register-file lane.
module pv_div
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
    input  logic [  DLEN-1:0] dividend_i,
    input  logic [  DLEN-1:0] divisor_i,
    input  logic [DLEN_B-1:0] active_i,
    output logic              busy_o,
    output logic              done_o,
    output logic [  DLEN-1:0] result_o
);

  logic [LANES-1:0] lane_busy;
  logic             running;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    pv_div_lane u_lane (
        .clk_i     (clk_i),
        .rst_i     (rst_i),
        .start_i   (start_i),
        .kill_i    (kill_i),
        .sew_i     (sew_i),
        .signed_i  (signed_i),
        .rem_i     (rem_i),
        .dividend_i(dividend_i[l*LANE_W+:LANE_W]),
        .divisor_i (divisor_i[l*LANE_W+:LANE_W]),
        .active_i  (active_i[l*LANE_B+:LANE_B]),
        .busy_o    (lane_busy[l]),
        .result_o  (result_o[l*LANE_W+:LANE_W])
    );
  end

  // A lane goes busy in the cycle after the start, so the group is done once
  // it has run at least one cycle and every lane is back to idle.
  always_ff @(posedge clk_i) begin
    if (rst_i || kill_i) running <= 1'b0;
    else if (start_i) running <= 1'b1;
    else if (done_o) running <= 1'b0;
  end

  assign done_o = running && !start_i && (lane_busy == '0);
  assign busy_o = running;

endmodule
