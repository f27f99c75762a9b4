// One-read one-write register-file array with a registered read.
//
// The read address is sampled at the clock edge and the word appears in the
// next cycle. A read of the word being written in the same cycle returns the
// old contents. flip_bit() and peek() are testbench hooks, callable through
// the hierarchy or as DPI exports, and are the only code here that is not
// synthesizable.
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

endmodule
