// Flat-port wrapper that lets the translation unit be synthesized and timed alone.
module pv_xlate_flat
  import pv_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_i,
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  logic       [  VA_W-1:0] req_vaddr_i,
    input  logic       [       7:0] req_bytes_i,
    input  logic                    req_store_i,
    input  logic       [SLOT_W-1:0] req_slot_i,
    output logic                    rsp_valid_o,
    input  logic                    rsp_ready_i,
    output logic       [  PA_W-1:0] rsp_paddr_o,
    output mmu_fault_e              rsp_fault_o,
    output logic                    drain_req_o,
    input  logic                    drain_lsu_done_i,
    input  logic                    drain_mem_done_i,
    output logic                    mmu_req_valid_o,
    input  logic                    mmu_req_ready_i,
    output logic       [ VPN_W-1:0] mmu_req_vpn_o,
    output logic                    mmu_req_store_o,
    input  logic                    mmu_rsp_valid_i,
    input  logic       [ PPN_W-1:0] mmu_rsp_ppn_i,
    input  logic       [       1:0] mmu_rsp_size_i,
    input  logic       [       1:0] mmu_rsp_fault_i,
    input  logic                    sfence_req_i,
    input  logic       [       1:0] sfence_kind_i,
    input  logic       [      15:0] sfence_asid_i,
    input  logic       [ VPN_W-1:0] sfence_vpn_i,
    output logic                    sfence_ack_o
);
  // INTERFACES
  pv_xlate_if xl ();
  pv_sdrain_if sdrain ();

  // FLAT PORTS
  assign xl.req_valid = req_valid_i;
  assign req_ready_o = xl.req_ready;
  assign xl.req_vaddr = req_vaddr_i;
  assign xl.req_bytes = req_bytes_i;
  assign xl.req_store = req_store_i;
  assign xl.req_slot = req_slot_i;
  assign rsp_valid_o = xl.rsp_valid;
  assign xl.rsp_ready = rsp_ready_i;
  assign rsp_paddr_o = xl.rsp_paddr;
  assign rsp_fault_o = xl.rsp_fault;
  assign drain_req_o = sdrain.req;
  assign sdrain.lsu_done = drain_lsu_done_i;
  assign sdrain.mem_done = drain_mem_done_i;

  pv_xlate u_xlate (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .xl             (xl),
      .sdrain         (sdrain),
      .mmu_req_valid_o(mmu_req_valid_o),
      .mmu_req_ready_i(mmu_req_ready_i),
      .mmu_req_vpn_o  (mmu_req_vpn_o),
      .mmu_req_store_o(mmu_req_store_o),
      .mmu_rsp_valid_i(mmu_rsp_valid_i),
      .mmu_rsp_ppn_i  (mmu_rsp_ppn_i),
      .mmu_rsp_size_i (mmu_rsp_size_i),
      .mmu_rsp_fault_i(mmu_rsp_fault_i),
      .sfence_req_i   (sfence_req_i),
      .sfence_kind_i  (sfence_kind_i),
      .sfence_asid_i  (sfence_asid_i),
      .sfence_vpn_i   (sfence_vpn_i),
      .sfence_ack_o   (sfence_ack_o)
  );

endmodule
