// Spread network that widens one part of an element group to lane element width.
module pv_alu_spread
  import pv_pkg::*;
(
    input  logic [DLEN-1:0] data_i,
    input  logic [     1:0] lew_i,     // lane element width, log2 bytes
    input  logic [     1:0] factor_i,  // log2 of lane width over source width
    input  logic [     2:0] part_i,    // which 1/2^factor of the group
    input  logic            signed_i,
    output logic [DLEN-1:0] data_o
);

  logic [3:0][3:0][DLEN-1:0] option;

  for (genvar ew = 0; ew < 4; ew++) begin : g_ew
    for (genvar factor = 0; factor < 4; factor++) begin : g_factor
      localparam int DstW = 8 << ew;
      localparam int SrcW = DstW >> factor;
      localparam int Count = DLEN / DstW;
      localparam int PartW = DLEN >> factor;

      if (factor == 0 && DstW <= LANE_W) begin : g_same
        assign option[ew][factor] = data_i;
      end else if (factor <= ew && DstW <= LANE_W) begin : g_spread
        logic [     2:0] part;
        logic [DLEN-1:0] source;

        assign part   = part_i & 3'((1 << factor) - 1);
        assign source = data_i >> (int'(part) * PartW);

        for (genvar j = 0; j < Count; j++) begin : g_elem
          assign option[ew][factor][j*DstW+:DstW] = {
            {(DstW - SrcW) {signed_i & source[j*SrcW+SrcW-1]}}, source[j*SrcW+:SrcW]
          };
        end
      end else begin : g_none
        assign option[ew][factor] = '0;
      end
    end
  end

  assign data_o = option[lew_i][factor_i];

endmodule
