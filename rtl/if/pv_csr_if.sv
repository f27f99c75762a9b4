// Vector and custom CSR access, executed by the issue unit with the window empty.
//
// One access per cycle. A responder that owns addr drives hit and rdata in the
// same cycle and applies the write at the clock edge.
interface pv_csr_if;
  import pv_pkg::*;

  logic            valid;
  logic [    11:0] addr;
  logic            wen;
  logic [XLEN-1:0] wdata;  // value to write, already combined for set and clear
  logic            hit;
  logic [XLEN-1:0] rdata;

  modport master(output valid, output addr, output wen, output wdata, input hit, input rdata);
  modport slave(input valid, input addr, input wen, input wdata, output hit, output rdata);
endinterface
