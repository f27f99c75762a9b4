// Small flop array with every word visible and a write enable per word.
//
// flip_bit() is a testbench hook, callable through the hierarchy or as a DPI
// export, and is the only code here that is not synthesizable.
module pv_common_ram_regs #(
    parameter int WIDTH = 73,
    parameter int DEPTH = 8
) (
    input  logic                        clk_i,
    input  logic [DEPTH-1:0]            wr_en_i,
    input  logic [DEPTH-1:0][WIDTH-1:0] wr_data_i,
    output logic [DEPTH-1:0][WIDTH-1:0] data_o
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    for (int word = 0; word < DEPTH; word++) begin
      if (wr_en_i[word]) mem[word] <= wr_data_i[word];
    end
  end

  always_comb begin
    for (int word = 0; word < DEPTH; word++) data_o[word] = mem[word];
  end

`ifndef SYNTHESIS
  // TEST HOOKS
  export "DPI-C" function pv_regs_flip_bit;

  function automatic void flip_bit(input int unsigned addr, input int unsigned bit_index);
    if (addr < DEPTH && bit_index < WIDTH) mem[addr][bit_index] = ~mem[addr][bit_index];
  endfunction

  function automatic void pv_regs_flip_bit(input int unsigned addr, input int unsigned bit_index);
    flip_bit(addr, bit_index);
  endfunction
`endif

endmodule
