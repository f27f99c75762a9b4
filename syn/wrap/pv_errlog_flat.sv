// Flat-port wrapper that lets the error log be synthesized and timed alone.
module pv_errlog_flat
  import pv_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_i,
    // SOURCES
    input  logic                vrf_valid_i,
    input  err_rec_t            vrf_rec_i,
    output logic                vrf_ready_o,
    input  logic                lsu_valid_i,
    input  err_rec_t            lsu_rec_i,
    output logic                lsu_ready_o,
    input  logic                mem_valid_i,
    input  err_rec_t            mem_rec_i,
    output logic                mem_ready_o,
    // CSR ACCESS
    input  logic                csr_valid_i,
    input  logic     [    11:0] csr_addr_i,
    input  logic                csr_wen_i,
    input  logic     [XLEN-1:0] csr_wdata_i,
    output logic                csr_hit_o,
    output logic     [XLEN-1:0] csr_rdata_o,
    output logic                err_irq_o
);
  // INTERFACES
  pv_err_if src_vrf ();
  pv_err_if src_lsu ();
  pv_err_if src_mem ();
  pv_csr_if csr ();

  // FLAT PORTS
  assign src_vrf.valid = vrf_valid_i;
  assign src_vrf.rec = vrf_rec_i;
  assign vrf_ready_o = src_vrf.ready;
  assign src_lsu.valid = lsu_valid_i;
  assign src_lsu.rec = lsu_rec_i;
  assign lsu_ready_o = src_lsu.ready;
  assign src_mem.valid = mem_valid_i;
  assign src_mem.rec = mem_rec_i;
  assign mem_ready_o = src_mem.ready;
  assign csr.valid = csr_valid_i;
  assign csr.addr = csr_addr_i;
  assign csr.wen = csr_wen_i;
  assign csr.wdata = csr_wdata_i;
  assign csr_hit_o = csr.hit;
  assign csr_rdata_o = csr.rdata;

  pv_errlog u_errlog (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .src_vrf  (src_vrf),
      .src_lsu  (src_lsu),
      .src_mem  (src_mem),
      .csr      (csr),
      .err_irq_o(err_irq_o)
  );

endmodule
