// End events of trapped or interrupted accesses, passed to the testbench.
module pv_trim_mon
  import pv_pkg::*;
(
    input logic             clk_i,
    input logic             rst_i,
    input logic             trim_end_valid,
    input logic [TAG_W-1:0] trim_end_tag
);

  import "DPI-C" function void pv_trim_mon_end(input int tag);

  always_ff @(posedge clk_i) begin
    if (!rst_i && trim_end_valid) pv_trim_mon_end(int'(trim_end_tag));
  end

endmodule

`ifdef PV_BUILD_E
bind pv_vpu_e pv_trim_mon u_pv_trim_mon (
    .clk_i         (clk_i),
    .rst_i         (rst_i),
    .trim_end_valid(trim_end_valid),
    .trim_end_tag  (trim_end_tag)
);
`else
bind pv_vpu_a pv_trim_mon u_pv_trim_mon (
    .clk_i         (clk_i),
    .rst_i         (rst_i),
    .trim_end_valid(trim_end_valid),
    .trim_end_tag  (trim_end_tag)
);
`endif
