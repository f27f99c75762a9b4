// Translation requests of the address pipeline, answered in order.
//
// One request covers bytes of one 4 KiB page. PV-A answers from the micro-TLB
// or the host MMU, PV-E from its range checks.
interface pv_xlate_if;
  import pv_pkg::*;

  logic                    req_valid;
  logic                    req_ready;
  logic       [  VA_W-1:0] req_vaddr;
  logic       [       7:0] req_bytes;  // bytes from req_vaddr, 1 to 128, within the page
  logic                    req_store;
  logic       [SLOT_W-1:0] req_slot;

  logic                    rsp_valid;
  logic                    rsp_ready;
  logic       [  PA_W-1:0] rsp_paddr;
  mmu_fault_e              rsp_fault;

  modport lsu(
      output req_valid,
      output req_vaddr,
      output req_bytes,
      output req_store,
      output req_slot,
      input req_ready,
      input rsp_valid,
      input rsp_paddr,
      input rsp_fault,
      output rsp_ready
  );
  modport xlate(
      input req_valid,
      input req_vaddr,
      input req_bytes,
      input req_store,
      input req_slot,
      output req_ready,
      output rsp_valid,
      output rsp_paddr,
      output rsp_fault,
      input rsp_ready
  );
  modport mon(
      input req_valid,
      input req_vaddr,
      input req_bytes,
      input req_store,
      input req_slot,
      input req_ready,
      input rsp_valid,
      input rsp_paddr,
      input rsp_fault,
      input rsp_ready
  );
endinterface
