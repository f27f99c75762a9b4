// Register file read ports, three per bank, driven by the sequencer.
//
// The sequencer presents a request in the cycle after its grant. A request
// presented in cycle t reads the array in t and returns corrected data in
// t+1, so operands reach the unit RD_LAT cycles after the grant. The data
// includes every write presented on the write ports in cycle t-1 or earlier.
interface pv_vrf_rd_if;
  import pv_pkg::*;

  logic [BANKS-1:0][RD_PORTS-1:0]            req_valid;
  logic [BANKS-1:0][RD_PORTS-1:0][ROW_W-1:0] req_row;
  logic [BANKS-1:0][RD_PORTS-1:0][ DLEN-1:0] rsp_data;
  logic [BANKS-1:0][RD_PORTS-1:0][LANES-1:0] rsp_poison;

  modport seq(output req_valid, output req_row, input rsp_data, input rsp_poison);
  modport vrf(input req_valid, input req_row, output rsp_data, output rsp_poison);
endinterface
