// One-read one-write register-file array with a registered read.
//
// The read address is sampled at the clock edge and the word appears in the
// next cycle. A read of the word being written in the same cycle returns the
// old contents. With PV_RAM_MACROS defined the array is built from the PDK's
// register-file macros instead of flops. flip_bit() and peek() are testbench
// hooks, callable through the hierarchy or as DPI exports, and are the only
// code here that is not synthesizable.
module pv_common_ram_1r1w #(
    parameter  int WIDTH  = 73,
    parameter  int DEPTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

`ifdef PV_RAM_MACROS
  // MACRO ARRAY
  // Words wider than one macro are split across macros side by side. The
  // write mask is tied high because every write is a full word.
  localparam int MACRO_W = (DEPTH == 64) ? 64 : 46;
  localparam int MACROS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int WIDE_W = MACROS * MACRO_W;

  if (DEPTH == 64) begin : g_macro_64
    logic [WIDE_W-1:0] wr_wide;
    /* verilator lint_off UNUSEDSIGNAL */  // padding bits of the last macro
    logic [WIDE_W-1:0] rd_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wr_wide   = WIDE_W'(wr_data_i);
    assign rd_data_o = rd_wide[WIDTH-1:0];

    for (genvar slice = 0; slice < MACROS; slice++) begin : g_slice
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_wide[slice*MACRO_W+:MACRO_W]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_wide[slice*MACRO_W+:MACRO_W]),
          .wmask_in ({MACRO_W{1'b1}})
      );
    end
  end else if (DEPTH == 32) begin : g_macro
    logic [WIDE_W-1:0] wr_wide;
    /* verilator lint_off UNUSEDSIGNAL */  // padding bits of the last macro
    logic [WIDE_W-1:0] rd_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wr_wide   = WIDE_W'(wr_data_i);
    assign rd_data_o = rd_wide[WIDTH-1:0];

    for (genvar slice = 0; slice < MACROS; slice++) begin : g_slice
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_wide[slice*MACRO_W+:MACRO_W]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_wide[slice*MACRO_W+:MACRO_W]),
          .wmask_in ({MACRO_W{1'b1}})
      );
    end
  end else begin : g_no_macro
    $error("pv_common_ram_1r1w: no register-file macro of depth %0d", DEPTH);
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) mem[wr_addr_i] <= wr_data_i;
    if (rd_en_i) rd_data_o <= mem[rd_addr_i];
  end

`ifndef SYNTHESIS
  // TEST HOOKS
  export "DPI-C" function pv_ram_flip_bit;
  export "DPI-C" function pv_ram_peek_bit;

  function automatic void flip_bit(input int unsigned addr, input int unsigned bit_index);
    if (addr < DEPTH && bit_index < WIDTH) mem[addr][bit_index] = ~mem[addr][bit_index];
  endfunction

  function automatic logic [WIDTH-1:0] peek(input int unsigned addr);
    return (addr < DEPTH) ? mem[addr] : 'x;
  endfunction

  function automatic void pv_ram_flip_bit(input int unsigned addr, input int unsigned bit_index);
    flip_bit(addr, bit_index);
  endfunction

  function automatic bit pv_ram_peek_bit(input int unsigned addr, input int unsigned bit_index);
    return (bit_index < WIDTH) ? peek(addr) [bit_index] : 1'b0;
  endfunction
`endif
`endif

endmodule
