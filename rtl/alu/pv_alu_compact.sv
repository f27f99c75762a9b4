// Compact network that keeps the low half of every lane element.
module pv_alu_compact
  import pv_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // high halves are dropped
    input  logic [  DLEN-1:0] data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [       1:0] lew_i,   // lane element width, log2 bytes, 1 to 3
    output logic [DLEN/2-1:0] data_o
);

  logic [3:0][DLEN/2-1:0] option;

  assign option[0] = '0;

  for (genvar ew = 1; ew < 4; ew++) begin : g_ew
    localparam int WideW = 8 << ew;
    localparam int HalfW = WideW / 2;
    localparam int Count = DLEN / WideW;

    if (WideW <= LANE_W) begin : g_on
      for (genvar j = 0; j < Count; j++) begin : g_elem
        assign option[ew][j*HalfW+:HalfW] = data_i[j*WideW+:HalfW];
      end
    end else begin : g_off
      assign option[ew] = '0;
    end
  end

  assign data_o = option[lew_i];

endmodule
