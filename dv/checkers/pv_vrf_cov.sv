// Cover points of register-file errors on each physical copy.
module pv_vrf_cov
  import pv_pkg::*;
(
    input logic            clk_i,
    input logic            rst_i,
    input logic            logged,
    input err_kind_e       kind,
    input logic      [2:0] copy    // read ports 0 to 2, write-merge 3, mask 4
);

  // ECC EVENTS BY COPY
  covergroup cg_vrf_ecc @(posedge clk_i);
    cp_kind: coverpoint kind iff (!rst_i && logged) {
      bins single = {ERR_ECC_CORR};
      bins double = {ERR_ECC_UNCORR};
      bins scrub_single = {ERR_SCRUB_CORR};
      bins scrub_double = {ERR_SCRUB_UNC};
    }
    cp_copy: coverpoint copy iff (!rst_i && logged) {
      bins port0 = {3'd0};
      bins port1 = {3'd1};
      bins port2 = {3'd2};
      bins merge = {3'd3};
      bins mask = {3'd4};
    }
    x_kind_copy: cross cp_kind, cp_copy;
  endgroup

  cg_vrf_ecc u_ecc = new();

endmodule

bind pv_vrf pv_vrf_cov u_vrf_cov (
    .clk_i (clk_i),
    .rst_i (rst_i),
    .logged(err.valid && err.ready),
    .kind  (err.rec.kind),
    .copy  (err.rec.addr[2:0])
);
