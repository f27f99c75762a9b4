// Mask read ports on the register file's own copy of v0, one per functional unit.
//
// Timed like a read port: presented in the cycle after the grant, answered in
// the next cycle. A request for element e returns bits e to e+MASK_W-1 of v0,
// with bits past VLEN read as zero. The copy follows every write, restore and
// correction of v0 presented in the cycle before the request or earlier.
interface pv_mask_if;
  import pv_pkg::*;

  logic [NUM_FU-1:0]             req_valid;
  logic [NUM_FU-1:0][ELEM_W-1:0] req_elem;
  logic [NUM_FU-1:0][MASK_W-1:0] rsp_mask;
  logic [NUM_FU-1:0]             rsp_poison;

  modport seq(output req_valid, output req_elem, input rsp_mask, input rsp_poison);
  modport vrf(input req_valid, input req_elem, output rsp_mask, output rsp_poison);
endinterface
