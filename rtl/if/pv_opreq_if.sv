// Operand read requests of one functional unit and their data.
//
// A request names up to three register groups and optionally a run of v0 mask
// bits. The sequencer grants all of it or none of it in the request cycle, after
// the read-after-write check against older slots and bank arbitration. Data
// returns exactly RD_LAT cycles after the grant and cannot be stalled.
interface pv_opreq_if;
  import pv_pkg::*;

  localparam int NOPS = 3;

  // REQUEST
  logic                         req_valid;
  logic                         req_grant;
  logic [SLOT_W-1:0]            req_slot;
  logic [  NOPS-1:0]            req_en;
  logic [  NOPS-1:0][GRP_W-1:0] req_grp;
  logic [  NOPS-1:0]            req_last;  // last read of this group by this slot
  logic                         req_mask_en;
  logic [ELEM_W-1:0]            req_mask_elem;  // mask bit of the first element

  // RESPONSE
  logic                         rsp_valid;
  logic [  NOPS-1:0][ DLEN-1:0] rsp_data;
  logic [  NOPS-1:0][LANES-1:0] rsp_poison;
  logic [MASK_W-1:0]            rsp_mask;
  logic                         rsp_mask_poison;

  modport fu(
      output req_valid,
      output req_slot,
      output req_en,
      output req_grp,
      output req_last,
      output req_mask_en,
      output req_mask_elem,
      input req_grant,
      input rsp_valid,
      input rsp_data,
      input rsp_poison,
      input rsp_mask,
      input rsp_mask_poison
  );
  modport seq(
      input req_valid,
      input req_slot,
      input req_en,
      input req_grp,
      input req_last,
      input req_mask_en,
      input req_mask_elem,
      output req_grant,
      output rsp_valid,
      output rsp_data,
      output rsp_poison,
      output rsp_mask,
      output rsp_mask_poison
  );
  modport mon(
      input req_valid,
      input req_slot,
      input req_en,
      input req_grp,
      input req_last,
      input req_mask_en,
      input req_mask_elem,
      input req_grant,
      input rsp_valid,
      input rsp_data,
      input rsp_poison,
      input rsp_mask,
      input rsp_mask_poison
  );
endinterface
