// One error log source.
interface pv_err_if;
  import pv_pkg::*;

  logic     valid;
  logic     ready;
  err_rec_t rec;

  modport src(output valid, output rec, input ready);
  modport log(input valid, input rec, output ready);
endinterface
