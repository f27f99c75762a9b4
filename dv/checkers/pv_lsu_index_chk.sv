// Assertions on the index fetch: field addresses of indexed segment accesses.
module pv_lsu_index_chk
  import pv_pkg::*;
(
    input logic            clk_i,
    input logic            rst_i,
    input logic            start_i,
    input logic            va_valid_o,
    input logic [VA_W-1:0] va_o,
    input logic            pop_i,
    input logic [     2:0] field,
    input logic [     2:0] nf,
    input logic [     3:0] field_bytes
);

  // The walk takes only an address that is there.
  pop_valid :
  assert property (@(posedge clk_i) disable iff (rst_i) pop_i |-> va_valid_o);

  field_range :
  assert property (@(posedge clk_i) disable iff (rst_i || start_i) va_valid_o |-> field <= nf);

  // The next field of a segment lies one field width above the last one.
  field_step :
  assert property (@(posedge clk_i) disable iff (rst_i || start_i)
      pop_i && field != nf |=> va_valid_o && va_o == $past(
      va_o
  ) + VA_W'($past(
      field_bytes
  )));

endmodule

bind pv_lsu_index pv_lsu_index_chk u_pv_lsu_index_chk (
    .clk_i      (clk_i),
    .rst_i      (rst_i),
    .start_i    (start_i),
    .va_valid_o (va_valid_o),
    .va_o       (va_o),
    .pop_i      (pop_i),
    .field      (field),
    .nf         (nf),
    .field_bytes(field_bytes)
);
